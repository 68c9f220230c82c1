# Unbounded proof of fir_axil_regs (fir_axil_regs_formal.sv), the register map on the common
# AXI4-Lite slave, default widths: N = 4 (a power of two) and N = 3 (tap indices 3..255 of the
# COEFF page unmapped) by PDR, and the delivered default N = 32 by PDR and by k-induction, which
# the harness's induction lemmas make inductive in one step. The cover tasks reach every cover
# point at N = 4 and at N = 32.
[tasks]
n4_pdr: pdr n4
n3_pdr: pdr n3
n32_pdr: pdr n32
n32_kind: kind n32
n4_cover: cover n4
n32_cover: cover n32

[options]
cover: mode cover
cover: depth 12
~cover: mode prove
kind: depth 1

[engines]
pdr: abc pdr
~pdr: smtbmc yices

[script]
n4: read_slang -I . -G N=4 dsp_axil_slave.v fir_axil_regs.v fir_axil_regs_formal.sv --top fir_axil_regs_formal
n3: read_slang -I . -G N=3 dsp_axil_slave.v fir_axil_regs.v fir_axil_regs_formal.sv --top fir_axil_regs_formal
n32: read_slang -I . -G N=32 -G BIN=8 -G BCOEFF=12 -G BACC=24 -G BOUT=12 -G L=4 dsp_axil_slave.v fir_axil_regs.v fir_axil_regs_formal.sv --top fir_axil_regs_formal
prep -top fir_axil_regs_formal

[files]
../../rtl/common/dsp_axil_slave.v
../../rtl/fir/fir_axil_regs.v
../../rtl/fir/fir_params.vh
../../rtl/fir/fir_regs.vh
fir_axil_regs_formal.sv
