# Unbounded proof of ogc_regs (ogc_regs_formal.sv), the register map on the common AXI4-Lite
# slave (OUTSTANDING = 2), by PDR at the defaults (NCH = 4, BIN = 16, BGAIN = 18), at NCH = 1
# (every channel index from 1 up unmapped) and at NCH = 3, BIN = 8, BGAIN = 9 (OFFSET and GAIN
# one bit into their second byte), and by k-induction (inductive at depth 2, where PDR takes
# six times longer) at the widest set NCH = 8, BIN = 24, BGAIN = 24, BOUT = 32; the cover task
# at the defaults and at NCH = 3.
[tasks]
defaults_pdr: pdr defaults
nch1_pdr: pdr nch1
nch3_pdr: pdr nch3
widest_kind: kind widest
defaults_cover: cover defaults
nch3_cover: cover nch3

[options]
cover: mode cover
cover: depth 10
pdr: mode prove
kind: mode prove
kind: depth 2

[engines]
pdr: abc pdr
~pdr: smtbmc yices

[script]
defaults: read_slang -I . dsp_axil_slave.v ogc_regs.v ogc_regs_formal.sv --top ogc_regs_formal
nch1: read_slang -I . -G NCH=1 dsp_axil_slave.v ogc_regs.v ogc_regs_formal.sv --top ogc_regs_formal
nch3: read_slang -I . -G NCH=3 -G BIN=8 -G BGAIN=9 -G BOUT=8 dsp_axil_slave.v ogc_regs.v ogc_regs_formal.sv --top ogc_regs_formal
widest: read_slang -I . -G NCH=8 -G BIN=24 -G BGAIN=24 -G BOUT=32 dsp_axil_slave.v ogc_regs.v ogc_regs_formal.sv --top ogc_regs_formal
prep -top ogc_regs_formal

[files]
../../rtl/common/dsp_axil_slave.v
../../rtl/ogc/ogc_regs.v
../../rtl/ogc/ogc_params.vh
../../rtl/ogc/ogc_regs.vh
ogc_regs_formal.sv
