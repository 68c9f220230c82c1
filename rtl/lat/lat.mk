# Build settings of the lattice FIR, read by the top Makefile: its top module, the parameter sets
# (name:overrides) that lint and elab take it through, and the sign-off checks it has so far.
lat_TOP        := lat_top
lat_LINT_SETS  := defaults: e8:E=8 m5_e2:M=5,E=2 m1:M=1,E=1 \
                  widest:M=32,E=32,BIN=24,BK=24,GUARD=8,BOUT=32
lat_ELAB_SETS  := defaults: widest:M=32,E=32,BIN=24,BK=24,GUARD=8,BOUT=32
lat_SIGNOFF    := coverage formal
lat_COVER_TEST := test_cover_summary
lat_FLOW_SETS  := defaults: widest:M=32,E=32,BIN=24,BK=24,GUARD=8,BOUT=32 \
                  widest_e1:M=32,E=1,BIN=24,BK=24,GUARD=8,BOUT=32
