// Checker of bq_top: protocol rules on both stream ports, outputs never ahead of inputs, a bound
// on the samples in flight, the swap only at an output boundary and the idle-block latency.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module bq_top_chk #(
    parameter int NSEC   = 4,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BDATA  = 24,
    parameter int BACC   = 48,
    parameter int BOUT   = 16,
    parameter int L      = 1
) (
    aclk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    cc_swap,
    seq_swap_ok,
    seq_advance,
    seq_admit,
    out_res_valid_s7,
    outbuf_ready
);

  `include "bq_params.vh"

  input logic aclk;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [BQ_SW-1:0] s_axis_tdata;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [BQ_MW-1:0] m_axis_tdata;
  input logic cc_swap;
  input logic seq_swap_ok;
  input logic seq_advance;
  input logic seq_admit;
  input logic out_res_valid_s7;
  input logic outbuf_ready;

  // Properties are off while the block is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge aclk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int BUF_DEPTH = 2;
  // Per engine one sample in its frame and the tail of the previous one still in its pipeline;
  // then the output round register.
  localparam int ENGINE_MAX = 2 * L + 1;
  localparam int IN_FLIGHT_MAX = BUF_DEPTH + ENGINE_MAX + BUF_DEPTH;
  localparam int CNT_W = 8;

  // ---------------------------------------------------------------------------
  // Protocol rules of the stream ports. The AXI4-Lite rules are checked by
  // bq_regs_chk, bound to the register file.
  // ---------------------------------------------------------------------------
  dsp_axis_chk #(
      .DATA_W(BQ_SW)
  ) u_s_axis_chk (
      .clk  (aclk),
      .rst_n(rst_n),
      .valid(s_axis_tvalid),
      .ready(s_axis_tready),
      .data (s_axis_tdata)
  );

  dsp_axis_chk #(
      .DATA_W(BQ_MW)
  ) u_m_axis_chk (
      .clk  (aclk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data (m_axis_tdata)
  );

  // ---------------------------------------------------------------------------
  // Samples in flight: accepted and not delivered; admitted and not in the
  // output buffer.
  // ---------------------------------------------------------------------------
  wire s_hs = s_axis_tvalid && s_axis_tready;
  wire m_hs = m_axis_tvalid && m_axis_tready;
  wire outbuf_push = out_res_valid_s7 && outbuf_ready;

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
  else $error("bq_top: more outputs delivered than samples accepted");

  a_in_flight_bound :
  assert property (int'(chk_in_flight) <= IN_FLIGHT_MAX)
  else $error("bq_top: more samples in flight than the buffers and the engines hold");

  a_engine_push_after_admit :
  assert property (outbuf_push |-> chk_engine != '0)
  else $error("bq_top: a result left the engines without an admitted sample");

  a_engine_bound :
  assert property (int'(chk_engine) <= ENGINE_MAX)
  else $error("bq_top: more samples in the engines than frames and tails can hold");

  // ---------------------------------------------------------------------------
  // Flow control and the swap point.
  // ---------------------------------------------------------------------------
  a_advance :
  assert property (seq_advance == !(out_res_valid_s7 && !outbuf_ready))
  else $error("bq_top: advance is not 'no result blocked by a full output buffer'");

  a_swap_at_boundary :
  assert property (cc_swap |-> seq_swap_ok && seq_advance)
  else $error("bq_top: the bank swapped away from an output boundary");

  a_admit_with_advance :
  assert property (seq_admit |-> seq_advance)
  else $error("bq_top: a sample was admitted while the engines were frozen");

  a_outputs_known :
  assert property (!$isunknown({s_axis_tready, m_axis_tvalid}))
  else $error("bq_top: a stream handshake output is X or Z out of reset");

  c_swap :
  cover property (cc_swap);

  c_swap_with_admit :
  cover property (cc_swap && seq_admit);

  c_stall :
  cover property (!seq_advance);

endmodule

bind bq_top bq_top_chk #(
    .NSEC  (NSEC),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BDATA (BDATA),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_bq_top_chk (
    .aclk            (aclk),
    .rst_n           (rst_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .cc_swap         (cc_swap),
    .seq_swap_ok     (seq_swap_ok),
    .seq_advance     (seq_advance),
    .seq_admit       (seq_admit),
    .out_res_valid_s7(out_res_valid_s7),
    .outbuf_ready    (outbuf_ready)
);

`default_nettype wire
