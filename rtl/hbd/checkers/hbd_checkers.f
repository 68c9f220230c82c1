rtl/common/checkers/dsp_axis_chk.sv
rtl/common/checkers/dsp_axil_chk.sv
rtl/common/checkers/dsp_skid_ref.sv
rtl/common/checkers/dsp_reset_sync_chk.sv
rtl/common/checkers/dsp_skid_buf_chk.sv
rtl/common/checkers/dsp_axil_slave_chk.sv
rtl/common/checkers/dsp_commit_check_chk.sv
rtl/common/checkers/dsp_coeff_bank_chk.sv
rtl/common/checkers/dsp_final_add_chk.sv
rtl/hbd/checkers/hbd_sample_buf_chk.sv
rtl/hbd/checkers/hbd_lane_chk.sv
rtl/hbd/checkers/hbd_final_add_chk.sv
rtl/hbd/checkers/hbd_regs_chk.sv
rtl/hbd/checkers/hbd_stream_ctl_chk.sv
rtl/hbd/checkers/hbd_top_chk.sv
