// Checker of lat_top: protocol rules on both stream ports, outputs never ahead of inputs,
// bounds on the samples in flight, the idle latency 2M + 5, sign-extended output data, no
// shadow write accepted while BUSY, reset behaviour of the ports, and the swap: every stage
// of every sample reads its coefficient from the set that was active when it was admitted.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module lat_top_chk #(
    parameter int M     = 8,
    parameter int BIN   = 16,
    parameter int BK    = 16,
    parameter int GUARD = 3,
    parameter int BOUT  = 16,
    parameter int E     = 1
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
    seq_advance,
    seq_admit,
    seq_valid_s0,
    seq_stage_s0,
    out_push_valid,
    outbuf_ready,
    bank_busy,
    bank_k_load,
    regs_commit_start,
    regs_shadow_k
);

  `include "lat_params.vh"

  input logic aclk;
  input logic aresetn;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [LAT_SW-1:0] s_axis_tdata;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [LAT_MW-1:0] m_axis_tdata;
  input logic s_axil_awready;
  input logic s_axil_wready;
  input logic s_axil_bvalid;
  input logic s_axil_arready;
  input logic s_axil_rvalid;
  input logic seq_advance;
  input logic seq_admit;
  input logic [LAT_EU-1:0] seq_valid_s0;
  input logic [LAT_EU*LAT_JW-1:0] seq_stage_s0;
  input logic out_push_valid;
  input logic outbuf_ready;
  input logic bank_busy;
  input logic [M-1:0] bank_k_load;
  input logic regs_commit_start;
  input logic [M*BK-1:0] regs_shadow_k;

  wire chk_in_reset = !rst_n;
  wire chk_aresetn_low = !aresetn;

  default clocking chk_clk @(posedge aclk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int BUF_DEPTH = 2;
  // Admitted and not yet in the output buffer: per cycle parity one sample per 2S cycles over
  // the 2M + 3 cycles from admission to push.
  localparam int ENGINE_MAX = 2 * LAT_EU + 4;
  localparam int IN_FLIGHT_MAX = BUF_DEPTH + ENGINE_MAX + BUF_DEPTH;
  localparam int CNT_W = 8;
  localparam int EPOCH_W = 8;
  localparam int HIST = 2 * M;

  // ---------------------------------------------------------------------------
  // Protocol rules of the stream ports (the AXI4-Lite rules are checked by
  // lat_regs_chk on the register file's ports).
  // ---------------------------------------------------------------------------
  dsp_axis_chk #(
      .DATA_W(LAT_SW)
  ) u_s_axis_chk (
      .clk  (aclk),
      .rst_n(rst_n),
      .valid(s_axis_tvalid),
      .ready(s_axis_tready),
      .data (s_axis_tdata)
  );

  dsp_axis_chk #(
      .DATA_W(LAT_MW)
  ) u_m_axis_chk (
      .clk  (aclk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data (m_axis_tdata)
  );

  // ---------------------------------------------------------------------------
  // Samples in flight.
  // ---------------------------------------------------------------------------
  wire s_hs = s_axis_tvalid && s_axis_tready;
  wire m_hs = m_axis_tvalid && m_axis_tready;
  wire outbuf_push = out_push_valid && outbuf_ready;

  logic [CNT_W-1:0] chk_in_flight;
  logic [CNT_W-1:0] chk_engine;

  always_ff @(posedge aclk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_flight <= '0;
      chk_engine    <= '0;
    end else begin
      chk_in_flight <= chk_in_flight + CNT_W'(s_hs) - CNT_W'(m_hs);
      chk_engine    <= chk_engine + CNT_W'(seq_admit) - CNT_W'(outbuf_push);
    end
  end

  a_out_after_in :
  assert property (m_hs |-> chk_in_flight != '0)
  else $error("lat_top: more outputs delivered than samples accepted");

  a_in_flight_bound :
  assert property (int'(chk_in_flight) <= IN_FLIGHT_MAX)
  else $error("lat_top: more samples in flight than the buffers and the pipeline hold");

  a_engine_push_after_admit :
  assert property (outbuf_push |-> chk_engine != '0)
  else $error("lat_top: a result left the engines without an admitted sample");

  a_engine_bound :
  assert property (int'(chk_engine) <= ENGINE_MAX)
  else $error("lat_top: more samples between admission and output than the schedule allows");

  a_idle_latency :
  assert property (s_hs && chk_in_flight == '0 |-> ##(LAT_LATENCY-1) !m_axis_tvalid
      ##1 m_axis_tvalid)
  else $error("lat_top: output of a sample into an idle block not offered after 2M+5 edges");

  a_m_tdata_sign_ext :
  assert property (m_axis_tvalid |-> $signed(
      m_axis_tdata
  ) == $signed(
      LAT_MW'($signed(m_axis_tdata[BOUT-1:0]))
  ))
  else $error("lat_top: m_axis_tdata not sign-extended from BOUT bits");

  a_shadow_locked :
  assert property (regs_commit_start || bank_busy |=> $stable(regs_shadow_k))
  else $error("lat_top: shadow write accepted while BUSY");

  // ---------------------------------------------------------------------------
  // Swap: the set epoch of every coefficient read equals the epoch of the
  // sample, taken at its admission. Stage m of a sample admitted in advancing
  // cycle a issues in advancing cycle a + 2m - 1; the history below is indexed
  // by advancing cycles since admission.
  // ---------------------------------------------------------------------------
  logic [EPOCH_W-1:0] chk_swaps;  // swap edges seen: loads of K[1]
  logic [EPOCH_W-1:0] chk_k_epoch[M];  // loads seen per stage
  logic [HIST:1] chk_hist_valid;
  logic [EPOCH_W-1:0] chk_hist_epoch[HIST+1];
  wire [EPOCH_W-1:0] adm_epoch = chk_swaps + EPOCH_W'(bank_k_load[0]);

  always_ff @(posedge aclk or negedge rst_n) begin
    if (!rst_n) begin
      chk_swaps <= '0;
      for (int i = 0; i < M; i++) chk_k_epoch[i] <= '0;
      chk_hist_valid <= '0;
      for (int i = 0; i <= HIST; i++) chk_hist_epoch[i] <= '0;
    end else begin
      if (bank_k_load[0]) chk_swaps <= chk_swaps + 1'b1;
      for (int i = 0; i < M; i++) begin
        if (bank_k_load[i]) chk_k_epoch[i] <= chk_k_epoch[i] + 1'b1;
      end
      if (seq_advance) begin
        chk_hist_valid <= {chk_hist_valid[HIST-1:1], seq_admit};
        chk_hist_epoch[1] <= adm_epoch;
        for (int i = 2; i <= HIST; i++) chk_hist_epoch[i] <= chk_hist_epoch[i-1];
      end
    end
  end

  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < LAT_EU; eng_idx++) begin : g_eng
      wire [LAT_JW-1:0] stage = seq_stage_s0[eng_idx*LAT_JW+:LAT_JW];
      wire [31:0] global_idx = 32'(eng_idx * LAT_S) + 32'(stage);  // stage m - 1
      wire [31:0] age = 2 * global_idx + 1;  // advancing cycles since admission

      a_issue_admitted :
      assert property (seq_valid_s0[eng_idx] |-> age <= HIST && chk_hist_valid[age])
      else $error("lat_top: an issue without the admission 2m-1 advancing cycles earlier");

      a_one_set_per_sample :
      assert property (seq_valid_s0[eng_idx] && age <= HIST |->
          chk_k_epoch[global_idx] == chk_hist_epoch[age])
      else $error("lat_top: a stage read a coefficient of another set than its sample's");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Reset: ports idle during reset; the ready outputs rise on the edge after the release.
  // ---------------------------------------------------------------------------
  wire ready_any = s_axis_tready || s_axil_awready || s_axil_wready || s_axil_arready;
  wire ready_all = s_axis_tready && s_axil_awready && s_axil_wready && s_axil_arready;

  a_reset_idle :
  assert property (@(posedge aclk) disable iff (1'b0)
      chk_in_reset ##1 chk_in_reset |-> !ready_any && !m_axis_tvalid && !s_axil_bvalid &&
          !s_axil_rvalid)
  else $error("lat_top: a port is not idle during reset");

  a_ready_release :
  assert property ($fell(chk_in_reset) |-> !ready_any ##1 ready_all)
  else $error("lat_top: ready outputs do not rise on the third edge after aresetn rises");

  a_reset_follows_aresetn :
  assert property (@(posedge aclk) disable iff (1'b0) chk_aresetn_low |-> chk_in_reset)
  else $error("lat_top: internal reset not asserted while aresetn is low");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_swap :
  cover property (bank_k_load[0]);

  c_swap_while_streaming :
  cover property (bank_k_load[0] && |seq_valid_s0);

  c_swap_stalled :
  cover property (bank_busy && !seq_advance && |seq_valid_s0);

  c_m_backpressure_stalls_s :
  cover property (s_axis_tvalid && !s_axis_tready && m_axis_tvalid && !m_axis_tready);

  c_reset_with_traffic :
  cover property (@(posedge aclk) disable iff (1'b0) chk_in_flight != '0 ##1 chk_in_reset);

endmodule

bind lat_top lat_top_chk #(
    .M    (M),
    .BIN  (BIN),
    .BK   (BK),
    .GUARD(GUARD),
    .BOUT (BOUT),
    .E    (E)
) u_lat_top_chk (
    .aclk             (aclk),
    .aresetn          (aresetn),
    .rst_n            (rst_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tdata     (s_axis_tdata),
    .m_axis_tvalid    (m_axis_tvalid),
    .m_axis_tready    (m_axis_tready),
    .m_axis_tdata     (m_axis_tdata),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_rvalid    (s_axil_rvalid),
    .seq_advance      (seq_advance),
    .seq_admit        (u_seq.seq_admit),
    .seq_valid_s0     (seq_valid_s0),
    .seq_stage_s0     (seq_stage_s0),
    .out_push_valid   (out_push_valid),
    .outbuf_ready     (outbuf_ready),
    .bank_busy        (bank_busy),
    .bank_k_load      (u_coeff_bank.bank_k_load),
    .regs_commit_start(regs_commit_start),
    .regs_shadow_k    (regs_shadow_k)
);

`default_nettype wire
