# Build settings of the FIR core, read by the top Makefile: its top module, the parameter sets
# (name:overrides) that lint and elab take it through, and the sign-off checks it has.
fir_TOP        := fir_top
fir_LINT_SETS  := defaults: n33_l4:N=33,L=4 n4_l4:N=4,L=4 n8_l1:N=8,L=1
fir_ELAB_SETS  := defaults: n33_l4:N=33,L=4
fir_SIGNOFF    := coverage formal mutants pnr
fir_COVER_TEST := test_cover_summary
