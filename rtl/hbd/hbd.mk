# Build settings of the half-band decimator, read by the top Makefile: its top module, the
# parameter sets (name:overrides) that lint and elab take it through, and the sign-off checks it
# has so far.
hbd_TOP        := hbd_top
hbd_LINT_SETS  := defaults: nt19_l2:NT=19,L=2 l1:L=1 p1:NT=23,L=6 \
                  widest:NT=127,L=16,BIN=24,BCOEFF=24,BACC=56,BOUT=32
hbd_ELAB_SETS  := defaults: widest:NT=127,L=16,BIN=24,BCOEFF=24,BACC=56,BOUT=32
hbd_SIGNOFF    := coverage formal
hbd_COVER_TEST := test_cover_summary
hbd_FLOW_SETS  := defaults: widest:NT=127,L=16,BIN=24,BCOEFF=24,BACC=56,BOUT=32
