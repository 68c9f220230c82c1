// Checker of cic_frame: the IDLE / CLEAR / RUN sequence with its drain and clear, the input
// buffer against a reference of the s_axis handshakes, tready only while enabled and equal to
// the buffer's room AND ENABLED in every cycle, admission with advance and the hold-off, the
// channel and decimation counters by the frame rules with FRAME_ERR, snapshot strobes aligned
// ORDER stages behind admission and at least NCH cycles apart, and the hold under a stall.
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
    s_axis_tdata,
    s_axis_tlast,
    regs_enable,
    regs_enable_nxt,
    regs_rate,
    frm_inbuf_ready,
    frm_advance,
    frm_clear,
    frm_enabled,
    frm_frame_err,
    frm_valid_s1,
    frm_chan_s1,
    frm_data_s1,
    frm_snap_en,
    frm_state,
    frm_chan_cnt,
    frm_dec_cnt,
    frm_rate_m1,
    frm_holdoff,
    frm_drain,
    frm_admit,
    frm_head_valid,
    frm_head_data
);

  `include "cic_params.vh"

  localparam int BUF_W = BIN + 1;

  input logic clk;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [BIN-1:0] s_axis_tdata;
  input logic s_axis_tlast;
  input logic regs_enable;
  input logic regs_enable_nxt;
  input logic [CIC_RW-1:0] regs_rate;
  input logic frm_inbuf_ready;
  input logic frm_advance;
  input logic frm_clear;
  input logic frm_enabled;
  input logic frm_frame_err;
  input logic frm_valid_s1;
  input logic [CIC_CW-1:0] frm_chan_s1;
  input logic [CIC_BREG-1:0] frm_data_s1;
  input logic frm_snap_en;
  input logic [1:0] frm_state;
  input logic [CIC_CW-1:0] frm_chan_cnt;
  input logic [CIC_RW-1:0] frm_dec_cnt;
  input logic [CIC_RW-1:0] frm_rate_m1;
  input logic [CIC_HOLD_W-1:0] frm_holdoff;
  input logic [CIC_DRAIN_W-1:0] frm_drain;
  input logic frm_admit;
  input logic frm_head_valid;
  input logic [BUF_W-1:0] frm_head_data;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [1:0] ST_IDLE = 2'b00;
  localparam logic [1:0] ST_CLEAR = 2'b01;
  localparam logic [1:0] ST_RUN = 2'b10;
  localparam int CNT_W = 16;
  localparam logic [1:0] INBUF_DEPTH = 2'd2;
  localparam logic [CIC_DRAIN_W-1:0] DRAIN_FULL = CIC_DRAIN_W'(CIC_DRAIN);
  localparam logic [CIC_BREG-1:0] WORD_PLUS_ONE = CIC_BREG'(1);
  localparam logic [CIC_BREG-1:0] WORD_MINUS_ONE = '1;

  // ---------------------------------------------------------------------------
  // Frame terms from the specification: the frame ends with TLAST or channel NCH-1; it is a
  // decimating frame at count R-1; the sample's word, sign-extended (BIN = 1: 0 is -1, 1 is +1).
  // ---------------------------------------------------------------------------
  wire chk_head_last = frm_head_data[BIN];
  wire [BIN-1:0] chk_head_word = frm_head_data[BIN-1:0];
  wire chk_chan_is_last = int'(frm_chan_cnt) == NCH - 1;
  wire chk_head_ends = chk_head_last || chk_chan_is_last;
  wire chk_head_decim = frm_dec_cnt == frm_rate_m1;
  wire chk_head_snap = chk_head_ends && chk_head_decim;
  wire chk_head_err = chk_head_last != chk_chan_is_last;
  wire [CIC_BREG-1:0] chk_word_sext = CIC_BREG'($signed(chk_head_word));
  wire [CIC_BREG-1:0] chk_word_exp = (BIN == 1) ?
      (chk_head_word[0] ? WORD_PLUS_ONE : WORD_MINUS_ONE) : chk_word_sext;
  wire chk_drained = !frm_head_valid && frm_drain == '0;
  wire chk_may_admit = frm_head_valid && frm_advance && !(chk_head_snap && frm_holdoff != '0);
  wire chk_frame_end = frm_admit && chk_head_ends;

  // Out of reset at the previous edge as well: the two-cycle properties compare with it.
  logic chk_was_live;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_was_live <= 1'b0;
    end else begin
      chk_was_live <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference input buffer: two entries, oldest in slot 0, pushed on the s_axis handshake and
  // popped on admission.
  // ---------------------------------------------------------------------------
  wire chk_push = s_axis_tvalid && s_axis_tready;
  wire [BUF_W-1:0] chk_in_entry = {s_axis_tlast, s_axis_tdata};
  logic [1:0] chk_in_count;
  logic [BUF_W-1:0] chk_in_entry0;
  logic [BUF_W-1:0] chk_in_entry1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_count <= 2'd0;
    end else begin
      chk_in_count <= chk_in_count + {1'b0, chk_push} - {1'b0, frm_admit};
    end
  end

  always_ff @(posedge clk) begin
    if (frm_admit) begin
      chk_in_entry0 <= chk_in_entry1;
    end
    if (chk_push) begin
      if (chk_in_count == 2'd0 || (chk_in_count == 2'd1 && frm_admit)) begin
        chk_in_entry0 <= chk_in_entry;
      end else begin
        chk_in_entry1 <= chk_in_entry;
      end
    end
  end

  // Reference snapshot pipeline: an admitted end of a decimating frame reaches the output of
  // integrator ORDER ORDER advancing edges after its admission edge.
  logic [ORDER:0] chk_snap_ref;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_snap_ref <= '0;
    end else if (frm_advance) begin
      chk_snap_ref <= {chk_snap_ref[ORDER-1:0], frm_admit && chk_head_snap};
    end
  end

  // Cycles since the last snapshot strobe, saturating.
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

  // ---------------------------------------------------------------------------
  // Sequence and its registers.
  // ---------------------------------------------------------------------------
  a_state_legal :
  assert property (frm_state != 2'b11)
  else $error("cic_frame: illegal sequence state");

  a_enabled_is_run :
  assert property (frm_enabled == (frm_state == ST_RUN && regs_enable))
  else $error("cic_frame: ENABLED does not follow RUN and ENABLE");

  a_no_admit_in_clear :
  assert property (frm_clear |-> !frm_head_valid && !frm_valid_s1)
  else $error("cic_frame: a sample in flight during the clear");

  a_rate_latched_legal :
  assert property (int'(frm_rate_m1) >= 1 && int'(frm_rate_m1) <= RMAX - 1)
  else $error("cic_frame: latched R-1 outside 1..RMAX-1");

  a_drain_range :
  assert property (int'(frm_drain) <= CIC_DRAIN)
  else $error("cic_frame: drain count above 2*ORDER+NCH+4");

  a_idle_at_release :
  assert property (!chk_was_live |-> frm_state == ST_IDLE && !s_axis_tready && !frm_valid_s1 &&
      frm_chan_cnt == '0 && frm_dec_cnt == '0 && frm_drain == '0 && !frm_frame_err)
  else $error("cic_frame: not idle when reset releases");

  // The input contract: regs_enable_nxt is the value regs_enable takes on the next edge.
  a_enable_nxt_contract :
  assert property (chk_was_live |-> regs_enable == $past(regs_enable_nxt))
  else $error("cic_frame: regs_enable did not follow regs_enable_nxt");

  a_seq_idle :
  assert property (chk_was_live && $past(
      frm_state
  ) == ST_IDLE |-> frm_state == (($past(
      regs_enable
  ) && $past(
      chk_drained
  )) ? ST_CLEAR : ST_IDLE))
  else $error("cic_frame: IDLE left other than to CLEAR once drained with ENABLE");

  a_seq_clear :
  assert property (chk_was_live && $past(
      frm_state
  ) == ST_CLEAR |-> frm_state == ($past(
      regs_enable
  ) ? ST_RUN : ST_IDLE))
  else $error("cic_frame: CLEAR not followed by RUN (ENABLE) or IDLE");

  a_seq_run :
  assert property (chk_was_live && $past(
      frm_state
  ) == ST_RUN |-> frm_state == ($past(
      regs_enable
  ) ? ST_RUN : ST_IDLE))
  else $error("cic_frame: RUN not kept with ENABLE or not left without it");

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

  a_clear_resets :
  assert property (frm_clear |=> frm_chan_cnt == '0 && frm_dec_cnt == '0 && frm_holdoff == '0)
  else $error("cic_frame: counters not cleared by the clear");

  a_rate_latch :
  assert property (chk_was_live |-> frm_rate_m1 == ($past(
      frm_clear
  ) ? $past(
      regs_rate
  ) - 1'b1 : $past(
      frm_rate_m1
  )))
  else $error("cic_frame: R-1 not latched at the clear, or changed outside it");

  a_drain_load :
  assert property (frm_admit |=> frm_drain == DRAIN_FULL)
  else $error("cic_frame: drain count not loaded by an admission");

  a_drain_step :
  assert property (!frm_admit && frm_advance |=> frm_drain == (($past(
      frm_drain
  ) == '0) ? '0 : $past(
      frm_drain
  ) - 1'b1))
  else $error("cic_frame: drain count did not step down on an advancing cycle");

  // ---------------------------------------------------------------------------
  // Input buffer and s_axis_tready.
  // ---------------------------------------------------------------------------
  a_ready_only_enabled :
  assert property (s_axis_tready |-> frm_enabled && regs_enable)
  else $error("cic_frame: s_axis_tready high while not enabled");

  a_tready_is_room_and_enabled :
  assert property (s_axis_tready == (frm_inbuf_ready && frm_enabled))
  else $error("cic_frame: s_axis_tready differs from buffer room AND ENABLED");

  a_tready_off :
  assert property (!regs_enable_nxt |=> !s_axis_tready && !frm_enabled)
  else $error("cic_frame: s_axis_tready or ENABLED high on the edge ENABLE = 0 executes");

  a_in_count_range :
  assert property (chk_in_count <= INBUF_DEPTH)
  else $error("cic_frame: more than two samples in the input buffer");

  a_tready_not_full :
  assert property (s_axis_tready |-> chk_in_count < INBUF_DEPTH)
  else $error("cic_frame: s_axis_tready with a full input buffer");

  a_room :
  assert property (chk_was_live |-> frm_inbuf_ready == (chk_in_count < INBUF_DEPTH))
  else $error("cic_frame: buffer room differs from fewer than two samples held");

  a_head_valid :
  assert property (frm_head_valid == (chk_in_count != 2'd0))
  else $error("cic_frame: buffer head valid differs from the samples held");

  a_head_data :
  assert property (frm_head_valid |-> frm_head_data == chk_in_entry0)
  else $error("cic_frame: buffer head is not the oldest accepted sample");

  // ---------------------------------------------------------------------------
  // Admission, counters, hold-off, FRAME_ERR.
  // ---------------------------------------------------------------------------
  a_admit_with_advance :
  assert property (frm_admit |-> frm_advance && frm_head_valid)
  else $error("cic_frame: admission without advance or without a sample");

  a_admit_no_idle :
  assert property (frm_admit == chk_may_admit)
  else $error("cic_frame: a waiting sample not admitted, or admitted inside the hold-off");

  a_chan_range :
  assert property (int'(frm_chan_cnt) < NCH)
  else $error("cic_frame: channel counter not below NCH");

  a_dec_range :
  assert property (frm_dec_cnt <= frm_rate_m1)
  else $error("cic_frame: decimation counter not below R");

  a_holdoff_range :
  assert property (int'(frm_holdoff) <= NCH - 1)
  else $error("cic_frame: hold-off above NCH-1");

  a_chan_steps :
  assert property (frm_admit && !frm_head_data[BIN] && int'(frm_chan_cnt) != NCH - 1 |=>
      int'(frm_chan_cnt) == int'($past(
      frm_chan_cnt
  )) + 1)
  else $error("cic_frame: channel counter did not step within a frame");

  a_chan_restarts :
  assert property (frm_admit && (frm_head_data[BIN] || int'(frm_chan_cnt) == NCH - 1) |=>
      frm_chan_cnt == '0)
  else $error("cic_frame: channel counter did not restart after the frame's end");

  a_chan_holds :
  assert property (!frm_admit && !frm_clear |=> $stable(frm_chan_cnt))
  else $error("cic_frame: channel counter moved without an admission");

  a_dec_steps :
  assert property (chk_frame_end && !chk_head_decim |=> frm_dec_cnt == $past(frm_dec_cnt) + 1'b1)
  else $error("cic_frame: decimation counter did not count an ended frame");

  a_dec_wraps :
  assert property (chk_frame_end && chk_head_decim |=> frm_dec_cnt == '0)
  else $error("cic_frame: decimation counter did not return to 0 after a decimating frame");

  a_dec_holds :
  assert property (!chk_frame_end && !frm_clear |=> $stable(frm_dec_cnt))
  else $error("cic_frame: decimation counter moved without the end of a frame");

  a_frame_err_pulse :
  assert property (frm_frame_err |-> $past(
      frm_admit
  ) && ($past(
      frm_head_data[BIN]
  ) != (int'($past(
      frm_chan_cnt
  )) == NCH - 1)))
  else $error("cic_frame: FRAME_ERR without a TLAST off channel NCH-1");

  a_frame_err_exact :
  assert property (chk_was_live |-> frm_frame_err == ($past(frm_admit) && $past(chk_head_err)))
  else $error("cic_frame: FRAME_ERR differs from a TLAST off channel NCH-1 admitted");

  a_no_snap_under_holdoff :
  assert property (frm_admit && chk_head_snap |-> frm_holdoff == '0)
  else $error("cic_frame: decimating frame ended inside the readout hold-off");

  // The admitted sample, its channel and its word.
  a_admit_data :
  assert property (frm_admit |=> frm_valid_s1 && frm_chan_s1 == $past(
      frm_chan_cnt
  ) && frm_data_s1 == $past(
      chk_word_exp
  ))
  else $error("cic_frame: admitted sample, channel or word wrong");

  a_no_admit_no_valid :
  assert property (frm_advance && !frm_admit |=> !frm_valid_s1)
  else $error("cic_frame: a sample valid without an admission");

  // Hold under a stall: every register keeps its value while advance is low (a clear in a
  // stalled cycle still resets the counters).
  a_stall_holds :
  assert property (!frm_advance && !frm_clear |=> $stable(
      frm_chan_cnt
  ) && $stable(
      frm_dec_cnt
  ) && $stable(
      frm_holdoff
  ) && $stable(
      frm_drain
  ) && $stable(
      frm_valid_s1
  ) && $stable(
      frm_chan_s1
  ) && $stable(
      frm_data_s1
  ) && !frm_frame_err)
  else $error("cic_frame: a register moved while advance was low");

  // ---------------------------------------------------------------------------
  // Snapshot strobe: exactly ORDER advancing cycles after the admission that ends a decimating
  // frame, and at least NCH cycles after the previous strobe.
  // ---------------------------------------------------------------------------
  a_snap_aligned :
  assert property (frm_snap_en == (chk_snap_ref[ORDER] && frm_advance))
  else $error("cic_frame: snapshot strobe not ORDER advancing stages behind its frame's end");

  a_snap_spacing :
  assert property (frm_snap_en |-> int'(chk_since_snap) >= NCH - 1)
  else $error("cic_frame: two snapshot strobes closer than NCH cycles");

  a_snap_with_advance :
  assert property (frm_snap_en |-> frm_advance)
  else $error("cic_frame: snapshot strobe without advance");

  c_frame_err :
  cover property (frm_frame_err);

  c_holdoff_stall :
  cover property (frm_head_valid && chk_head_snap && frm_holdoff != '0);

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
    .s_axis_tdata   (s_axis_tdata[BIN-1:0]),
    .s_axis_tlast   (s_axis_tlast),
    .regs_enable    (regs_enable),
    .regs_enable_nxt(regs_enable_nxt),
    .regs_rate      (regs_rate),
    .frm_inbuf_ready(frm_inbuf_ready),
    .frm_advance    (frm_advance),
    .frm_clear      (frm_clear),
    .frm_enabled    (frm_enabled),
    .frm_frame_err  (frm_frame_err),
    .frm_valid_s1   (frm_valid_s1),
    .frm_chan_s1    (frm_chan_s1),
    .frm_data_s1    (frm_data_s1),
    .frm_snap_en    (frm_snap_en),
    .frm_state      (frm_state),
    .frm_chan_cnt   (frm_chan_cnt),
    .frm_dec_cnt    (frm_dec_cnt),
    .frm_rate_m1    (frm_rate_m1),
    .frm_holdoff    (frm_holdoff),
    .frm_drain      (frm_drain),
    .frm_admit      (frm_admit),
    .frm_head_valid (frm_head_valid),
    .frm_head_data  (frm_head_data)
);

`default_nettype wire
