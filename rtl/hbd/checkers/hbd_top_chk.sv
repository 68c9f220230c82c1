// Checker of hbd_top: protocol rules on the stream ports, outputs never ahead of the even
// samples, bounds on the outputs in flight, the idle latency, reset behaviour of the ports, the
// swap point and the passes a stall can freeze.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module hbd_top_chk #(
    parameter int NT     = 23,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BACC   = 40,
    parameter int BOUT   = 16,
    parameter int L      = 3
) (
    aclk,
    aresetn,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    cc_swap,
    ctl_swap_ok,
    ctl_advance,
    ctl_valid_s1,
    ctl_pass_idx_s1,
    ctl_even_wr_en,
    ctl_odd_wr_en,
    fa_res_valid,
    outbuf_ready,
    bank_qout
);

  `include "hbd_params.vh"

  input logic aclk;
  input logic aresetn;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [HBD_SW-1:0] s_axis_tdata;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [HBD_MW-1:0] m_axis_tdata;
  input logic s_axil_awready;
  input logic s_axil_wready;
  input logic s_axil_bvalid;
  input logic s_axil_arready;
  input logic s_axil_rvalid;
  input logic cc_swap;
  input logic ctl_swap_ok;
  input logic ctl_advance;
  input logic ctl_valid_s1;
  input logic [HBD_PW-1:0] ctl_pass_idx_s1;
  input logic ctl_even_wr_en;
  input logic ctl_odd_wr_en;
  input logic fa_res_valid;
  input logic outbuf_ready;
  input logic [HBD_QW-1:0] bank_qout;

  // Properties are off while the block is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;
  wire chk_aresetn_low = !aresetn;

  default clocking chk_clk @(posedge aclk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int BUF_DEPTH = 2;
  // The input buffer holds two consecutive samples, so at most one even one.
  localparam int IN_BUF_EVEN_MAX = 1;
  // One output in issue plus the pipeline depth after it: fetch, multiply, accumulate, the
  // tree stages and the round stage.
  localparam int ENGINE_MAX = 1 + 4 + HBD_TREE_ST;
  localparam int OWED_MAX = IN_BUF_EVEN_MAX + ENGINE_MAX + BUF_DEPTH;
  localparam int LATENCY = HBD_P + HBD_LAT_K;
  localparam logic [HBD_PW-1:0] PASS_FIRST = '0;
  localparam logic [HBD_PW-1:0] PASS_LAST = HBD_PW'(HBD_P - 1);
  localparam int CNT_W = 8;
  localparam int STALL_PASS_MAX = (HBD_P - 1 < 3 + HBD_TREE_ST) ? HBD_P - 1 : 3 + HBD_TREE_ST;

  // ---------------------------------------------------------------------------
  // Protocol rules of the stream ports. The AXI4-Lite rules are checked by
  // dsp_axil_slave_chk, bound to the register file's slave.
  // ---------------------------------------------------------------------------
  dsp_axis_chk #(
      .DATA_W(HBD_SW)
  ) u_s_axis_chk (
      .clk  (aclk),
      .rst_n(rst_n),
      .valid(s_axis_tvalid),
      .ready(s_axis_tready),
      .data (s_axis_tdata)
  );

  dsp_axis_chk #(
      .DATA_W(HBD_MW)
  ) u_m_axis_chk (
      .clk  (aclk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data (m_axis_tdata)
  );

  // ---------------------------------------------------------------------------
  // Outputs owed: even samples accepted and their outputs not yet delivered; samples
  // accepted and not yet admitted; admitted outputs not yet in the output buffer.
  // ---------------------------------------------------------------------------
  wire s_hs = s_axis_tvalid && s_axis_tready;
  wire m_hs = m_axis_tvalid && m_axis_tready;
  wire outbuf_push = fa_res_valid && outbuf_ready;
  wire admit = ctl_even_wr_en || ctl_odd_wr_en;

  logic chk_in_odd;  // the next sample accepted is an odd one
  logic [CNT_W-1:0] chk_owed;
  logic [CNT_W-1:0] chk_buffered;
  logic [CNT_W-1:0] chk_engine;

  always_ff @(posedge aclk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_odd   <= 1'b0;
      chk_owed     <= '0;
      chk_buffered <= '0;
      chk_engine   <= '0;
    end else begin
      if (s_hs) begin
        chk_in_odd <= !chk_in_odd;
      end
      chk_owed     <= chk_owed + CNT_W'(s_hs && !chk_in_odd) - CNT_W'(m_hs);
      chk_buffered <= chk_buffered + CNT_W'(s_hs) - CNT_W'(admit);
      chk_engine   <= chk_engine + CNT_W'(ctl_even_wr_en) - CNT_W'(outbuf_push);
    end
  end

  a_out_after_in :
  assert property (m_hs |-> chk_owed != '0)
  else $error("hbd_top: more outputs delivered than even samples accepted");

  a_owed_bound :
  assert property (int'(chk_owed) <= OWED_MAX)
  else $error("hbd_top: more outputs owed than the buffers and the pipeline hold");

  a_admit_after_accept :
  assert property (admit |-> chk_buffered != '0)
  else $error("hbd_top: a sample was admitted that was never accepted");

  a_buffered_bound :
  assert property (int'(chk_buffered) <= BUF_DEPTH)
  else $error("hbd_top: more samples waiting than the input buffer holds");

  a_engine_push_after_admit :
  assert property (outbuf_push |-> chk_engine != '0)
  else $error("hbd_top: a result left the engine without an admitted even sample");

  a_engine_bound :
  assert property (int'(chk_engine) <= ENGINE_MAX)
  else $error("hbd_top: engine holds more than one output in issue plus the pipeline depth");

  // An even sample into an idle block (nothing owed, nothing waiting): its output is offered
  // P + LAT_K - 1 edges after its acceptance and taken on the next edge when m_axis is ready.
  a_idle_latency :
  assert property (s_hs && !chk_in_odd && chk_owed == '0 && chk_buffered == '0 |->
                   ##(LATENCY-1) !m_axis_tvalid ##1 m_axis_tvalid)
  else
    $error("hbd_top: output of an even sample into an idle block not offered after P+LAT_K edges");

  a_m_tdata_sign_ext :
  assert property (m_axis_tvalid |-> $signed(
      m_axis_tdata
  ) == $signed(
      HBD_MW'($signed(m_axis_tdata[BOUT-1:0]))
  ))
  else $error("hbd_top: m_axis_tdata not sign-extended from BOUT bits");

  // ---------------------------------------------------------------------------
  // Swap point: only at an output boundary, never between two fetches of one output.
  // ---------------------------------------------------------------------------
  wire fetch = ctl_advance && ctl_valid_s1;
  wire fetch_first = fetch && ctl_pass_idx_s1 == PASS_FIRST;
  wire fetch_last = fetch && ctl_pass_idx_s1 == PASS_LAST;

  logic chk_mid_output;
  logic [HBD_QW-1:0] chk_output_qout;

  always_ff @(posedge aclk or negedge rst_n) begin
    if (!rst_n) begin
      chk_mid_output <= 1'b0;
    end else if (fetch) begin
      chk_mid_output <= !fetch_last;
    end
  end

  always_ff @(posedge aclk) begin
    if (fetch_first) begin
      chk_output_qout <= bank_qout;
    end
  end

  a_swap_with_ok :
  assert property (cc_swap |-> ctl_swap_ok)
  else $error("hbd_top: swap without swap_ok");

  a_swap_between_outputs :
  assert property (cc_swap |-> !((chk_mid_output || fetch_first) && !fetch_last))
  else $error("hbd_top: swap while an output has fetched some but not all of its passes");

  // A stall starts only when a result reaches the round stage with the output buffer full,
  // 4+T edges after the last pass of its output issued: the issue stage can then hold at
  // most pass 3+T of a later output.
  a_stall_pass_bound :
  assert property (!ctl_advance && ctl_valid_s1 |-> int'(ctl_pass_idx_s1) <= STALL_PASS_MAX)
  else $error("hbd_top: issue stage frozen at a pass index above min(P-1, 3+T)");

  a_one_qout_per_output :
  assert property (fetch && ctl_pass_idx_s1 != PASS_FIRST |-> bank_qout == chk_output_qout)
  else $error("hbd_top: the active Qout changed between the passes of one output");

  // ---------------------------------------------------------------------------
  // Reset: ports idle during reset; the ready outputs rise on the edge after the release.
  // ---------------------------------------------------------------------------
  wire ready_any = s_axis_tready || s_axil_awready || s_axil_wready || s_axil_arready;
  wire ready_all = s_axis_tready && s_axil_awready && s_axil_wready && s_axil_arready;

  a_reset_idle :
  assert property (@(posedge aclk) disable iff (1'b0)
      chk_in_reset ##1 chk_in_reset |-> !ready_any && !m_axis_tvalid && !s_axil_bvalid &&
          !s_axil_rvalid)
  else $error("hbd_top: a port is not idle during reset");

  a_ready_release :
  assert property ($fell(chk_in_reset) |-> !ready_any ##1 ready_all)
  else $error("hbd_top: ready outputs do not rise on the third edge after aresetn rises");

  a_reset_follows_aresetn :
  assert property (@(posedge aclk) disable iff (1'b0) chk_aresetn_low |-> chk_in_reset)
  else $error("hbd_top: internal reset not asserted while aresetn is low");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_swap :
  cover property (cc_swap);

  c_swap_with_even_admit :
  cover property (cc_swap && ctl_even_wr_en);

  c_swap_with_odd_admit :
  cover property (cc_swap && ctl_odd_wr_en);

  c_swap_back_to_back :
  cover property (cc_swap && fetch_last);

  c_m_backpressure_stalls_s :
  cover property (s_axis_tvalid && !s_axis_tready && m_axis_tvalid && !m_axis_tready);

  c_full_owed :
  cover property (int'(chk_owed) >= OWED_MAX - 1);

  genvar pass_cov;
  generate
    for (pass_cov = 0; pass_cov <= STALL_PASS_MAX; pass_cov++) begin : g_stall_cov
      c_stall_at_pass :
      cover property (!ctl_advance && ctl_valid_s1 && int'(ctl_pass_idx_s1) == pass_cov);
    end
  endgenerate

  c_reset_with_traffic :
  cover property (@(posedge aclk) disable iff (1'b0) chk_owed != '0 ##1 chk_in_reset);

endmodule

bind hbd_top hbd_top_chk #(
    .NT    (NT),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_hbd_top_chk (
    .aclk           (aclk),
    .aresetn        (aresetn),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .s_axil_awready (s_axil_awready),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .cc_swap        (cc_swap),
    .ctl_swap_ok    (ctl_swap_ok),
    .ctl_advance    (ctl_advance),
    .ctl_valid_s1   (u_stream_ctl.ctl_valid_s1),
    .ctl_pass_idx_s1(ctl_pass_idx_s1),
    .ctl_even_wr_en (ctl_even_wr_en),
    .ctl_odd_wr_en  (ctl_odd_wr_en),
    .fa_res_valid   (fa_res_valid),
    .outbuf_ready   (outbuf_ready),
    .bank_qout      (bank_qout)
);

`default_nettype wire
