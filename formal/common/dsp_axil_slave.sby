# Unbounded proof of dsp_axil_slave (dsp_axil_slave_formal.sv) at ADDR_W = 12, with one request
# held behind the one awaiting its response (OUTSTANDING = 2, the default) and with one request
# in flight (OUTSTANDING = 1, the FIR core's setting); a cover task for each.
[tasks]
o2_pdr
o1_pdr
o2_cover
o1_cover

[options]
o2_cover: mode cover
o2_cover: depth 12
o1_cover: mode cover
o1_cover: depth 12
o2_pdr: mode prove
o1_pdr: mode prove

[engines]
o2_pdr: abc pdr
o1_pdr: abc pdr
o2_cover: smtbmc yices
o1_cover: smtbmc yices

[script]
o2_pdr: read_slang -G OUTSTANDING=2 dsp_axil_slave.v dsp_skid_ref.sv dsp_axil_slave_formal.sv --top dsp_axil_slave_formal
o2_cover: read_slang -G OUTSTANDING=2 dsp_axil_slave.v dsp_skid_ref.sv dsp_axil_slave_formal.sv --top dsp_axil_slave_formal
o1_pdr: read_slang -G OUTSTANDING=1 dsp_axil_slave.v dsp_skid_ref.sv dsp_axil_slave_formal.sv --top dsp_axil_slave_formal
o1_cover: read_slang -G OUTSTANDING=1 dsp_axil_slave.v dsp_skid_ref.sv dsp_axil_slave_formal.sv --top dsp_axil_slave_formal
prep -top dsp_axil_slave_formal

[files]
../../rtl/common/dsp_axil_slave.v
../../rtl/common/checkers/dsp_skid_ref.sv
dsp_axil_slave_formal.sv
