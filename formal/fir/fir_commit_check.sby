# Unbounded proof (k-induction) of fir_commit_check (fir_commit_check_formal.sv). Small tap
# counts keep it fast, and BACC is lowered so that both verdicts are reachable: n4 (power of
# two; bound 2^12, taps up to 2^11), n5 (the index wraps below 2^AW; 3-bit taps, bound 2^3)
# and n8 (default tap width; bound 2^12). n4 and n5 run deep enough for a whole walk in the
# base case; n8 takes the smallest inductive depth. n4_cover reaches accept, reject and a
# rejection followed by an accepted commit.
[tasks]
n4_kind
n5_kind
n8_kind
n4_cover

[options]
n4_cover: mode cover
n4_cover: depth 20
~n4_cover: mode prove
n4_kind: depth 10
n5_kind: depth 11
n8_kind: depth 4

[engines]
smtbmc yices

[script]
n4_kind: read_slang -I . -G N=4 -G BIN=8 -G BCOEFF=12 -G BACC=20 -G BOUT=12 -G L=4 fir_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
n4_cover: read_slang -I . -G N=4 -G BIN=8 -G BCOEFF=12 -G BACC=20 -G BOUT=12 -G L=4 fir_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
n5_kind: read_slang -I . -G N=5 -G BIN=3 -G BCOEFF=3 -G BACC=6 -G BOUT=3 -G L=2 fir_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
n8_kind: read_slang -I . -G N=8 -G BIN=8 -G BCOEFF=12 -G BACC=20 -G BOUT=12 -G L=4 fir_commit_check.v fir_commit_check_formal.sv --top fir_commit_check_formal
prep -top fir_commit_check_formal

[files]
../../rtl/fir/fir_commit_check.v
../../rtl/fir/fir_params.vh
fir_commit_check_formal.sv
