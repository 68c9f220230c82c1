rtl/common/dsp_reset_sync.v
rtl/common/dsp_skid_buf.v
rtl/common/dsp_axil_slave.v
rtl/common/dsp_commit_check.v
rtl/common/dsp_coeff_bank.v
rtl/common/dsp_final_add.v
rtl/fir/fir_axil_regs.v
rtl/fir/fir_stream_ctl.v
rtl/fir/fir_sample_buf.v
rtl/fir/fir_lane.v
rtl/fir/fir_top.v
