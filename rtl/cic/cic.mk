# Build settings of the CIC decimator, read by the top Makefile: its top module, the parameter
# sets (name:overrides) that lint and elab take it through, and the sign-off checks it has so far.
cic_TOP        := cic_top
cic_LINT_SETS  := defaults: nch8:NCH=8 bin1:BIN=1 d2:D=2 \
                  widest:ORDER=6,RMAX=4096,D=2,BIN=16,NCH=8,BOUT=32
cic_ELAB_SETS  := defaults: widest:ORDER=6,RMAX=4096,D=2,BIN=16,NCH=8,BOUT=32
cic_SIGNOFF    := coverage formal
cic_COVER_TEST := test_cover_summary
cic_FLOW_SETS  := defaults: widest:ORDER=6,RMAX=4096,D=2,BIN=16,NCH=8,BOUT=32
