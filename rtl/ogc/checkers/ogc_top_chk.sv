// Checker of ogc_top: protocol rules on the three ports, outputs never ahead of inputs, a bound
// on the samples in flight, the constant latency into an idle pipeline, the swap never inside a
// frame, sign extension of the output, and the ports in and out of reset.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module ogc_top_chk #(
    parameter int NCH   = 4,
    parameter int BIN   = 16,
    parameter int BGAIN = 18,
    parameter int BOUT  = 16
) (
    aclk,
    aresetn,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    frm_admit,
    inbuf_last,
    bank_swap,
    cal_busy
);

  `include "ogc_params.vh"

  input logic aclk;
  input logic aresetn;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [OGC_SW-1:0] s_axis_tdata;
  input logic s_axis_tlast;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [OGC_MW-1:0] m_axis_tdata;
  input logic m_axis_tlast;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [11:0] s_axil_awaddr;
  input logic [2:0] s_axil_awprot;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [31:0] s_axil_wdata;
  input logic [3:0] s_axil_wstrb;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [11:0] s_axil_araddr;
  input logic [2:0] s_axil_arprot;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic [31:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic frm_admit;
  input logic inbuf_last;
  input logic bank_swap;
  input logic cal_busy;

  // Properties are off while the block is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;
  wire chk_aresetn_low = !aresetn;

  default clocking chk_clk @(posedge aclk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int BUF_DEPTH = 2;
  localparam int PIPE_STAGES = 3;
  localparam int IN_FLIGHT_MAX = BUF_DEPTH + PIPE_STAGES + BUF_DEPTH;
  localparam int CNT_W = 8;

  // ---------------------------------------------------------------------------
  // Protocol rules of the ports; TLAST travels with the data.
  // ---------------------------------------------------------------------------
  dsp_axis_chk #(
      .DATA_W(OGC_SW + 1)
  ) u_s_axis_chk (
      .clk  (aclk),
      .rst_n(rst_n),
      .valid(s_axis_tvalid),
      .ready(s_axis_tready),
      .data ({s_axis_tlast, s_axis_tdata})
  );

  dsp_axis_chk #(
      .DATA_W(OGC_MW + 1)
  ) u_m_axis_chk (
      .clk  (aclk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data ({m_axis_tlast, m_axis_tdata})
  );

  dsp_axil_chk #(
      .ADDR_W     (12),
      .DATA_W     (32),
      .OUTSTANDING(2)
  ) u_axil_chk (
      .clk    (aclk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  // ---------------------------------------------------------------------------
  // Samples in flight: accepted on s_axis and not yet delivered on m_axis.
  // ---------------------------------------------------------------------------
  wire s_hs = s_axis_tvalid && s_axis_tready;
  wire m_hs = m_axis_tvalid && m_axis_tready;

  logic [CNT_W-1:0] chk_in_flight;

  always_ff @(posedge aclk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_flight <= '0;
    end else begin
      chk_in_flight <= chk_in_flight + CNT_W'(s_hs) - CNT_W'(m_hs);
    end
  end

  a_outputs_never_ahead :
  assert property (m_hs |-> chk_in_flight != '0)
  else $error("ogc_top: more outputs than inputs");

  a_in_flight_bound :
  assert property (int'(chk_in_flight) <= IN_FLIGHT_MAX)
  else $error("ogc_top: more samples in flight than the buffers and stages hold");

  a_idle_latency :
  assert property (s_hs && chk_in_flight == '0 |-> ##(OGC_LATENCY) !m_axis_tvalid ##1 m_axis_tvalid)
  else $error("ogc_top: output of a sample into an idle pipeline not offered after 4 edges");

  a_m_tdata_sign_ext :
  assert property (m_axis_tvalid |-> $signed(
      m_axis_tdata
  ) == $signed(
      OGC_MW'($signed(m_axis_tdata[BOUT-1:0]))
  ))
  else $error("ogc_top: m_axis_tdata not sign-extended from BOUT bits");

  // ---------------------------------------------------------------------------
  // Frames as admitted: the swap falls only where no frame is open after the edge.
  // ---------------------------------------------------------------------------
  logic chk_frame_open;

  always_ff @(posedge aclk or negedge rst_n) begin
    if (!rst_n) begin
      chk_frame_open <= 1'b0;
    end else if (frm_admit) begin
      chk_frame_open <= !inbuf_last;
    end
  end

  a_swap_between_frames :
  assert property (bank_swap |-> (frm_admit ? inbuf_last : !chk_frame_open))
  else $error("ogc_top: coefficient swap inside a frame");

  // ---------------------------------------------------------------------------
  // Reset: ports idle during reset; the ready outputs rise on the edge after the release.
  // ---------------------------------------------------------------------------
  wire ready_any = s_axis_tready || s_axil_awready || s_axil_wready || s_axil_arready;
  wire ready_all = s_axis_tready && s_axil_awready && s_axil_wready && s_axil_arready;

  a_reset_idle :
  assert property (@(posedge aclk) disable iff (1'b0)
      chk_in_reset ##1 chk_in_reset |-> !ready_any && !m_axis_tvalid && !s_axil_bvalid &&
          !s_axil_rvalid)
  else $error("ogc_top: a port is not idle during reset");

  a_ready_release :
  assert property ($fell(chk_in_reset) |-> !ready_any ##1 ready_all)
  else $error("ogc_top: ready outputs do not rise on the third edge after aresetn rises");

  a_reset_follows_aresetn :
  assert property (@(posedge aclk) disable iff (1'b0) chk_aresetn_low |-> chk_in_reset)
  else $error("ogc_top: internal reset not asserted while aresetn is low");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_swap_streaming :
  cover property (bank_swap && frm_admit);

  c_swap_stalled :
  cover property (bank_swap && m_axis_tvalid && !m_axis_tready);

  c_m_backpressure_stalls_s :
  cover property (s_axis_tvalid && !s_axis_tready && m_axis_tvalid && !m_axis_tready);

  c_full_in_flight :
  cover property (int'(chk_in_flight) == IN_FLIGHT_MAX);

  c_calibrate_streaming :
  cover property (cal_busy && s_hs && m_hs);

  c_reset_with_traffic :
  cover property (@(posedge aclk) disable iff (1'b0) chk_in_flight != '0 ##1 chk_in_reset);

endmodule

bind ogc_top ogc_top_chk #(
    .NCH  (NCH),
    .BIN  (BIN),
    .BGAIN(BGAIN),
    .BOUT (BOUT)
) u_ogc_top_chk (
    .aclk          (aclk),
    .aresetn       (aresetn),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tlast  (s_axis_tlast),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .frm_admit     (frm_admit),
    .inbuf_last    (inbuf_last),
    .bank_swap     (u_coeff_bank.bank_swap),
    .cal_busy      (cal_busy)
);

`default_nettype wire
