rtl/common/checkers/dsp_axis_chk.sv
rtl/common/checkers/dsp_axil_chk.sv
rtl/common/checkers/dsp_skid_ref.sv
rtl/common/checkers/dsp_reset_sync_chk.sv
rtl/common/checkers/dsp_skid_buf_chk.sv
rtl/common/checkers/dsp_axil_slave_chk.sv
rtl/cic/checkers/cic_regs_chk.sv
rtl/cic/checkers/cic_frame_chk.sv
rtl/cic/checkers/cic_integrator_chk.sv
rtl/cic/checkers/cic_decim_chk.sv
rtl/cic/checkers/cic_comb_chk.sv
rtl/cic/checkers/cic_round_chk.sv
rtl/cic/checkers/cic_top_chk.sv
