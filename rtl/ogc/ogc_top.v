// Offset and gain correction: per-channel y = sat(round((x - OFFSET[c]) * GAIN[c])) on an
// AXI4-Stream of NCH interleaved channels, with an offset calibration beside the stream.
// Top level: the final ports and parameters, the elaboration checks and the wiring of the
// units; it holds no logic of its own. See doc/ogc/spec.rst.
module ogc_top #(
    parameter NCH   = 4,   // interleaved channels
    parameter BIN   = 16,  // input sample width, signed
    parameter BGAIN = 18,  // gain width, signed, two integer bits
    parameter BOUT  = 16   // output sample width, signed
) (
    input  wire                      aclk,
    input  wire                      aresetn,
    // AXI4-Stream sample input, sample in the low BIN bits, TLAST on channel NCH-1
    input  wire                      s_axis_tvalid,
    output wire                      s_axis_tready,
    input  wire [ 8*((BIN+7)/8)-1:0] s_axis_tdata,
    input  wire                      s_axis_tlast,
    // AXI4-Stream corrected output, sign-extended to whole bytes
    output wire                      m_axis_tvalid,
    input  wire                      m_axis_tready,
    output wire [8*((BOUT+7)/8)-1:0] m_axis_tdata,
    output wire                      m_axis_tlast,
    // AXI4-Lite register slave
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [              11:0] s_axil_awaddr,
    input  wire [               2:0] s_axil_awprot,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    input  wire [              31:0] s_axil_wdata,
    input  wire [               3:0] s_axil_wstrb,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    output wire [               1:0] s_axil_bresp,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    input  wire [              11:0] s_axil_araddr,
    input  wire [               2:0] s_axil_arprot,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,
    output wire [              31:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp
);

  `include "ogc_params.vh"

  // ---------------------------------------------------------------------------
  // Elaboration checks. Verilog-2005 has no elaboration-time $error: an illegal
  // set instantiates a module that does not exist, named after the broken rule,
  // so every tool stops with that name in its message.
  // ---------------------------------------------------------------------------
  generate
    if (NCH < 1 || NCH > 8) begin : g_chk_nch
      ogc_illegal_nch_out_of_range u_ogc_illegal_nch_out_of_range ();
    end
    if (BIN < 2 || BIN > 24) begin : g_chk_bin
      ogc_illegal_bin_out_of_range u_ogc_illegal_bin_out_of_range ();
    end
    if (BGAIN < 4 || BGAIN > 24) begin : g_chk_bgain
      ogc_illegal_bgain_out_of_range u_ogc_illegal_bgain_out_of_range ();
    end
    if (BOUT < 2 || BOUT > 32) begin : g_chk_bout
      ogc_illegal_bout_out_of_range u_ogc_illegal_bout_out_of_range ();
    end
    if (OGC_ARRAY_BITS > OGC_ARRAY_MAX) begin : g_chk_array
      ogc_illegal_array_over_4096_bits u_ogc_illegal_array_over_4096_bits ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Nets between the units, named after the unit that drives them.
  // ---------------------------------------------------------------------------
  wire                      rst_n;  // synchronised reset

  wire [             BIN:0] inbuf_data;  // {tlast, x}
  wire                      inbuf_valid;
  wire                      inbuf_last;
  wire [           BIN-1:0] inbuf_x;

  wire [    NCH*OGC_OW-1:0] regs_shadow_offset;
  wire [     NCH*BGAIN-1:0] regs_shadow_gain;
  wire                      regs_commit;
  wire                      regs_bypass;
  wire                      regs_cal_start;
  wire [OGC_CAL_LOG2_W-1:0] regs_cal_log2;

  wire                      bank_busy;
  wire [        OGC_OW-1:0] bank_offset;
  wire [         BGAIN-1:0] bank_gain;
  wire                      bank_bypass;

  wire                      frm_admit;
  wire [       OGC_CHW-1:0] frm_chan;
  wire                      frm_last;
  wire                      frm_swap_ok;
  wire                      frm_err_set;

  wire                      dp_advance;
  wire                      dp_valid_s3;
  wire [        OGC_MW-1:0] dp_res_s3;
  wire                      dp_last_s3;
  wire [           NCH-1:0] dp_sat_set;

  wire                      cal_busy;
  wire                      cal_done_set;
  wire [       NCH*BIN-1:0] cal_result;

  wire                      outbuf_ready;
  wire [          OGC_MW:0] outbuf_data;  // {tlast, y}

  assign inbuf_last   = inbuf_data[BIN];
  assign inbuf_x      = inbuf_data[BIN-1:0];
  assign m_axis_tlast = outbuf_data[OGC_MW];
  assign m_axis_tdata = outbuf_data[OGC_MW-1:0];

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  dsp_reset_sync u_reset_sync (
      .clk       (aclk),
      .arst_n    (aresetn),
      .rst_n_sync(rst_n)
  );

  // Input buffer: s_axis_tready comes straight from its flops; the pad bits of TDATA are not
  // stored. It pops on every advance of the pipeline while it holds a sample.
  dsp_skid_buf #(
      .WIDTH(BIN + 1)
  ) u_in_buf (
      .clk      (aclk),
      .rst_n    (rst_n),
      .in_valid (s_axis_tvalid),
      .in_ready (s_axis_tready),
      .in_data  ({s_axis_tlast, s_axis_tdata[BIN-1:0]}),
      .out_valid(inbuf_valid),
      .out_ready(dp_advance),
      .out_data (inbuf_data)
  );

  ogc_regs #(
      .NCH  (NCH),
      .BIN  (BIN),
      .BGAIN(BGAIN),
      .BOUT (BOUT)
  ) u_regs (
      .clk               (aclk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .bank_busy         (bank_busy),
      .cal_busy          (cal_busy),
      .cal_done_set      (cal_done_set),
      .cal_result        (cal_result),
      .frm_err_set       (frm_err_set),
      .dp_sat_set        (dp_sat_set),
      .regs_shadow_offset(regs_shadow_offset),
      .regs_shadow_gain  (regs_shadow_gain),
      .regs_commit       (regs_commit),
      .regs_bypass       (regs_bypass),
      .regs_cal_start    (regs_cal_start),
      .regs_cal_log2     (regs_cal_log2)
  );

  ogc_coeff_bank #(
      .NCH  (NCH),
      .BIN  (BIN),
      .BGAIN(BGAIN),
      .BOUT (BOUT)
  ) u_coeff_bank (
      .clk               (aclk),
      .rst_n             (rst_n),
      .regs_shadow_offset(regs_shadow_offset),
      .regs_shadow_gain  (regs_shadow_gain),
      .regs_commit       (regs_commit),
      .regs_bypass       (regs_bypass),
      .frm_swap_ok       (frm_swap_ok),
      .frm_chan          (frm_chan),
      .bank_busy         (bank_busy),
      .bank_offset       (bank_offset),
      .bank_gain         (bank_gain),
      .bank_bypass       (bank_bypass)
  );

  ogc_frame #(
      .NCH  (NCH),
      .BIN  (BIN),
      .BGAIN(BGAIN),
      .BOUT (BOUT)
  ) u_frame (
      .clk        (aclk),
      .rst_n      (rst_n),
      .inbuf_valid(inbuf_valid),
      .inbuf_last (inbuf_last),
      .dp_advance (dp_advance),
      .frm_admit  (frm_admit),
      .frm_chan   (frm_chan),
      .frm_last   (frm_last),
      .frm_swap_ok(frm_swap_ok),
      .frm_err_set(frm_err_set)
  );

  ogc_datapath #(
      .NCH  (NCH),
      .BIN  (BIN),
      .BGAIN(BGAIN),
      .BOUT (BOUT)
  ) u_datapath (
      .clk         (aclk),
      .rst_n       (rst_n),
      .frm_admit   (frm_admit),
      .inbuf_x     (inbuf_x),
      .frm_chan    (frm_chan),
      .frm_last    (frm_last),
      .bank_offset (bank_offset),
      .bank_gain   (bank_gain),
      .bank_bypass (bank_bypass),
      .outbuf_ready(outbuf_ready),
      .dp_advance  (dp_advance),
      .dp_valid_s3 (dp_valid_s3),
      .dp_res_s3   (dp_res_s3),
      .dp_last_s3  (dp_last_s3),
      .dp_sat_set  (dp_sat_set)
  );

  ogc_cal #(
      .NCH  (NCH),
      .BIN  (BIN),
      .BGAIN(BGAIN),
      .BOUT (BOUT)
  ) u_cal (
      .clk           (aclk),
      .rst_n         (rst_n),
      .regs_cal_start(regs_cal_start),
      .regs_cal_log2 (regs_cal_log2),
      .frm_swap_ok   (frm_swap_ok),
      .frm_admit     (frm_admit),
      .frm_chan      (frm_chan),
      .inbuf_x       (inbuf_x),
      .cal_busy      (cal_busy),
      .cal_done_set  (cal_done_set),
      .cal_result    (cal_result)
  );

  // Output buffer: m_axis_tvalid, m_axis_tdata and m_axis_tlast come straight from its flops.
  dsp_skid_buf #(
      .WIDTH(OGC_MW + 1)
  ) u_out_buf (
      .clk      (aclk),
      .rst_n    (rst_n),
      .in_valid (dp_valid_s3),
      .in_ready (outbuf_ready),
      .in_data  ({dp_last_s3, dp_res_s3}),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data (outbuf_data)
  );

endmodule
