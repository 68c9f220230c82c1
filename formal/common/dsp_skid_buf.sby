# Unbounded proof of dsp_skid_buf (dsp_skid_buf_formal.sv): the FIR core's sample input buffer
# (WIDTH = 8) and the output buffer at the default MW (WIDTH = 16) by PDR, and WIDTH = 8
# a second time by k-induction as a cross-check of the engines.
[tasks]
w8_pdr
w16_pdr
w8_kind
w8_cover

[options]
w8_cover: mode cover
w8_cover: depth 8
~w8_cover: mode prove
w8_kind: depth 4

[engines]
w8_pdr: abc pdr
w16_pdr: abc pdr
w8_kind: smtbmc yices
w8_cover: smtbmc yices

[script]
w8_pdr: read_slang -G WIDTH=8 dsp_skid_buf.v dsp_skid_ref.sv dsp_skid_buf_formal.sv --top dsp_skid_buf_formal
w8_kind: read_slang -G WIDTH=8 dsp_skid_buf.v dsp_skid_ref.sv dsp_skid_buf_formal.sv --top dsp_skid_buf_formal
w8_cover: read_slang -G WIDTH=8 dsp_skid_buf.v dsp_skid_ref.sv dsp_skid_buf_formal.sv --top dsp_skid_buf_formal
w16_pdr: read_slang -G WIDTH=16 dsp_skid_buf.v dsp_skid_ref.sv dsp_skid_buf_formal.sv --top dsp_skid_buf_formal
prep -top dsp_skid_buf_formal

[files]
../../rtl/common/dsp_skid_buf.v
../../rtl/common/checkers/dsp_skid_ref.sv
dsp_skid_buf_formal.sv
