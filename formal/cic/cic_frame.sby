# Unbounded proof of cic_frame (cic_frame_formal.sv) by PDR at the defaults (ORDER = 5,
# RMAX = 64, NCH = 1: every sample is a frame) and at NCH = 3 (ORDER = 2, RMAX = 5, BIN = 5 in
# an 8-bit bus: a channel count that is not a power of two, early TLAST, the hold-off), at
# NCH = 8 (ORDER = 4, RMAX = 32, BIN = 12, BOUT = 20: the full channel field) and at the
# one-bit stream with eight channels (ORDER = 1, RMAX = 2, BIN = 1, NCH = 8: one-stage snapshot
# pipeline, R = 2 only). The cover task reaches every cover point at NCH = 3.
[tasks]
defaults_pdr
nch3_pdr
nch8_pdr
bin1_nch8_pdr
nch3_cover

[options]
nch3_cover: mode cover
nch3_cover: depth 24
~nch3_cover: mode prove

[engines]
~nch3_cover: abc pdr
nch3_cover: smtbmc yices

[script]
defaults_pdr: read_slang -I . dsp_skid_buf.v cic_frame.v cic_frame_formal.sv --top cic_frame_formal
nch3_pdr: read_slang -I . -G ORDER=2 -G RMAX=5 -G BIN=5 -G BOUT=8 -G NCH=3 dsp_skid_buf.v cic_frame.v cic_frame_formal.sv --top cic_frame_formal
nch3_cover: read_slang -I . -G ORDER=2 -G RMAX=5 -G BIN=5 -G BOUT=8 -G NCH=3 dsp_skid_buf.v cic_frame.v cic_frame_formal.sv --top cic_frame_formal
nch8_pdr: read_slang -I . -G ORDER=4 -G RMAX=32 -G BIN=12 -G BOUT=20 -G NCH=8 dsp_skid_buf.v cic_frame.v cic_frame_formal.sv --top cic_frame_formal
bin1_nch8_pdr: read_slang -I . -G ORDER=1 -G RMAX=2 -G BIN=1 -G BOUT=2 -G NCH=8 dsp_skid_buf.v cic_frame.v cic_frame_formal.sv --top cic_frame_formal
prep -top cic_frame_formal

[files]
../../rtl/common/dsp_skid_buf.v
../../rtl/cic/cic_frame.v
../../rtl/cic/cic_params.vh
cic_frame_formal.sv
