# Build settings of the offset and gain correction, read by the top Makefile: its top module,
# the parameter sets (name:overrides) that lint and elab take it through, and the sign-off
# checks it has so far.
ogc_TOP        := ogc_top
ogc_LINT_SETS  := defaults: nch1:NCH=1 widen:BIN=12,BOUT=20 narrow:BIN=16,BOUT=10 \
                  widest:NCH=8,BIN=24,BGAIN=24,BOUT=32
ogc_ELAB_SETS  := defaults: widest:NCH=8,BIN=24,BGAIN=24,BOUT=32
ogc_SIGNOFF    := coverage formal
ogc_COVER_TEST := test_cover_summary
ogc_FLOW_SETS  := defaults: widest:NCH=8,BIN=24,BGAIN=24,BOUT=32
