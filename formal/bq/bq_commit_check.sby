# Unbounded proof (k-induction) of bq_commit_check (bq_commit_check_formal.sv). The walk lemmas
# of the harness make one induction step enough: the defaults (NSEC = 4, L = 1, BCOEFF = 18,
# BACC = 48), the narrowest set (NSEC = 2, L = 2, BCOEFF = 4, BACC = 14: the clamp at SHIFT >= 5
# well inside the 4-bit SHIFT field) and the widest (NSEC = 8, L = 3, BCOEFF = 24, BACC = 64:
# eight sections, G = 1..3). The cover task at the defaults reaches both verdicts, a rejection
# followed by an accepted commit, a waiting swap, verdicts at a SHIFT other than F, the pair
# rejected one below the clamp, a set accepted above it and an unstable section past SECTIONS.
[tasks]
defaults_kind prove
narrow_kind prove
wide_l3_kind prove
defaults_cover cover

[options]
prove: mode prove
cover: mode cover
defaults_kind: depth 2
narrow_kind: depth 2
wide_l3_kind: depth 2
defaults_cover: depth 20

[engines]
smtbmc yices

[script]
defaults_kind: read_slang -I . bq_commit_check.v bq_commit_check_formal.sv --top bq_commit_check_formal
defaults_cover: read_slang -I . bq_commit_check.v bq_commit_check_formal.sv --top bq_commit_check_formal
narrow_kind: read_slang -I . -G NSEC=2 -G L=2 -G BIN=8 -G BCOEFF=4 -G BDATA=8 -G BACC=14 -G BOUT=8 bq_commit_check.v bq_commit_check_formal.sv --top bq_commit_check_formal
wide_l3_kind: read_slang -I . -G NSEC=8 -G L=3 -G BIN=16 -G BCOEFF=24 -G BDATA=32 -G BACC=64 -G BOUT=16 bq_commit_check.v bq_commit_check_formal.sv --top bq_commit_check_formal
prep -top bq_commit_check_formal

[files]
../../rtl/bq/bq_commit_check.v
../../rtl/bq/bq_params.vh
bq_commit_check_formal.sv
