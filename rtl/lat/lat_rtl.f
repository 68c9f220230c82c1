rtl/common/dsp_reset_sync.v
rtl/common/dsp_skid_buf.v
rtl/common/dsp_axil_slave.v
rtl/lat/lat_regs.v
rtl/lat/lat_coeff_bank.v
rtl/lat/lat_seq.v
rtl/lat/lat_engine.v
rtl/lat/lat_out.v
rtl/lat/lat_top.v
