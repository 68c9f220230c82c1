rtl/common/dsp_reset_sync.v
rtl/common/dsp_skid_buf.v
rtl/common/dsp_axil_slave.v
rtl/cic/cic_regs.v
rtl/cic/cic_frame.v
rtl/cic/cic_integrator.v
rtl/cic/cic_decim.v
rtl/cic/cic_comb.v
rtl/cic/cic_round.v
rtl/cic/cic_top.v
