# Unbounded proof of lat_seq with lat_coeff_bank (lat_seq_formal.sv): at the defaults (M = 8,
# E = 1: one engine of eight stages), at the ragged M = 5, E = 2 (S = 3, the last engine with
# R = 2 stages), at M = 7, E = 3 (three engines, the last with one stage: the unit test's set)
# and at M = E = 3 (S = 1: a sample enters the next engine at every issue). The cover task
# reaches every cover point at M = 5, E = 2.
[tasks]
defaults_pdr
m5_e2_pdr
m7_e3_pdr
m3_e3_pdr
m5_e2_cover

[options]
m5_e2_cover: mode cover
m5_e2_cover: depth 20
~m5_e2_cover: mode prove

[engines]
~m5_e2_cover: abc pdr
m5_e2_cover: smtbmc yices

[script]
defaults_pdr: read_slang -I . lat_seq.v lat_coeff_bank.v lat_seq_formal.sv --top lat_seq_formal
m5_e2_pdr: read_slang -I . -G M=5 -G E=2 lat_seq.v lat_coeff_bank.v lat_seq_formal.sv --top lat_seq_formal
m7_e3_pdr: read_slang -I . -G M=7 -G E=3 lat_seq.v lat_coeff_bank.v lat_seq_formal.sv --top lat_seq_formal
m3_e3_pdr: read_slang -I . -G M=3 -G E=3 lat_seq.v lat_coeff_bank.v lat_seq_formal.sv --top lat_seq_formal
m5_e2_cover: read_slang -I . -G M=5 -G E=2 lat_seq.v lat_coeff_bank.v lat_seq_formal.sv --top lat_seq_formal
prep -top lat_seq_formal

[files]
../../rtl/lat/lat_seq.v
../../rtl/lat/lat_coeff_bank.v
../../rtl/lat/lat_params.vh
lat_seq_formal.sv
