# Unbounded proof (k-induction) of the FIR core's commit check, dsp_commit_check at the core's
# mapping (fir_commit_check_formal.sv). The walk lemmas of the harness make one induction step
# enough, so the default tap count is proved as well as small ones: n32 (the defaults, N=32
# BIN=8 BCOEFF=12 BACC=24 BOUT=12 L=4) and, with BACC lowered so that both verdicts are
# reachable, n4 (bound 2^12, taps up to 2^11), n5 (the index wraps below 2^AW; 3-bit taps,
# bound 2^3), n8 and n32_b20 (bound 2^12). n4 and n5 run deep enough for a whole walk in the
# base case. The cover tasks reach accept, reject and a rejection followed by an accepted
# commit; at N=32 that takes two walks and one cycle with the shadow free, so n32_b20_cover
# checks only its last step (step 72).
[tasks]
n4_kind prove
n5_kind prove
n8_kind prove
n32_kind prove
n32_b20_kind prove
n4_cover cover
n32_b20_cover cover

[options]
prove: mode prove
cover: mode cover
n4_kind: depth 10
n5_kind: depth 11
n8_kind: depth 4
n32_kind: depth 3
n32_b20_kind: depth 3
n4_cover: depth 20
n32_b20_cover: depth 73
n32_b20_cover: skip 72

[engines]
smtbmc yices

[script]
n4_kind: read_slang -I . -G N=4 -G BIN=8 -G BCOEFF=12 -G BACC=20 -G BOUT=12 -G L=4 dsp_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
n4_cover: read_slang -I . -G N=4 -G BIN=8 -G BCOEFF=12 -G BACC=20 -G BOUT=12 -G L=4 dsp_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
n5_kind: read_slang -I . -G N=5 -G BIN=3 -G BCOEFF=3 -G BACC=6 -G BOUT=3 -G L=2 dsp_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
n8_kind: read_slang -I . -G N=8 -G BIN=8 -G BCOEFF=12 -G BACC=20 -G BOUT=12 -G L=4 dsp_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
n32_kind: read_slang -I . -G N=32 -G BIN=8 -G BCOEFF=12 -G BACC=24 -G BOUT=12 -G L=4 dsp_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
n32_b20_kind: read_slang -I . -G N=32 -G BIN=8 -G BCOEFF=12 -G BACC=20 -G BOUT=12 -G L=4 dsp_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
n32_b20_cover: read_slang -I . -G N=32 -G BIN=8 -G BCOEFF=12 -G BACC=20 -G BOUT=12 -G L=4 dsp_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
prep -top fir_commit_check_formal

[files]
../../rtl/common/dsp_commit_check.v
fir_commit_check_formal.sv
