rtl/common/dsp_reset_sync.v
rtl/common/dsp_skid_buf.v
rtl/common/dsp_axil_slave.v
rtl/bq/bq_regs.v
rtl/bq/bq_commit_check.v
rtl/bq/bq_coeff_bank.v
rtl/bq/bq_seq.v
rtl/bq/bq_engine.v
rtl/bq/bq_out.v
rtl/bq/bq_top.v
