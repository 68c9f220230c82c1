rtl/common/dsp_reset_sync.v
rtl/common/dsp_skid_buf.v
rtl/common/dsp_axil_slave.v
rtl/ogc/ogc_regs.v
rtl/ogc/ogc_coeff_bank.v
rtl/ogc/ogc_frame.v
rtl/ogc/ogc_datapath.v
rtl/ogc/ogc_cal.v
rtl/ogc/ogc_top.v
