# Unbounded proof of fir_axil_regs (fir_axil_regs_formal.sv), the register map on the common
# AXI4-Lite slave, with few taps: N = 4 (a power of two) and N = 3 (tap indices 3..255 of the
# COEFF page unmapped), default widths.
[tasks]
n4_pdr
n3_pdr
n4_cover

[options]
n4_cover: mode cover
n4_cover: depth 12
~n4_cover: mode prove

[engines]
~n4_cover: abc pdr
n4_cover: smtbmc yices

[script]
n4_pdr: read_slang -I . -G N=4 dsp_axil_slave.v fir_axil_regs.v fir_axil_regs_formal.sv --top fir_axil_regs_formal
n4_cover: read_slang -I . -G N=4 dsp_axil_slave.v fir_axil_regs.v fir_axil_regs_formal.sv --top fir_axil_regs_formal
n3_pdr: read_slang -I . -G N=3 dsp_axil_slave.v fir_axil_regs.v fir_axil_regs_formal.sv --top fir_axil_regs_formal
prep -top fir_axil_regs_formal

[files]
../../rtl/common/dsp_axil_slave.v
../../rtl/fir/fir_axil_regs.v
../../rtl/fir/fir_params.vh
../../rtl/fir/fir_regs.vh
fir_axil_regs_formal.sv
