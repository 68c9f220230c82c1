# Unbounded proof of fir_skid_buf (fir_skid_buf_formal.sv): the sample input buffer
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
w8_pdr: read_slang -G WIDTH=8 fir_skid_buf.v dsp_skid_ref.sv fir_skid_buf_formal.sv --top fir_skid_buf_formal
w8_kind: read_slang -G WIDTH=8 fir_skid_buf.v dsp_skid_ref.sv fir_skid_buf_formal.sv --top fir_skid_buf_formal
w8_cover: read_slang -G WIDTH=8 fir_skid_buf.v dsp_skid_ref.sv fir_skid_buf_formal.sv --top fir_skid_buf_formal
w16_pdr: read_slang -G WIDTH=16 fir_skid_buf.v dsp_skid_ref.sv fir_skid_buf_formal.sv --top fir_skid_buf_formal
prep -top fir_skid_buf_formal

[files]
../../rtl/fir/fir_skid_buf.v
../../rtl/common/checkers/dsp_skid_ref.sv
fir_skid_buf_formal.sv
