rtl/common/checkers/dsp_axis_chk.sv
rtl/common/checkers/dsp_axil_chk.sv
rtl/common/checkers/dsp_skid_ref.sv
rtl/common/checkers/dsp_reset_sync_chk.sv
rtl/common/checkers/dsp_skid_buf_chk.sv
rtl/common/checkers/dsp_axil_slave_chk.sv
