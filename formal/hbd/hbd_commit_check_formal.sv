// Formal harness of the half-band decimator's commit check, dsp_commit_check at the block's
// mapping (NWORDS = K, WORD_W = BCOEFF, WEIGHT_LOG2 = 1, FIXED_EN = 1, FIXED_LOG2 = BCOEFF-2,
// BOUND_LOG2 = BACC-BIN, as hbd_top configures it): the busy span and its K+2-cycle walk, the
// verdict against the exact S = 2^(BCOEFF-2) + 2 * sum |C_k| < 2^(BACC-BIN), the swap only with
// swap_ok, REJECTED updates. The inputs follow the register file's guarantee that the shadow
// taps hold from a commit start until busy has fallen; the commit start itself is free, also
// while busy (the cell ignores it there). Each assertion mirrors one in dsp_commit_check_chk;
// the state-level ones and the walk lemmas read the cell's registers.
module hbd_commit_check_formal #(
    parameter NT     = 23,  // half-band taps, NT = 4K - 1
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // tap width, signed
    parameter BACC   = 40,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 3    // lanes
) (
    input wire                                             clk,
    input wire                                             rst_n,
    input wire                                             regs_commit_start,
    input wire [((NT+1)/4 >= 2 ? (NT+1)/4 : 2)*BCOEFF-1:0] regs_shadow_taps,
    input wire                                             ctl_swap_ok
);

  `include "hbd_params.vh"

  localparam K = HBD_KC;
  localparam [1:0] IDLE = 2'd0;
  localparam [1:0] CHECK = 2'd1;
  localparam [1:0] SWAP_PENDING = 2'd2;
  localparam F_CNT_W = 10;
  localparam [F_CNT_W-1:0] F_CNT_MAX = {F_CNT_W{1'b1}};
  localparam [F_CNT_W-1:0] F_TAPS = K;
  localparam [F_CNT_W-1:0] F_LAST_CHECK = K + 1;  // busy cycles 0..K+1 are the walk
  localparam [F_CNT_W-1:0] F_PENDING = K + 2;
  localparam [63:0] F_BOUND = 64'd1 << HBD_BOUND_LOG2;

  wire cc_busy;
  wire cc_rejected;
  wire cc_swap;

  // The cell as hbd_top configures it.
  dsp_commit_check #(
      .NWORDS     (K),
      .WORD_W     (BCOEFF),
      .WEIGHT_LOG2(1),
      .FIXED_EN   (1),
      .FIXED_LOG2 (HBD_CENTRE_LOG2),
      .BOUND_LOG2 (HBD_BOUND_LOG2)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit_start(regs_commit_start),
      .shadow_words(regs_shadow_taps),
      .swap_ok     (ctl_swap_ok),
      .busy        (cc_busy),
      .rejected    (cc_rejected),
      .swap        (cc_swap)
  );

  // Reset is asserted in the first cycle; afterwards it is free.
  reg f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  // Registered copies standing in for $past.
  reg f_prev_rst_n = 1'b0;
  reg f_prev_lock;
  reg f_prev_start_in;
  reg f_prev_start;
  reg f_prev_busy;
  reg f_prev_swap;
  reg f_prev_rejected;
  reg f_prev_accept;
  reg [K*BCOEFF-1:0] f_prev_taps;
  reg [F_CNT_W-1:0] f_prev_cnt;

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;
  // The shadow was locked on the last edge, so the taps have not changed since then.
  wire f_locked = f_live2 && f_prev_lock;
  // A commit start that the cell takes: one while busy is ignored.
  wire f_start = regs_commit_start && !cc_busy;

  // Environment: the register file locks the shadow (no write takes effect) from a commit
  // start until busy clears.
  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
    if (f_live2 && f_prev_lock) begin
      assume (regs_shadow_taps == f_prev_taps);
    end
  end

  // Busy cycles since the commit start that was taken, saturating.
  reg [F_CNT_W-1:0] f_cnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_cnt <= {F_CNT_W{1'b0}};
    end else if (f_start) begin
      f_cnt <= {F_CNT_W{1'b0}};
    end else if (cc_busy && f_cnt != F_CNT_MAX) begin
      f_cnt <= f_cnt + 1'b1;
    end
  end

  // Reference verdict: S over the shadow taps as a chain of prefix values, f_pre[j] = the
  // centre term 2^(BCOEFF-2) plus 2 |C_k| over taps 0..j-1. BCOEFF + ceil(log2 K) + 2 bits
  // cannot wrap: S <= 2^(BCOEFF-2) + 2K * 2^(BCOEFF-1) < 2^(BCOEFF+ceil(log2 K)+1).
  localparam F_SUM_W = BCOEFF + $clog2(K) + 2;
  localparam [F_SUM_W-1:0] F_FIXED = {{(F_SUM_W - 1) {1'b0}}, 1'b1} << HBD_CENTRE_LOG2;
  localparam [F_SUM_W-BCOEFF-2:0] F_ABS_PAD = {(F_SUM_W - BCOEFF - 1) {1'b0}};

  wire [BCOEFF-1:0] f_tap[0:K-1];
  wire [BCOEFF-1:0] f_abs[0:K-1];
  wire [F_SUM_W-1:0] f_twice_abs[0:K-1];
  wire [F_SUM_W-1:0] f_pre[0:K];

  assign f_pre[0] = F_FIXED;

  genvar tap_idx;
  generate
    for (tap_idx = 0; tap_idx < K; tap_idx = tap_idx + 1) begin : g_pre
      assign f_tap[tap_idx] = regs_shadow_taps[tap_idx*BCOEFF+:BCOEFF];
      // |-2^(BCOEFF-1)| = 2^(BCOEFF-1) still fits in BCOEFF unsigned bits.
      assign f_abs[tap_idx] = f_tap[tap_idx][BCOEFF-1] ? (~f_tap[tap_idx] + 1'b1) : f_tap[tap_idx];
      // Each unique tap counts twice: it stands for a symmetric pair of the full filter.
      assign f_twice_abs[tap_idx] = {F_ABS_PAD, f_abs[tap_idx], 1'b0};
      assign f_pre[tap_idx+1] = f_pre[tap_idx] + f_twice_abs[tap_idx];
    end
  endgenerate

  wire f_accept = f_pre[K] < F_BOUND;

  // Induction reference for the walk: the prefix values of the set under check, recomputed
  // while the shadow is free and carried over from the last cycle while it is locked. The
  // lemmas f_ref_base and g_ref_step[j].f_ref_step (the chain rebuilt on the current taps)
  // and f_ref_exact tie it to f_pre; carried over, it lets one induction step reuse the
  // values of the step before instead of comparing two chains over the taps of two cycles.
  reg [F_SUM_W-1:0] f_held_pre[0:K];
  wire [F_SUM_W-1:0] f_ref_pre[0:K];

  genvar ref_idx;
  generate
    for (ref_idx = 0; ref_idx <= K; ref_idx = ref_idx + 1) begin : g_ref
      assign f_ref_pre[ref_idx] = f_locked ? f_held_pre[ref_idx] : f_pre[ref_idx];
      always @(posedge clk) begin
        f_held_pre[ref_idx] <= f_ref_pre[ref_idx];
      end
    end
    for (ref_idx = 0; ref_idx < K; ref_idx = ref_idx + 1) begin : g_ref_step
      always @(*) begin
        if (f_live) begin
          f_ref_step : assert (f_ref_pre[ref_idx+1] == f_ref_pre[ref_idx] + f_twice_abs[ref_idx]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    f_prev_rst_n    <= rst_n;
    f_prev_lock     <= cc_busy || regs_commit_start;
    f_prev_start_in <= regs_commit_start;
    f_prev_start    <= f_start;
    f_prev_busy     <= cc_busy;
    f_prev_swap     <= cc_swap;
    f_prev_rejected <= cc_rejected;
    f_prev_accept   <= f_accept;
    f_prev_taps     <= regs_shadow_taps;
    f_prev_cnt      <= f_cnt;
  end

  wire f_fell_busy = !cc_busy && f_prev_busy;
  wire f_rose_busy = cc_busy && !f_prev_busy;
  wire [1:0] f_state = dut.cc_state;
  wire f_in_check = f_state == CHECK;

  // The walk in busy cycle c of CHECK: taps 0..c-1 selected (the next index c, back to 0
  // once all K are), taps 0..c-2 added (the operand register holds tap c-1 while valid).
  reg [F_CNT_W-1:0] f_added;
  wire [F_CNT_W-1:0] f_next_idx = (f_cnt >= F_TAPS) ? {F_CNT_W{1'b0}} : f_cnt;

  always @(*) begin
    if (f_cnt == {F_CNT_W{1'b0}}) begin
      f_added = {F_CNT_W{1'b0}};
    end else if (f_cnt <= F_TAPS) begin
      f_added = f_cnt - 1'b1;
    end else begin
      f_added = F_TAPS;
    end
  end

  always @(*) begin
    if (f_live) begin
      // Busy and swap.
      if (f_rose_busy) begin
        f_busy_from_start : assert (f_prev_start_in);
      end
      if (f_fell_busy && !f_prev_swap) begin
        f_reject_time : assert (f_prev_cnt == F_LAST_CHECK);
        f_rejected_set : assert (cc_rejected);
      end
      if (cc_swap) begin
        f_swap_not_early : assert (f_cnt >= F_PENDING);
        f_swap_when_ok : assert (cc_busy && ctl_swap_ok);
      end
      if (cc_busy && f_cnt >= F_PENDING) begin
        f_swap_pending : assert (f_accept && (cc_swap == ctl_swap_ok));
      end
      if (f_fell_busy) begin
        f_verdict : assert (f_prev_swap == f_prev_accept);
      end
      if (cc_rejected != f_prev_rejected) begin
        f_rejected_at_end : assert (f_fell_busy);
      end
      // State level: busy is state != IDLE, the walk is exactly the K+2 cycles in CHECK,
      // and the swap is SWAP_PENDING with swap_ok.
      f_state_legal : assert (f_state == IDLE || f_state == CHECK || f_state == SWAP_PENDING);
      f_busy_state : assert (cc_busy == (f_state != IDLE));
      f_check_span : assert ((f_state == CHECK) == (cc_busy && f_cnt <= F_LAST_CHECK));
      f_swap_state : assert (cc_swap == (f_state == SWAP_PENDING && ctl_swap_ok));
      // Induction lemmas. The reference chain starts at the centre term, matches the full
      // sum, and while busy it is the carried-over one.
      f_ref_base : assert (f_ref_pre[0] == F_FIXED);
      f_ref_exact : assert (f_ref_pre[K] == f_pre[K]);
      if (cc_busy) begin
        f_busy_locked : assert (f_locked);
      end
      // The walk: index in range; in CHECK index, done flag, tap valid, selected tap and
      // partial sum follow the busy cycle; outside CHECK the walk rests at the centre term.
      f_walk_idx_range : assert (dut.cc_idx < K);
      if (f_in_check) begin
        f_walk_idx : assert (dut.cc_idx == f_next_idx);
        f_walk_done : assert (dut.cc_select_done == (f_cnt >= F_TAPS));
        f_walk_valid : assert (dut.cc_tap_valid == (f_cnt != 0 && f_cnt <= F_TAPS));
        f_walk_sum : assert (dut.cc_sum == f_ref_pre[f_added]);
        if (dut.cc_tap_valid) begin
          f_walk_tap : assert (dut.cc_tap == f_tap[f_added]);
        end
      end else begin
        f_walk_rest :
        assert (dut.cc_idx == 0 && !dut.cc_select_done && !dut.cc_tap_valid &&
            dut.cc_sum == F_FIXED);
      end
    end
    if (f_live2) begin
      if (f_prev_start) begin
        f_start_sets_busy : assert (cc_busy);
      end
      if (f_prev_swap) begin
        f_swap_ends_busy : assert (!cc_busy && !cc_swap);
        f_rejected_clear : assert (!cc_rejected);
      end
    end
    if (f_release) begin
      f_idle_at_release : assert (!cc_busy && !cc_rejected && !cc_swap);
    end
  end

  // Reachability of the proved behaviour (cover tasks): an accepted set swaps, a set is
  // rejected, an accepted set waits for swap_ok, a commit start while busy is ignored, and a
  // rejection is followed by an accepted commit.
  always @(*) begin
    if (f_live) begin
      c_accept : cover (cc_swap);
      c_reject : cover (f_fell_busy && !f_prev_swap);
      c_swap_waits : cover (cc_busy && f_cnt >= F_PENDING && !ctl_swap_ok);
      c_start_while_busy : cover (regs_commit_start && cc_busy);
      c_reject_then_accept : cover (cc_rejected && cc_swap);
    end
  end

endmodule
