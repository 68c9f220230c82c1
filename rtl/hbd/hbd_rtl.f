rtl/common/dsp_reset_sync.v
rtl/common/dsp_skid_buf.v
rtl/common/dsp_axil_slave.v
rtl/common/dsp_commit_check.v
rtl/common/dsp_final_add.v
rtl/common/dsp_coeff_bank.v
rtl/hbd/hbd_regs.v
rtl/hbd/hbd_stream_ctl.v
rtl/hbd/hbd_sample_buf.v
rtl/hbd/hbd_lane.v
rtl/hbd/hbd_final_add.v
rtl/hbd/hbd_top.v
