# Unbounded proof (k-induction) of the half-band decimator's commit check, dsp_commit_check at
# the block's mapping (hbd_commit_check_formal.sv). The walk lemmas of the harness make one
# induction step enough: defaults (NT=23 BIN=16 BCOEFF=18 BACC=40, K = 6; every set accepted,
# S stays below 2^24), tight (the top-level set NT=27 BIN=20 BCOEFF=24 BACC=45, K = 7, bound
# 2^25, both verdicts reachable), small (NT=11 BIN=2 BCOEFF=4 BACC=7, K = 3: the index wraps
# below 2^2, bound 2^5, deep enough for a whole walk in the base case) and k32 (NT=127 BIN=8
# BCOEFF=8 BACC=17, the largest K = 32 with narrow taps, bound 2^9, both verdicts). The cover
# tasks reach accept, reject, a swap that waits for swap_ok, a start while busy and a rejection
# followed by an accepted commit at small and, at its step 22 only (two walks of K+2 cycles),
# at tight.
[tasks]
defaults_kind prove
tight_kind prove
small_kind prove
k32_kind prove
small_cover cover
tight_cover cover

[options]
prove: mode prove
cover: mode cover
defaults_kind: depth 3
tight_kind: depth 3
small_kind: depth 10
k32_kind: depth 3
small_cover: depth 20
tight_cover: depth 23
tight_cover: skip 22

[engines]
smtbmc yices

[script]
defaults_kind: read_slang -I . dsp_commit_check.v hbd_commit_check_formal.sv --top hbd_commit_check_formal
tight_kind: read_slang -I . -G NT=27 -G BIN=20 -G BCOEFF=24 -G BACC=45 -G BOUT=30 -G L=4 dsp_commit_check.v hbd_commit_check_formal.sv --top hbd_commit_check_formal
tight_cover: read_slang -I . -G NT=27 -G BIN=20 -G BCOEFF=24 -G BACC=45 -G BOUT=30 -G L=4 dsp_commit_check.v hbd_commit_check_formal.sv --top hbd_commit_check_formal
small_kind: read_slang -I . -G NT=11 -G BIN=2 -G BCOEFF=4 -G BACC=7 -G BOUT=2 -G L=3 dsp_commit_check.v hbd_commit_check_formal.sv --top hbd_commit_check_formal
small_cover: read_slang -I . -G NT=11 -G BIN=2 -G BCOEFF=4 -G BACC=7 -G BOUT=2 -G L=3 dsp_commit_check.v hbd_commit_check_formal.sv --top hbd_commit_check_formal
k32_kind: read_slang -I . -G NT=127 -G BIN=8 -G BCOEFF=8 -G BACC=17 -G BOUT=8 -G L=16 dsp_commit_check.v hbd_commit_check_formal.sv --top hbd_commit_check_formal
prep -top hbd_commit_check_formal

[files]
../../rtl/common/dsp_commit_check.v
../../rtl/hbd/hbd_params.vh
hbd_commit_check_formal.sv
