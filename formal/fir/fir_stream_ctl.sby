# Unbounded proof of fir_stream_ctl (fir_stream_ctl_formal.sv) at the defaults (N = 32,
# L = 4: P = 8, R = 4) and at the ragged N = 33, L = 4 (P = 9, R = 1).
[tasks]
defaults_pdr
n33_l4_pdr
n33_l4_cover

[options]
n33_l4_cover: mode cover
n33_l4_cover: depth 16
~n33_l4_cover: mode prove

[engines]
~n33_l4_cover: abc pdr
n33_l4_cover: smtbmc yices

[script]
defaults_pdr: read_slang -I . dsp_skid_buf.v fir_stream_ctl.v fir_stream_ctl_formal.sv --top fir_stream_ctl_formal
n33_l4_pdr: read_slang -I . -G N=33 -G L=4 dsp_skid_buf.v fir_stream_ctl.v fir_stream_ctl_formal.sv --top fir_stream_ctl_formal
n33_l4_cover: read_slang -I . -G N=33 -G L=4 dsp_skid_buf.v fir_stream_ctl.v fir_stream_ctl_formal.sv --top fir_stream_ctl_formal
prep -top fir_stream_ctl_formal

[files]
../../rtl/common/dsp_skid_buf.v
../../rtl/fir/fir_stream_ctl.v
../../rtl/fir/fir_params.vh
fir_stream_ctl_formal.sv
