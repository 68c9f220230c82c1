# Unbounded proof of cic_regs (cic_regs_formal.sv), the register map on the common AXI4-Lite
# slave (OUTSTANDING = 2), by PDR at the defaults (RATE field 7 bits, RMAX = 64, SHIFT 0..33),
# at RMAX = 100 (ORDER = 3, BIN = 16, BOUT = 16: RATE values above RMAX representable in the
# field, SHIFT 0..35) and at the smallest set (ORDER = 1, RMAX = 2, BIN = 1, BOUT = 2: RATE
# legal only at 2, SHIFT 0..2 in a 2-bit field) and at the widest set (ORDER = 6, RMAX = 4096,
# D = 2, BIN = 16, NCH = 8, BOUT = 32: RATE 13 bits, SHIFT 0..93 in 7 bits). The cover task
# reaches every cover point at the defaults.
[tasks]
defaults_pdr
rmax100_pdr
smallest_pdr
widest_pdr
defaults_cover

[options]
defaults_cover: mode cover
defaults_cover: depth 12
~defaults_cover: mode prove

[engines]
~defaults_cover: abc pdr
defaults_cover: smtbmc yices

[script]
defaults_pdr: read_slang -I . dsp_axil_slave.v cic_regs.v cic_regs_formal.sv --top cic_regs_formal
defaults_cover: read_slang -I . dsp_axil_slave.v cic_regs.v cic_regs_formal.sv --top cic_regs_formal
rmax100_pdr: read_slang -I . -G ORDER=3 -G RMAX=100 -G BIN=16 -G BOUT=16 dsp_axil_slave.v cic_regs.v cic_regs_formal.sv --top cic_regs_formal
smallest_pdr: read_slang -I . -G ORDER=1 -G RMAX=2 -G BIN=1 -G BOUT=2 dsp_axil_slave.v cic_regs.v cic_regs_formal.sv --top cic_regs_formal
widest_pdr: read_slang -I . -G ORDER=6 -G RMAX=4096 -G D=2 -G BIN=16 -G NCH=8 -G BOUT=32 dsp_axil_slave.v cic_regs.v cic_regs_formal.sv --top cic_regs_formal
prep -top cic_regs_formal

[files]
../../rtl/common/dsp_axil_slave.v
../../rtl/cic/cic_regs.v
../../rtl/cic/cic_params.vh
../../rtl/cic/cic_regs.vh
cic_regs_formal.sv
