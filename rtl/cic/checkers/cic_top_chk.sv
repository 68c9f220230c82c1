// Checker of cic_top: protocol rules on both streams, outputs never ahead of the decimated
// frames, combs fed only with words of a decimated frame, TLAST on every NCH-th output word,
// tready only while enabled, sign-extended output, the idle latency and the ports in reset.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module cic_top_chk #(
    parameter int ORDER = 5,
    parameter int D     = 1,
    parameter int RMAX  = 64,
    parameter int BIN   = 4,
    parameter int BOUT  = 24,
    parameter int NCH   = 1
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
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_rvalid,
    frm_enabled,
    frm_advance,
    frm_snap_en,
    dec_valid_d1,
    frm_head_valid,
    frm_drain,
    frm_holdoff,
    frm_chan_cnt,
    frm_dec_cnt,
    frm_rate_m1
);

  `include "cic_params.vh"

  input logic aclk;
  input logic aresetn;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [CIC_SW-1:0] s_axis_tdata;
  input logic s_axis_tlast;
  input logic m_axis_tvalid;
  input logic m_axis_tready;
  input logic [CIC_MW-1:0] m_axis_tdata;
  input logic m_axis_tlast;
  input logic s_axil_awready;
  input logic s_axil_wready;
  input logic s_axil_arready;
  input logic s_axil_bvalid;
  input logic s_axil_rvalid;
  input logic frm_enabled;
  input logic frm_advance;
  input logic frm_snap_en;
  input logic dec_valid_d1;
  input logic frm_head_valid;
  input logic [CIC_DRAIN_W-1:0] frm_drain;
  input logic [CIC_HOLD_W-1:0] frm_holdoff;
  input logic [CIC_CW-1:0] frm_chan_cnt;
  input logic [CIC_RW-1:0] frm_dec_cnt;
  input logic [CIC_RW-1:0] frm_rate_m1;

  wire chk_in_reset = !rst_n;
  wire chk_aresetn_low = !aresetn;

  default clocking chk_clk @(posedge aclk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int CNT_W = 16;

  // ---------------------------------------------------------------------------
  // Protocol rules of the streams.
  // ---------------------------------------------------------------------------
  dsp_axis_chk #(
      .DATA_W(CIC_SW + 1)
  ) u_s_axis_chk (
      .clk  (aclk),
      .rst_n(rst_n),
      .valid(s_axis_tvalid),
      .ready(s_axis_tready),
      .data ({s_axis_tlast, s_axis_tdata})
  );

  dsp_axis_chk #(
      .DATA_W(CIC_MW + 1)
  ) u_m_axis_chk (
      .clk  (aclk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data ({m_axis_tlast, m_axis_tdata})
  );

  // The AXI4-Lite rules are checked by cic_regs_chk, bound to the register file.

  wire s_hs = s_axis_tvalid && s_axis_tready;
  wire m_hs = m_axis_tvalid && m_axis_tready;
  wire comb_load = frm_advance && dec_valid_d1;

  // ---------------------------------------------------------------------------
  // Credits: NCH words per snapshot for the combs' input and for m_axis.
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] chk_out_credit;
  logic [CNT_W-1:0] chk_comb_credit;
  logic [CIC_CW-1:0] chk_out_chan;

  always_ff @(posedge aclk or negedge rst_n) begin
    if (!rst_n) begin
      chk_out_credit  <= '0;
      chk_comb_credit <= '0;
      chk_out_chan    <= '0;
    end else begin
      chk_out_credit  <= chk_out_credit + (frm_snap_en ? CNT_W'(NCH) : '0) - CNT_W'(m_hs);
      chk_comb_credit <= chk_comb_credit + (frm_snap_en ? CNT_W'(NCH) : '0) - CNT_W'(comb_load);
      if (m_hs) begin
        chk_out_chan <= (int'(chk_out_chan) == NCH - 1) ? '0 : chk_out_chan + 1'b1;
      end
    end
  end

  a_out_after_decimation :
  assert property (m_hs |-> chk_out_credit != '0)
  else $error("cic_top: more output words than NCH per decimated frame");

  a_comb_only_decimated :
  assert property (comb_load |-> chk_comb_credit != '0)
  else $error("cic_top: a comb loaded a word that no decimated frame produced");

  a_tlast_on_last_channel :
  assert property (m_hs |-> m_axis_tlast == (int'(chk_out_chan) == NCH - 1))
  else $error("cic_top: m_axis_tlast not on channel NCH-1 of an output frame");

  a_ready_only_enabled :
  assert property (s_axis_tready |-> frm_enabled)
  else $error("cic_top: s_axis_tready high while disabled");

  a_m_tdata_sign_ext :
  assert property (m_axis_tvalid |-> $signed(
      m_axis_tdata
  ) == $signed(
      CIC_MW'($signed(m_axis_tdata[BOUT-1:0]))
  ))
  else $error("cic_top: m_axis_tdata not sign-extended from BOUT bits");

  // ---------------------------------------------------------------------------
  // Idle latency: the last sample of a decimating frame, accepted into an empty
  // pipeline at edge a, raises m_axis_tvalid on edge a + 2*ORDER+6, so its sampled
  // value is first high one edge later.
  // ---------------------------------------------------------------------------
  wire ends_decimating = (s_axis_tlast || int'(frm_chan_cnt) == NCH - 1) &&
      frm_dec_cnt == frm_rate_m1;
  wire idle_snap_sample = s_hs && !frm_head_valid && frm_drain == '0 && frm_holdoff == '0 &&
      !m_axis_tvalid && ends_decimating;

  a_idle_latency :
  assert property (idle_snap_sample |-> ##(CIC_LATENCY) !m_axis_tvalid ##1 m_axis_tvalid)
  else
    $error(
        "cic_top: first word of an output frame not offered 2*ORDER+6 edges after its last sample"
    );

  // ---------------------------------------------------------------------------
  // Reset: ports idle during reset; internal reset follows aresetn.
  // ---------------------------------------------------------------------------
  wire ready_any = s_axis_tready || s_axil_awready || s_axil_wready || s_axil_arready;

  a_reset_idle :
  assert property (@(posedge aclk) disable iff (1'b0)
      chk_in_reset ##1 chk_in_reset |-> !ready_any && !m_axis_tvalid && !s_axil_bvalid &&
          !s_axil_rvalid)
  else $error("cic_top: a port is not idle during reset");

  a_reset_follows_aresetn :
  assert property (@(posedge aclk) disable iff (1'b0) chk_aresetn_low |-> chk_in_reset)
  else $error("cic_top: internal reset not asserted while aresetn is low");

  c_idle_latency :
  cover property (idle_snap_sample);

  c_m_backpressure_stalls_s :
  cover property (s_axis_tvalid && !s_axis_tready && m_axis_tvalid && !m_axis_tready &&
      frm_enabled);

  c_full_rate :
  cover property (s_hs ##1 s_hs ##1 s_hs ##1 s_hs);

endmodule

bind cic_top cic_top_chk #(
    .ORDER(ORDER),
    .D    (D),
    .RMAX (RMAX),
    .BIN  (BIN),
    .BOUT (BOUT),
    .NCH  (NCH)
) u_cic_top_chk (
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
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_rvalid (s_axil_rvalid),
    .frm_enabled   (frm_enabled),
    .frm_advance   (frm_advance),
    .frm_snap_en   (frm_snap_en),
    .dec_valid_d1  (dec_valid_d1),
    .frm_head_valid(u_frame.frm_head_valid),
    .frm_drain     (u_frame.frm_drain),
    .frm_holdoff   (u_frame.frm_holdoff),
    .frm_chan_cnt  (u_frame.frm_chan_cnt),
    .frm_dec_cnt   (u_frame.frm_dec_cnt),
    .frm_rate_m1   (u_frame.frm_rate_m1)
);

`default_nettype wire
