# Unbounded proof of ogc_frame (ogc_frame_formal.sv) by PDR at the defaults (NCH = 4), at
# NCH = 3 (a counter code, 3, that must never be reached), at NCH = 1 (the counter always 0, the
# open-frame flag alone) and at NCH = 8; a cover task at NCH = 3 and at NCH = 1.
[tasks]
nch4_pdr: pdr
nch3_pdr: pdr
nch1_pdr: pdr
nch8_pdr: pdr
nch3_cover: cover
nch1_cover: cover

[options]
cover: mode cover
cover: depth 8
pdr: mode prove

[engines]
pdr: abc pdr
cover: smtbmc yices

[script]
nch4_pdr: read_slang -I . ogc_frame.v ogc_frame_formal.sv --top ogc_frame_formal
nch3_pdr: read_slang -I . -G NCH=3 ogc_frame.v ogc_frame_formal.sv --top ogc_frame_formal
nch3_cover: read_slang -I . -G NCH=3 ogc_frame.v ogc_frame_formal.sv --top ogc_frame_formal
nch1_pdr: read_slang -I . -G NCH=1 ogc_frame.v ogc_frame_formal.sv --top ogc_frame_formal
nch1_cover: read_slang -I . -G NCH=1 ogc_frame.v ogc_frame_formal.sv --top ogc_frame_formal
nch8_pdr: read_slang -I . -G NCH=8 ogc_frame.v ogc_frame_formal.sv --top ogc_frame_formal
prep -top ogc_frame_formal

[files]
../../rtl/ogc/ogc_frame.v
../../rtl/ogc/ogc_params.vh
ogc_frame_formal.sv
