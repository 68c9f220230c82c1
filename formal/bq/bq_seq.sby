# Unbounded proof (PDR) of bq_seq (bq_seq_formal.sv) at the defaults (NSEC = 4, L = 1: one
# engine, G up to 4), at NSEC = 3, L = 2 (the ragged last engine: G = 2, engines of 2 and 1
# sections at SECTIONS = 3, one engine used at SECTIONS <= 2) and at NSEC = 8, L = 3 (three
# engines of 3, 3 and 2 sections, GW = 2, BIN = 12). The cover task at NSEC = 3, L = 2 reaches
# the hold for a pending swap, an admission on the swap edge, a swap that changes SECTIONS,
# back-to-back frames and, per engine, frame starts and ends, a stall mid-frame and the final
# flag on a b2 slot.
[tasks]
defaults_pdr
n3_l2_pdr
n8_l3_pdr
n3_l2_cover

[options]
n3_l2_cover: mode cover
n3_l2_cover: depth 30
~n3_l2_cover: mode prove

[engines]
~n3_l2_cover: abc pdr
n3_l2_cover: smtbmc yices

[script]
defaults_pdr: read_slang -I . bq_seq.v bq_seq_formal.sv --top bq_seq_formal
n3_l2_pdr: read_slang -I . -G NSEC=3 -G L=2 bq_seq.v bq_seq_formal.sv --top bq_seq_formal
n8_l3_pdr: read_slang -I . -G NSEC=8 -G L=3 -G BIN=12 bq_seq.v bq_seq_formal.sv --top bq_seq_formal
n3_l2_cover: read_slang -I . -G NSEC=3 -G L=2 bq_seq.v bq_seq_formal.sv --top bq_seq_formal
prep -top bq_seq_formal

[files]
../../rtl/bq/bq_seq.v
../../rtl/bq/bq_params.vh
bq_seq_formal.sv
