// Formal harness of cic_frame: the IDLE / CLEAR / RUN sequence with its drain and clear, the
// input buffer against a reference of the s_axis handshakes, s_axis_tready equal to the room
// AND ENABLED, admission with the hold-off, the channel and decimation counters with the TLAST
// rule and FRAME_ERR, the snapshot strobe against a reference pipeline that moves on advance,
// and the hold of every register while advance is low. All inputs are free apart from what the
// register file guarantees: regs_enable takes the value regs_enable_nxt had before each edge,
// and RATE is in 2..RMAX. Each assertion mirrors one in cic_frame_chk.
module cic_frame_formal #(
    parameter ORDER = 5,   // integrator and comb stages
    parameter D     = 1,   // differential delay of the combs
    parameter RMAX  = 64,  // largest decimation ratio
    parameter BIN   = 4,   // input width; 1 = one-bit modulator stream
    parameter BOUT  = 24,  // output width
    parameter NCH   = 1    // time-interleaved channels
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      s_axis_tvalid,
    input wire [ 8*((BIN+7)/8)-1:0] s_axis_tdata,
    input wire                      s_axis_tlast,
    input wire                      regs_enable_nxt,
    input wire [$clog2(RMAX+1)-1:0] regs_rate,
    input wire                      rnd_valid_r2,
    input wire                      outbuf_ready
);

  `include "cic_params.vh"

  localparam [1:0] ST_IDLE = 2'b00;
  localparam [1:0] ST_CLEAR = 2'b01;
  localparam [1:0] ST_RUN = 2'b10;
  localparam [CIC_CW-1:0] CHAN_LAST = CIC_CHAN_LAST[CIC_CW-1:0];
  localparam [CIC_RW-1:0] RATE_MIN = 2;
  localparam [CIC_RW-1:0] RATE_MAX = RMAX[CIC_RW-1:0];
  localparam [CIC_RW-1:0] RATE_M1_MAX = CIC_RATE_LAST[CIC_RW-1:0];
  localparam [CIC_HOLD_W-1:0] HOLD_MAX = CIC_CHAN_LAST[CIC_HOLD_W-1:0];
  localparam [CIC_DRAIN_W-1:0] DRAIN_FULL = CIC_DRAIN[CIC_DRAIN_W-1:0];
  localparam [1:0] INBUF_DEPTH = 2'd2;
  localparam [3:0] SNAP_GAP = NCH;  // strobes at least NCH cycles apart
  localparam [CIC_BREG-1:0] WORD_PLUS_ONE = 1;
  localparam [CIC_BREG-1:0] WORD_MINUS_ONE = {CIC_BREG{1'b1}};
  localparam BUF_W = BIN + 1;

  // ENABLE as the register file drives it: its flop, loaded with regs_enable_nxt.
  reg regs_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_enable <= 1'b0;
    end else begin
      regs_enable <= regs_enable_nxt;
    end
  end

  wire                s_axis_tready;
  wire                frm_advance;
  wire                frm_clear;
  wire                frm_enabled;
  wire                frm_frame_err;
  wire                frm_valid_s1;
  wire [  CIC_CW-1:0] frm_chan_s1;
  wire [CIC_BREG-1:0] frm_data_s1;
  wire                frm_snap_en;

  cic_frame #(
      .ORDER(ORDER),
      .D    (D),
      .RMAX (RMAX),
      .BIN  (BIN),
      .BOUT (BOUT),
      .NCH  (NCH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast),
      .regs_enable    (regs_enable),
      .regs_enable_nxt(regs_enable_nxt),
      .regs_rate      (regs_rate),
      .rnd_valid_r2   (rnd_valid_r2),
      .outbuf_ready   (outbuf_ready),
      .frm_advance    (frm_advance),
      .frm_clear      (frm_clear),
      .frm_enabled    (frm_enabled),
      .frm_frame_err  (frm_frame_err),
      .frm_valid_s1   (frm_valid_s1),
      .frm_chan_s1    (frm_chan_s1),
      .frm_data_s1    (frm_data_s1),
      .frm_snap_en    (frm_snap_en)
  );

  // Sequence, counters and the buffer's head, read from the unit (the checker is bound to the
  // same registers).
  wire [            1:0] frm_state = dut.frm_state;
  wire [     CIC_CW-1:0] frm_chan_cnt = dut.frm_chan_cnt;
  wire [     CIC_RW-1:0] frm_dec_cnt = dut.frm_dec_cnt;
  wire [     CIC_RW-1:0] frm_rate_m1 = dut.frm_rate_m1;
  wire [ CIC_HOLD_W-1:0] frm_holdoff = dut.frm_holdoff;
  wire [CIC_DRAIN_W-1:0] frm_drain = dut.frm_drain;
  wire                   frm_admit = dut.frm_admit;
  wire                   frm_inbuf_ready = dut.frm_inbuf_ready;
  wire                   frm_head_valid = dut.frm_head_valid;
  wire [      BUF_W-1:0] frm_head_data = dut.frm_head_data;

  // Reset is asserted in the first cycle; afterwards it is free.
  reg                    f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  // Environment: the register file keeps RATE in 2..RMAX.
  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
    assume (regs_rate >= RATE_MIN && regs_rate <= RATE_MAX);
  end

  // ---------------------------------------------------------------------------
  // Frame terms from the specification: the frame ends with TLAST or channel NCH-1; it is a
  // decimating frame at count R-1; the sample's word, sign-extended (BIN = 1: 0 is -1, 1 is +1).
  // ---------------------------------------------------------------------------
  wire head_last = frm_head_data[BIN];
  wire [BIN-1:0] head_word = frm_head_data[BIN-1:0];
  wire chan_is_last = (frm_chan_cnt == CHAN_LAST);
  wire head_ends = head_last || chan_is_last;
  wire head_decim = (frm_dec_cnt == frm_rate_m1);
  wire head_snap = head_ends && head_decim;
  wire head_err = head_last != chan_is_last;
  wire [CIC_BREG-1:0] word_sext = {{(CIC_BREG - BIN) {head_word[BIN-1]}}, head_word};
  wire [CIC_BREG-1:0] word_exp = (BIN == 1) ? (head_word[0] ? WORD_PLUS_ONE : WORD_MINUS_ONE) :
      word_sext;
  wire drained = !frm_head_valid && (frm_drain == {CIC_DRAIN_W{1'b0}});
  wire may_admit = frm_head_valid && frm_advance && !(head_snap && frm_holdoff != 0);

  // ---------------------------------------------------------------------------
  // Reference input buffer: two entries, oldest in slot 0, pushed on the s_axis handshake and
  // popped on admission.
  // ---------------------------------------------------------------------------
  wire in_push = s_axis_tvalid && s_axis_tready;
  wire [BUF_W-1:0] in_entry = {s_axis_tlast, s_axis_tdata[BIN-1:0]};

  reg [1:0] f_in_count;
  reg [BUF_W-1:0] f_in_entry0;
  reg [BUF_W-1:0] f_in_entry1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_in_count <= 2'd0;
    end else begin
      f_in_count <= f_in_count + {1'b0, in_push} - {1'b0, frm_admit};
    end
  end

  always @(posedge clk) begin
    if (frm_admit) begin
      f_in_entry0 <= f_in_entry1;
    end
    if (in_push) begin
      if (f_in_count == 2'd0 || (f_in_count == 2'd1 && frm_admit)) begin
        f_in_entry0 <= in_entry;
      end else begin
        f_in_entry1 <= in_entry;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference snapshot pipeline: the end of a decimating frame, admitted, reaches the output of
  // integrator ORDER ORDER advancing edges after its admission edge. And the cycles since the
  // last strobe, saturating at NCH.
  // ---------------------------------------------------------------------------
  reg [ORDER:0] f_snap_ref;
  reg [3:0] f_since_snap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_snap_ref   <= {(ORDER + 1) {1'b0}};
      f_since_snap <= SNAP_GAP;
    end else begin
      if (frm_advance) begin
        f_snap_ref <= {f_snap_ref[ORDER-1:0], frm_admit && head_snap};
      end
      if (frm_snap_en) begin
        f_since_snap <= 4'd0;
      end else if (f_since_snap != SNAP_GAP) begin
        f_since_snap <= f_since_snap + 4'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past.
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg [1:0] f_prev_state;
  reg f_prev_enable;
  reg f_prev_enable_nxt;
  reg f_prev_drained;
  reg [CIC_RW-1:0] f_prev_rate;
  reg f_prev_clear;
  reg f_prev_admit;
  reg f_prev_advance;
  reg f_prev_ends;
  reg f_prev_decim;
  reg f_prev_err;
  reg [CIC_CW-1:0] f_prev_chan;
  reg [CIC_RW-1:0] f_prev_dec;
  reg [CIC_RW-1:0] f_prev_rate_m1;
  reg [CIC_HOLD_W-1:0] f_prev_holdoff;
  reg [CIC_DRAIN_W-1:0] f_prev_drain;
  reg f_prev_valid_s1;
  reg [CIC_CW-1:0] f_prev_chan_s1;
  reg [CIC_BREG-1:0] f_prev_data_s1;
  reg [CIC_BREG-1:0] f_prev_word_exp;

  always @(posedge clk) begin
    f_prev_rst_n      <= rst_n;
    f_prev_state      <= frm_state;
    f_prev_enable     <= regs_enable;
    f_prev_enable_nxt <= regs_enable_nxt;
    f_prev_drained    <= drained;
    f_prev_rate       <= regs_rate;
    f_prev_clear      <= frm_clear;
    f_prev_admit      <= frm_admit;
    f_prev_advance    <= frm_advance;
    f_prev_ends       <= head_ends;
    f_prev_decim      <= head_decim;
    f_prev_err        <= head_err;
    f_prev_chan       <= frm_chan_cnt;
    f_prev_dec        <= frm_dec_cnt;
    f_prev_rate_m1    <= frm_rate_m1;
    f_prev_holdoff    <= frm_holdoff;
    f_prev_drain      <= frm_drain;
    f_prev_valid_s1   <= frm_valid_s1;
    f_prev_chan_s1    <= frm_chan_s1;
    f_prev_data_s1    <= frm_data_s1;
    f_prev_word_exp   <= word_exp;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;
  wire f_prev_frame_end = f_prev_admit && f_prev_ends;
  wire [CIC_DRAIN_W-1:0] drain_step = (f_prev_drain == {CIC_DRAIN_W{1'b0}}) ? f_prev_drain :
      f_prev_drain - 1'b1;

  // ---------------------------------------------------------------------------
  // Properties in one cycle.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      // Sequence and its registers.
      f_state_legal : assert (frm_state != 2'b11);
      f_enabled_is_run : assert (frm_enabled == (frm_state == ST_RUN && regs_enable));
      f_no_admit_in_clear : assert (!frm_clear || (!frm_head_valid && !frm_valid_s1));
      f_rate_latched_legal : assert (frm_rate_m1 >= 1 && frm_rate_m1 <= RATE_M1_MAX);
      f_drain_range : assert (frm_drain <= DRAIN_FULL);
      // Input buffer and s_axis_tready.
      f_ready_only_enabled : assert (!s_axis_tready || (frm_enabled && regs_enable));
      f_tready_is_room_and_enabled : assert (s_axis_tready == (frm_inbuf_ready && frm_enabled));
      f_in_count_range : assert (f_in_count <= INBUF_DEPTH);
      f_tready_not_full : assert (!s_axis_tready || f_in_count < INBUF_DEPTH);
      f_head_valid : assert (frm_head_valid == (f_in_count != 2'd0));
      f_head_data : assert (!frm_head_valid || frm_head_data == f_in_entry0);
      // Admission, counters, hold-off.
      f_admit_with_advance : assert (!frm_admit || (frm_advance && frm_head_valid));
      f_admit_no_idle : assert (frm_admit == may_admit);
      f_chan_range : assert (frm_chan_cnt <= CHAN_LAST);
      f_dec_range : assert (frm_dec_cnt <= frm_rate_m1);
      f_holdoff_range : assert (frm_holdoff <= HOLD_MAX);
      f_no_snap_under_holdoff : assert (!(frm_admit && head_snap) || frm_holdoff == 0);
      // Snapshot strobe.
      f_snap_aligned : assert (frm_snap_en == (f_snap_ref[ORDER] && frm_advance));
      f_snap_with_advance : assert (!frm_snap_en || frm_advance);
      f_snap_spacing : assert (!frm_snap_en || f_since_snap >= SNAP_GAP - 4'd1);
    end
    if (f_release) begin
      f_idle_at_release :
      assert (frm_state == ST_IDLE && !s_axis_tready && !frm_valid_s1 && frm_chan_cnt == 0 &&
          frm_dec_cnt == 0 && frm_drain == 0 && !frm_frame_err);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties over two cycles, both out of reset.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live2) begin
      // ENABLE follows its next value (the harness drives it so; the checker asserts it).
      f_enable_nxt_contract : assert (regs_enable == f_prev_enable_nxt);
      // The sequence: IDLE -> CLEAR with ENABLE once drained; CLEAR -> RUN with ENABLE;
      // RUN -> IDLE without ENABLE; CLEAR and IDLE go back to IDLE without ENABLE.
      if (f_prev_state == ST_IDLE) begin
        f_seq_idle : assert (frm_state == ((f_prev_enable && f_prev_drained) ? ST_CLEAR : ST_IDLE));
      end
      if (f_prev_state == ST_CLEAR) begin
        f_seq_clear : assert (frm_state == (f_prev_enable ? ST_RUN : ST_IDLE));
      end
      if (f_prev_state == ST_RUN) begin
        f_seq_run : assert (frm_state == (f_prev_enable ? ST_RUN : ST_IDLE));
      end
      if (frm_state == ST_CLEAR) begin
        f_clear_from_drained_idle :
        assert (f_prev_state == ST_IDLE && f_prev_drained && f_prev_enable);
      end
      if (f_prev_clear) begin
        f_clear_one_cycle : assert (!frm_clear);
        f_clear_resets : assert (frm_chan_cnt == 0 && frm_dec_cnt == 0 && frm_holdoff == 0);
      end
      f_rate_latch : assert (frm_rate_m1 == (f_prev_clear ? f_prev_rate - 1'b1 : f_prev_rate_m1));
      // ENABLE = 0 drops s_axis_tready on the edge that executes it.
      if (!f_prev_enable_nxt) begin
        f_tready_off : assert (!s_axis_tready && !frm_enabled);
      end
      f_room : assert (frm_inbuf_ready == (f_in_count < INBUF_DEPTH));
      // Channel counter: steps within a frame, 0 after its end, holds otherwise.
      if (f_prev_admit && !f_prev_ends) begin
        f_chan_steps : assert (frm_chan_cnt == f_prev_chan + 1'b1);
      end
      if (f_prev_frame_end) begin
        f_chan_restarts : assert (frm_chan_cnt == 0);
      end
      if (!f_prev_admit && !f_prev_clear) begin
        f_chan_holds : assert (frm_chan_cnt == f_prev_chan);
      end
      // Decimation counter: counts ended frames 0..R-1.
      if (f_prev_frame_end && !f_prev_decim) begin
        f_dec_steps : assert (frm_dec_cnt == f_prev_dec + 1'b1);
      end
      if (f_prev_frame_end && f_prev_decim) begin
        f_dec_wraps : assert (frm_dec_cnt == 0);
      end
      if (!f_prev_frame_end && !f_prev_clear) begin
        f_dec_holds : assert (frm_dec_cnt == f_prev_dec);
      end
      // FRAME_ERR: a one-cycle pulse exactly after a sample whose TLAST is off channel NCH-1.
      f_frame_err_exact : assert (frm_frame_err == (f_prev_admit && f_prev_err));
      // Drain count: loaded by an admission, down by one per advancing cycle to zero.
      if (f_prev_admit) begin
        f_drain_load : assert (frm_drain == DRAIN_FULL);
      end
      if (!f_prev_admit && f_prev_advance) begin
        f_drain_step : assert (frm_drain == drain_step);
      end
      // The admitted sample, its channel and its word.
      if (f_prev_admit) begin
        f_admit_data :
        assert (frm_valid_s1 && frm_chan_s1 == f_prev_chan && frm_data_s1 == f_prev_word_exp);
      end
      if (f_prev_advance && !f_prev_admit) begin
        f_no_admit_no_valid : assert (!frm_valid_s1);
      end
      // Hold under stall: every register of the unit keeps its value while advance is low
      // (a clear in a stalled cycle still resets the counters).
      if (!f_prev_advance && !f_prev_clear) begin
        f_stall_holds :
        assert (frm_chan_cnt == f_prev_chan && frm_dec_cnt == f_prev_dec &&
            frm_holdoff == f_prev_holdoff && frm_drain == f_prev_drain &&
            frm_valid_s1 == f_prev_valid_s1 && frm_chan_s1 == f_prev_chan_s1 &&
            frm_data_s1 == f_prev_data_s1 && !frm_frame_err);
      end
    end
  end

  // Reachability of the proved behaviour (cover task); f_seen_run marks a second start.
  reg f_seen_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_seen_run <= 1'b0;
    end else if (frm_state == ST_RUN) begin
      f_seen_run <= 1'b1;
    end
  end

  always @(*) begin
    if (f_live) begin
      c_run : cover (frm_enabled && s_axis_tready);
      c_frame_err : cover (frm_frame_err);
      c_early_last : cover (frm_admit && head_last && !chan_is_last);
      c_snap : cover (frm_snap_en);
      c_holdoff_stall : cover (frm_head_valid && frm_advance && head_snap && frm_holdoff != 0);
      c_start_waits_drain : cover (frm_state == ST_IDLE && regs_enable && frm_drain != 0);
      c_stall : cover (!frm_advance && frm_head_valid);
      c_full : cover (f_in_count == INBUF_DEPTH && frm_enabled);
      c_disable_with_samples : cover (frm_state == ST_IDLE && frm_head_valid);
      c_restart : cover (frm_clear && f_seen_run);
    end
  end

endmodule
