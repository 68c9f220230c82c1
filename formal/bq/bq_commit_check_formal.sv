// Formal harness of bq_commit_check: the busy span and its SECTIONS+2-cycle walk, the verdict
// against the stability triangle at each checked section's own shadow SHIFT (|A2| < 2^SHIFT,
// |A1| < 2^SHIFT + A2) recomputed here exactly, without the clamp, the swap only while
// SWAP_PENDING with seq_swap_ok, the REJECTED updates and G = ceil(SECTIONS/L). The inputs
// follow the register file's guarantees: SECTIONS in 1..NSEC at the start and while busy, a
// commit start only while not busy, and the shadow (coefficients, SHIFT, SECTIONS) unchanged
// in every busy cycle. Every SHIFT field value is allowed, BACC-1 and above included. Each
// assertion mirrors one in bq_commit_check_chk; the state-level ones and the walk lemmas read
// the unit's registers.
module bq_commit_check_formal #(
    parameter NSEC   = 4,   // sections built
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // coefficient width, signed, two integer bits
    parameter BDATA  = 24,  // section data width
    parameter BACC   = 48,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 1    // MAC engines
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         regs_commit_start,
    input wire [    NSEC*5*BCOEFF-1:0] regs_shadow_coeff,
    input wire [NSEC*$clog2(BACC)-1:0] regs_shadow_shift,
    input wire [                  3:0] regs_shadow_sections,
    input wire                         seq_swap_ok
);

  `include "bq_params.vh"

  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] CHECK = 2'd1;
  localparam [1:0] SWAP_PENDING = 2'd2;
  localparam F_CNT_W = 5;
  localparam [F_CNT_W-1:0] F_CNT_MAX = {F_CNT_W{1'b1}};
  localparam [3:0] F_NSEC = NSEC;
  // Exact reference width: 2^SHIFT for every SHW-bit SHIFT, plus A2 and a sign.
  localparam REF_W = (1 << BQ_SHW) + 3;
  localparam POW_W = BCOEFF + 2;  // the unit's one-hot scale
  localparam [7:0] POW_TOP = BCOEFF + 1;  // the clamped exponent
  localparam IDX_W = BQ_SECIDX_W;

  wire       cc_busy;
  wire       cc_rejected;
  wire       cc_pending;
  wire       cc_swap;
  wire [3:0] cc_group;

  bq_commit_check #(
      .NSEC  (NSEC),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BDATA (BDATA),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_commit_start   (regs_commit_start),
      .regs_shadow_coeff   (regs_shadow_coeff),
      .regs_shadow_shift   (regs_shadow_shift),
      .regs_shadow_sections(regs_shadow_sections),
      .seq_swap_ok         (seq_swap_ok),
      .cc_busy             (cc_busy),
      .cc_rejected         (cc_rejected),
      .cc_pending          (cc_pending),
      .cc_swap             (cc_swap),
      .cc_group            (cc_group)
  );

  // State and walk registers of the unit (the checker is bound to the same).
  wire [       1:0] cc_state = dut.cc_state;
  wire              cc_walk_end = dut.cc_walk_end;
  wire [ IDX_W-1:0] cc_idx = dut.cc_idx;
  wire              cc_select_done = dut.cc_select_done;
  wire              cc_pair_valid = dut.cc_pair_valid;
  wire [BCOEFF-1:0] cc_a1 = dut.cc_a1;
  wire [BCOEFF-1:0] cc_a2 = dut.cc_a2;
  wire [ POW_W-1:0] cc_pow = dut.cc_pow;
  wire              cc_unstable_any = dut.cc_unstable_any;

  // Reset is asserted in the first cycle; afterwards it is free.
  reg               f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  // Registered copies standing in for $past.
  reg f_prev_rst_n = 1'b0;
  reg f_prev_lock;
  reg f_prev_start;
  reg f_prev_busy;
  reg f_prev_swap;
  reg f_prev_rejected;
  reg f_prev_stable;
  reg f_prev_walk_end;
  reg f_prev_idle;
  reg [NSEC*5*BCOEFF-1:0] f_prev_coeff;
  reg [NSEC*BQ_SHW-1:0] f_prev_shift;
  reg [3:0] f_prev_sections;
  reg [F_CNT_W-1:0] f_prev_cnt;
  reg [F_CNT_W-1:0] f_prev_last_check;

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;
  // A lock (busy or a commit start) on the last edge, out of reset.
  wire f_locked = f_live2 && f_prev_lock;

  // Environment: the register file holds SECTIONS in 1..NSEC (assumed where the unit uses it:
  // at the start and while busy), starts a commit only while not busy, and locks the shadow
  // from the start pulse until busy clears (assumed: unchanged in every busy cycle).
  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
    if (f_live) begin
      assume (!regs_commit_start || !cc_busy);
      if (regs_commit_start || cc_busy) begin
        assume (regs_shadow_sections >= 4'd1 && regs_shadow_sections <= F_NSEC);
      end
    end
    if (f_live2 && cc_busy) begin
      assume (regs_shadow_coeff == f_prev_coeff && regs_shadow_shift == f_prev_shift &&
          regs_shadow_sections == f_prev_sections);
    end
  end

  // Busy cycles since the commit start, saturating: busy cycle c is CHECK for c <= S+1.
  reg [F_CNT_W-1:0] f_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_cnt <= {F_CNT_W{1'b0}};
    end else if (regs_commit_start) begin
      f_cnt <= {F_CNT_W{1'b0}};
    end else if (cc_busy && f_cnt != F_CNT_MAX) begin
      f_cnt <= f_cnt + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Exact reference: section s is stable iff |A2| < 2^SHIFT_s and |A1| < 2^SHIFT_s + A2,
  // in REF_W-bit signed integers (no clamp). f_unst_pre[j]: a section among 0..j-1 is
  // unstable. The unit's clamped one-hot scale of each section, for the walk lemma.
  // ---------------------------------------------------------------------------
  wire [F_CNT_W-1:0] f_sections = {{(F_CNT_W - 4) {1'b0}}, regs_shadow_sections};
  wire [NSEC-1:0] f_ok;
  wire [NSEC:0] f_unst_pre;
  wire [BCOEFF-1:0] f_a1[0:NSEC-1];
  wire [BCOEFF-1:0] f_a2[0:NSEC-1];
  wire [POW_W-1:0] f_pow[0:NSEC-1];
  reg [NSEC-1:0] f_counted;

  assign f_unst_pre[0] = 1'b0;

  genvar sec_idx;
  generate
    for (sec_idx = 0; sec_idx < NSEC; sec_idx = sec_idx + 1) begin : g_ref
      wire [BQ_SHW-1:0] shift = regs_shadow_shift[sec_idx*BQ_SHW+:BQ_SHW];
      wire signed [REF_W-1:0] a1 = $signed(regs_shadow_coeff[(sec_idx*5+BQ_C_A1)*BCOEFF+:BCOEFF]);
      wire signed [REF_W-1:0] a2 = $signed(regs_shadow_coeff[(sec_idx*5+BQ_C_A2)*BCOEFF+:BCOEFF]);
      wire signed [REF_W-1:0] abs1 = (a1 < 0) ? -a1 : a1;
      wire signed [REF_W-1:0] abs2 = (a2 < 0) ? -a2 : a2;
      wire signed [REF_W-1:0] pow = {{(REF_W - 1) {1'b0}}, 1'b1} << shift;
      assign f_ok[sec_idx] = (abs2 < pow) && (abs1 < pow + a2);
      assign f_unst_pre[sec_idx+1] = f_unst_pre[sec_idx] || !f_ok[sec_idx];
      assign f_a1[sec_idx] = regs_shadow_coeff[(sec_idx*5+BQ_C_A1)*BCOEFF+:BCOEFF];
      assign f_a2[sec_idx] = regs_shadow_coeff[(sec_idx*5+BQ_C_A2)*BCOEFF+:BCOEFF];
      assign f_pow[sec_idx] = ({8'd0, shift} >= POW_TOP) ? ({{(POW_W - 1) {1'b0}}, 1'b1} << POW_TOP)
          : ({{(POW_W - 1) {1'b0}}, 1'b1} << shift);
    end
  endgenerate

  integer f_s;
  always @(*) begin
    for (f_s = 0; f_s < NSEC; f_s = f_s + 1) begin
      f_counted[f_s] = (f_s < regs_shadow_sections);
    end
  end

  // Stable set: every section below SECTIONS stable.
  wire f_stable = &(f_ok | ~f_counted);

  // G = ceil(SECTIONS/L): the largest k with (k-1)*L < SECTIONS.
  reg [3:0] f_group;
  integer f_k;

  always @(*) begin
    f_group = 4'd1;
    for (f_k = 2; f_k <= BQ_GMAX; f_k = f_k + 1) begin
      if ({4'd0, regs_shadow_sections} > (f_k - 1) * L) begin
        f_group = f_k;
      end
    end
  end

  always @(posedge clk) begin
    f_prev_rst_n    <= rst_n;
    f_prev_lock     <= cc_busy || regs_commit_start;
    f_prev_start    <= regs_commit_start;
    f_prev_busy     <= cc_busy;
    f_prev_swap     <= cc_swap;
    f_prev_rejected <= cc_rejected;
    f_prev_stable   <= f_stable;
    f_prev_walk_end <= cc_walk_end;
    f_prev_idle     <= (cc_state == IDLE);
    f_prev_coeff    <= regs_shadow_coeff;
    f_prev_shift    <= regs_shadow_shift;
    f_prev_sections <= regs_shadow_sections;
    f_prev_cnt      <= f_cnt;
  end

  wire f_fell_busy = !cc_busy && f_prev_busy;
  wire f_rose_busy = cc_busy && !f_prev_busy;
  wire f_in_check = (cc_state == CHECK);

  // The walk in busy cycle c of CHECK: sections 0..c-1 selected (next index c, 0 once all S
  // are), sections 0..c-2 compared (the operand registers hold section c-1 while valid).
  reg [F_CNT_W-1:0] f_added;
  wire [F_CNT_W-1:0] f_next_idx = (f_cnt >= f_sections) ? {F_CNT_W{1'b0}} : f_cnt;
  wire [F_CNT_W-1:0] f_last_check = f_sections + 1'b1;  // busy cycles 0..S+1 are the walk
  wire [F_CNT_W-1:0] f_pending_cnt = f_sections + 2'd2;

  always @(posedge clk) begin
    f_prev_last_check <= f_last_check;
  end

  always @(*) begin
    if (f_cnt == {F_CNT_W{1'b0}}) begin
      f_added = {F_CNT_W{1'b0}};
    end else if (f_cnt <= f_sections) begin
      f_added = f_cnt - 1'b1;
    end else begin
      f_added = f_sections;
    end
  end

  wire [BCOEFF-1:0] f_walk_a1 = f_a1[f_added];
  wire [BCOEFF-1:0] f_walk_a2 = f_a2[f_added];
  wire [ POW_W-1:0] f_walk_pow = f_pow[f_added];

  always @(*) begin
    if (f_live) begin
      // State, busy, pending and swap.
      f_state_legal : assert (cc_state == IDLE || cc_state == CHECK || cc_state == SWAP_PENDING);
      f_busy : assert (cc_busy == (cc_state != IDLE));
      f_pending : assert (cc_pending == (cc_state == SWAP_PENDING));
      f_swap : assert (cc_swap == (cc_state == SWAP_PENDING && seq_swap_ok));
      if (f_rose_busy) begin
        f_busy_from_start : assert (f_prev_start);
      end
      if (f_fell_busy && !f_prev_swap) begin
        f_reject_time : assert (f_prev_cnt == f_prev_last_check);
        f_rejected_set : assert (cc_rejected);
      end
      if (cc_swap) begin
        f_swap_not_early : assert (f_cnt >= f_pending_cnt);
        f_swap_when_ok : assert (cc_busy && seq_swap_ok);
      end
      if (cc_busy && f_cnt >= f_pending_cnt) begin
        f_swap_pending : assert (f_stable && (cc_swap == seq_swap_ok));
      end
      if (f_fell_busy) begin
        f_verdict : assert (f_prev_swap == f_prev_stable);
      end
      if (cc_rejected != f_prev_rejected) begin
        f_rejected_at_end : assert (f_fell_busy);
      end
      f_check_span : assert (f_in_check == (cc_busy && f_cnt <= f_last_check));
      f_walk_end_time : assert (cc_walk_end == (f_in_check && f_cnt == f_last_check));
      if (cc_busy) begin
        f_group_value : assert (cc_group == f_group);
        f_busy_locked : assert (f_locked);
      end
      // The walk: index in range; in CHECK index, done flag, pair valid, the selected pair
      // and scale, and the any-unstable flag follow the busy cycle; outside CHECK the walk
      // rests at zero.
      f_walk_idx_range : assert (cc_idx <= F_NSEC - 1'b1);
      if (f_in_check) begin
        f_walk_idx : assert (cc_idx == f_next_idx);
        f_walk_done : assert (cc_select_done == (f_cnt >= f_sections));
        f_walk_valid : assert (cc_pair_valid == (f_cnt != 0 && f_cnt <= f_sections));
        f_walk_unstable : assert (cc_unstable_any == f_unst_pre[f_added]);
        if (cc_pair_valid) begin
          f_walk_pair : assert (cc_a1 == f_walk_a1 && cc_a2 == f_walk_a2 && cc_pow == f_walk_pow);
        end
      end else begin
        f_walk_rest : assert (cc_idx == 0 && !cc_select_done && !cc_pair_valid && !cc_unstable_any);
      end
    end
    if (f_live2) begin
      if (f_prev_start && f_prev_idle) begin
        f_start : assert (cc_state == CHECK);
      end
      if (f_prev_walk_end) begin
        if (f_prev_stable) begin
          f_accept_stable : assert (cc_state == SWAP_PENDING);
        end else begin
          f_reject_unstable : assert (cc_state == IDLE && cc_rejected);
        end
      end
      if (cc_rejected != f_prev_rejected) begin
        f_rejected_changes : assert (f_prev_walk_end || f_prev_swap);
      end
      if (f_prev_swap) begin
        f_swap_clears_rejected : assert (!cc_rejected && cc_state == IDLE && !cc_swap);
      end
    end
    if (f_release) begin
      f_idle_at_release : assert (!cc_busy && !cc_rejected && !cc_swap);
    end
  end

  // Reachability of the proved behaviour (cover task): both verdicts, a rejection followed by
  // an accepted commit, a swap that waits, verdicts at a SHIFT other than F, the rejected pair
  // one below the clamp, an accepted set above it, and an unstable section past SECTIONS.
  wire [BQ_SHW-1:0] f_shift0 = regs_shadow_shift[BQ_SHW-1:0];
  localparam [BCOEFF-1:0] F_MOST_NEG = {1'b1, {(BCOEFF - 1) {1'b0}}};
  localparam [BQ_SHW-1:0] F_SHIFT_F = BQ_FRAC;
  localparam [7:0] F_BCOEFF = BCOEFF;

  always @(*) begin
    if (f_live) begin
      c_accept : cover (cc_swap);
      c_reject : cover (f_fell_busy && !f_prev_swap);
      c_reject_then_accept : cover (cc_rejected && cc_swap);
      c_swap_waits : cover (cc_pending && !seq_swap_ok);
      c_accept_shift_not_f : cover (cc_walk_end && f_stable && f_shift0 != F_SHIFT_F);
      c_reject_shift_not_f : cover (cc_walk_end && !f_stable && f_shift0 != F_SHIFT_F);
      c_reject_below_clamp :
      cover (cc_walk_end && !f_stable && regs_shadow_sections == 4'd1 &&
          {8'd0, f_shift0} == F_BCOEFF && f_a1[0] == F_MOST_NEG && f_a2[0] == F_MOST_NEG);
      c_accept_above_clamp :
      cover (cc_walk_end && f_stable && {8'd0, f_shift0} > POW_TOP && f_a2[0] == F_MOST_NEG);
      c_unchecked_unstable : cover (cc_walk_end && f_stable && !f_ok[NSEC-1]);
    end
  end

endmodule
