# Unbounded proof of lat_regs (lat_regs_formal.sv), the register map on the common AXI4-Lite
# slave (OUTSTANDING = 2), by PDR: at the defaults (M = 8, BK = 16: two full bytes per
# coefficient), at M = 5, E = 2, BK = 12 (K[6..32] of the K page unmapped, a coefficient
# ending inside its second byte, two saturation pulses from the engines) and at the smallest
# M = 1, BK = 2 (one K word, one partial byte). The cover task reaches every cover point at
# M = 5, E = 2, BK = 12.
[tasks]
defaults_pdr
m5_e2_bk12_pdr
m1_bk2_pdr
m5_e2_bk12_cover

[options]
m5_e2_bk12_cover: mode cover
m5_e2_bk12_cover: depth 10
~m5_e2_bk12_cover: mode prove

[engines]
~m5_e2_bk12_cover: abc pdr
m5_e2_bk12_cover: smtbmc yices

[script]
defaults_pdr: read_slang -I . dsp_axil_slave.v lat_regs.v lat_regs_formal.sv --top lat_regs_formal
m5_e2_bk12_pdr: read_slang -I . -G M=5 -G E=2 -G BK=12 dsp_axil_slave.v lat_regs.v lat_regs_formal.sv --top lat_regs_formal
m1_bk2_pdr: read_slang -I . -G M=1 -G E=1 -G BK=2 dsp_axil_slave.v lat_regs.v lat_regs_formal.sv --top lat_regs_formal
m5_e2_bk12_cover: read_slang -I . -G M=5 -G E=2 -G BK=12 dsp_axil_slave.v lat_regs.v lat_regs_formal.sv --top lat_regs_formal
prep -top lat_regs_formal

[files]
../../rtl/common/dsp_axil_slave.v
../../rtl/lat/lat_regs.v
../../rtl/lat/lat_params.vh
../../rtl/lat/lat_regs.vh
lat_regs_formal.sv
