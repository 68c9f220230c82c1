# Build settings of the biquad cascade, read by the top Makefile: its top module, the parameter
# sets (name:overrides) that lint and elab take it through, and the sign-off checks it has so far.
bq_TOP         := bq_top
bq_LINT_SETS   := defaults: l4:L=4 n3_l2:NSEC=3,L=2 n1:NSEC=1,L=1 \
                  widest:NSEC=8,L=8,BIN=24,BCOEFF=24,BDATA=32,BACC=64,BOUT=32
bq_ELAB_SETS   := defaults: widest:NSEC=8,L=8,BIN=24,BCOEFF=24,BDATA=32,BACC=64,BOUT=32
bq_SIGNOFF     := coverage formal
bq_COVER_TEST  := test_cover_summary
bq_FLOW_SETS   := defaults: widest:NSEC=8,L=8,BIN=24,BCOEFF=24,BDATA=32,BACC=64,BOUT=32
