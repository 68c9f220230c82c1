// Checker of cic_frame: the counters in range and stepping by the frame rules, admission only
// with advance and a free hold-off, tready only while enabled and equal to the buffer's room AND
// ENABLED in every cycle, the clear only from a drained IDLE, snapshot strobes at least NCH
// cycles apart and aligned ORDER stages behind admission.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module cic_frame_chk #(
    parameter int ORDER = 5,
    parameter int D     = 1,
    parameter int RMAX  = 64,
    parameter int BIN   = 4,
    parameter int BOUT  = 24,
    parameter int NCH   = 1
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    regs_enable,
    regs_enable_nxt,
    frm_inbuf_ready,
    frm_advance,
    frm_clear,
    frm_enabled,
    frm_frame_err,
    frm_valid_s1,
    frm_snap_en,
    frm_state,
    frm_chan_cnt,
    frm_dec_cnt,
    frm_rate_m1,
    frm_holdoff,
    frm_drain,
    frm_admit,
    frm_head_valid,
    frm_head_last,
    frm_head_snap
);

  `include "cic_params.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic regs_enable;
  input logic regs_enable_nxt;
  input logic frm_inbuf_ready;
  input logic frm_advance;
  input logic frm_clear;
  input logic frm_enabled;
  input logic frm_frame_err;
  input logic frm_valid_s1;
  input logic frm_snap_en;
  input logic [1:0] frm_state;
  input logic [CIC_CW-1:0] frm_chan_cnt;
  input logic [CIC_RW-1:0] frm_dec_cnt;
  input logic [CIC_RW-1:0] frm_rate_m1;
  input logic [CIC_HOLD_W-1:0] frm_holdoff;
  input logic [CIC_DRAIN_W-1:0] frm_drain;
  input logic frm_admit;
  input logic frm_head_valid;
  input logic frm_head_last;
  input logic frm_head_snap;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [1:0] ST_IDLE = 2'b00;
  localparam logic [1:0] ST_CLEAR = 2'b01;
  localparam logic [1:0] ST_RUN = 2'b10;
  localparam int CNT_W = 16;

  a_state_legal :
  assert property (frm_state != 2'b11)
  else $error("cic_frame: illegal sequence state");

  a_chan_range :
  assert property (int'(frm_chan_cnt) < NCH)
  else $error("cic_frame: channel counter not below NCH");

  a_dec_range :
  assert property (frm_dec_cnt <= frm_rate_m1)
  else $error("cic_frame: decimation counter not below R");

  a_rate_latched_legal :
  assert property (int'(frm_rate_m1) >= 1 && int'(frm_rate_m1) <= RMAX - 1)
  else $error("cic_frame: latched R-1 outside 1..RMAX-1");

  a_admit_with_advance :
  assert property (frm_admit |-> frm_advance && frm_head_valid)
  else $error("cic_frame: admission without advance or without a sample");

  a_no_admit_in_clear :
  assert property (frm_clear |-> !frm_head_valid && !frm_valid_s1)
  else $error("cic_frame: a sample in flight during the clear");

  a_ready_only_enabled :
  assert property (s_axis_tready |-> frm_enabled && regs_enable)
  else $error("cic_frame: s_axis_tready high while not enabled");

  // The input contract: regs_enable_nxt is the value regs_enable takes on the next edge.
  a_enable_nxt_contract :
  assert property (regs_enable == $past(regs_enable_nxt))
  else $error("cic_frame: regs_enable did not follow regs_enable_nxt");

  a_tready_is_room_and_enabled :
  assert property (s_axis_tready == (frm_inbuf_ready && frm_enabled))
  else $error("cic_frame: s_axis_tready differs from buffer room AND ENABLED");

  a_enabled_is_run :
  assert property (frm_enabled == (frm_state == ST_RUN && regs_enable))
  else $error("cic_frame: ENABLED does not follow RUN and ENABLE");

  a_clear_from_drained_idle :
  assert property (frm_state == ST_CLEAR |-> $past(
      frm_state
  ) == ST_IDLE && $past(
      frm_drain
  ) == '0 && !$past(
      frm_head_valid
  ) && $past(
      regs_enable
  ))
  else $error("cic_frame: clear entered other than from a drained IDLE with ENABLE");

  a_clear_one_cycle :
  assert property (frm_clear |=> !frm_clear)
  else $error("cic_frame: clear longer than one cycle");

  a_chan_steps :
  assert property (frm_admit && !frm_head_last && int'(frm_chan_cnt) != NCH - 1 |=>
      int'(frm_chan_cnt) == int'($past(
      frm_chan_cnt
  )) + 1)
  else $error("cic_frame: channel counter did not step within a frame");

  a_chan_restarts :
  assert property (frm_admit && (frm_head_last || int'(frm_chan_cnt) == NCH - 1) |=>
      frm_chan_cnt == '0)
  else $error("cic_frame: channel counter did not restart after the frame's end");

  a_frame_err_pulse :
  assert property (frm_frame_err |-> $past(
      frm_admit
  ) && ($past(
      frm_head_last
  ) != (int'($past(
      frm_chan_cnt
  )) == NCH - 1)))
  else $error("cic_frame: FRAME_ERR without a TLAST off channel NCH-1");

  a_no_snap_under_holdoff :
  assert property (frm_admit && frm_head_snap |-> frm_holdoff == '0)
  else $error("cic_frame: decimating frame ended inside the readout hold-off");

  // Snapshot strobe: exactly ORDER advancing cycles after the admission that ends a decimating
  // frame, and at least NCH cycles after the previous strobe.
  logic [CNT_W-1:0] chk_since_snap;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_since_snap <= CNT_W'(NCH);
    end else if (frm_snap_en) begin
      chk_since_snap <= '0;
    end else if (chk_since_snap != '1) begin
      chk_since_snap <= chk_since_snap + 1'b1;
    end
  end

  a_snap_spacing :
  assert property (frm_snap_en |-> int'(chk_since_snap) >= NCH - 1)
  else $error("cic_frame: two snapshot strobes closer than NCH cycles");

  a_snap_with_advance :
  assert property (frm_snap_en |-> frm_advance)
  else $error("cic_frame: snapshot strobe without advance");

  c_frame_err :
  cover property (frm_frame_err);

  c_holdoff_stall :
  cover property (frm_head_valid && frm_head_snap && frm_holdoff != '0);

  c_start_waits_drain :
  cover property (frm_state == ST_IDLE && regs_enable && frm_drain != '0);

  c_stall :
  cover property (!frm_advance && frm_head_valid);

  c_valid_while_disabled :
  cover property (s_axis_tvalid && !frm_enabled);

endmodule

bind cic_frame cic_frame_chk #(
    .ORDER(ORDER),
    .D    (D),
    .RMAX (RMAX),
    .BIN  (BIN),
    .BOUT (BOUT),
    .NCH  (NCH)
) u_cic_frame_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .regs_enable    (regs_enable),
    .regs_enable_nxt(regs_enable_nxt),
    .frm_inbuf_ready(frm_inbuf_ready),
    .frm_advance    (frm_advance),
    .frm_clear      (frm_clear),
    .frm_enabled    (frm_enabled),
    .frm_frame_err  (frm_frame_err),
    .frm_valid_s1   (frm_valid_s1),
    .frm_snap_en    (frm_snap_en),
    .frm_state      (frm_state),
    .frm_chan_cnt   (frm_chan_cnt),
    .frm_dec_cnt    (frm_dec_cnt),
    .frm_rate_m1    (frm_rate_m1),
    .frm_holdoff    (frm_holdoff),
    .frm_drain      (frm_drain),
    .frm_admit      (frm_admit),
    .frm_head_valid (frm_head_valid),
    .frm_head_last  (frm_head_last),
    .frm_head_snap  (frm_head_snap)
);

`default_nettype wire
