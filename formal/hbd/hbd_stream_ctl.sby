# Unbounded proof of hbd_stream_ctl (hbd_stream_ctl_formal.sv) by PDR at the defaults (NT = 23,
# L = 3: K = 6, P = 2, R = 3), at the ragged NT = 19, L = 2 (K = 5, P = 3, R = 1), at one
# pass per output, NT = 23, L = 6 (P = 1: every output issues pass 0 only) and at one lane,
# NT = 23, L = 1 (P = 6, the longest pass sequence of the top-level sets). The cover task
# reaches every cover point at the ragged set.
[tasks]
defaults_pdr
nt19_l2_pdr
p1_pdr
l1_pdr
nt19_l2_cover

[options]
nt19_l2_cover: mode cover
nt19_l2_cover: depth 36
~nt19_l2_cover: mode prove

[engines]
~nt19_l2_cover: abc pdr
nt19_l2_cover: smtbmc yices

[script]
defaults_pdr: read_slang -I . dsp_skid_buf.v hbd_stream_ctl.v hbd_stream_ctl_formal.sv --top hbd_stream_ctl_formal
nt19_l2_pdr: read_slang -I . -G NT=19 -G L=2 dsp_skid_buf.v hbd_stream_ctl.v hbd_stream_ctl_formal.sv --top hbd_stream_ctl_formal
p1_pdr: read_slang -I . -G NT=23 -G L=6 dsp_skid_buf.v hbd_stream_ctl.v hbd_stream_ctl_formal.sv --top hbd_stream_ctl_formal
l1_pdr: read_slang -I . -G NT=23 -G L=1 dsp_skid_buf.v hbd_stream_ctl.v hbd_stream_ctl_formal.sv --top hbd_stream_ctl_formal
nt19_l2_cover: read_slang -I . -G NT=19 -G L=2 dsp_skid_buf.v hbd_stream_ctl.v hbd_stream_ctl_formal.sv --top hbd_stream_ctl_formal
prep -top hbd_stream_ctl_formal

[files]
../../rtl/common/dsp_skid_buf.v
../../rtl/hbd/hbd_stream_ctl.v
../../rtl/hbd/hbd_params.vh
hbd_stream_ctl_formal.sv
