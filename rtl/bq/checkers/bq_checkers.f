rtl/common/checkers/dsp_axis_chk.sv
rtl/common/checkers/dsp_axil_chk.sv
rtl/common/checkers/dsp_skid_ref.sv
rtl/common/checkers/dsp_reset_sync_chk.sv
rtl/common/checkers/dsp_skid_buf_chk.sv
rtl/common/checkers/dsp_axil_slave_chk.sv
rtl/bq/checkers/bq_regs_chk.sv
rtl/bq/checkers/bq_commit_check_chk.sv
rtl/bq/checkers/bq_coeff_bank_chk.sv
rtl/bq/checkers/bq_seq_chk.sv
rtl/bq/checkers/bq_engine_chk.sv
rtl/bq/checkers/bq_out_chk.sv
rtl/bq/checkers/bq_top_chk.sv
