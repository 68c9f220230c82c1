// Checker of fir_commit_check: busy from the commit start to the swap or rejection, the verdict
// against the sum of |b_i| recomputed here, swap only at an output boundary, REJECTED updates,
// and the walk registers (index, done, tap valid, operand, partial sum) cycle by cycle.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module fir_commit_check_chk #(
    parameter int N      = 32,
    parameter int BIN    = 8,
    parameter int BCOEFF = 12,
    parameter int BACC   = 24,
    parameter int BOUT   = 12,
    parameter int L      = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        regs_commit_start,
    input logic [        N*BCOEFF-1:0] regs_shadow_taps,
    input logic                        ctl_swap_ok,
    input logic                        cc_busy,
    input logic                        cc_rejected,
    input logic                        cc_swap,
    // The state register decoded with the unit's own named states, in the bind.
    input logic                        cc_in_idle,
    input logic                        cc_in_check,
    input logic                        cc_in_pending,
    // The walk registers of the unit, through the bind.
    input logic [       $clog2(N)-1:0] cc_idx,
    input logic                        cc_select_done,
    input logic                        cc_tap_valid,
    input logic [          BCOEFF-1:0] cc_tap,
    input logic [BCOEFF+$clog2(N)-1:0] cc_sum
);

  `include "fir_params.vh"

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // The walk spends N+2 cycles in CHECK after the commit start; a rejected set leaves BUSY
  // then, an accepted one waits at least one more cycle in SWAP_PENDING.
  localparam int CHK_CNT_W = 10;
  localparam logic [CHK_CNT_W-1:0] CHK_CNT_MAX = {CHK_CNT_W{1'b1}};
  localparam logic [CHK_CNT_W-1:0] CHK_TAPS = CHK_CNT_W'(N);
  localparam logic [CHK_CNT_W-1:0] CHK_LAST_CHECK = CHK_CNT_W'(N + 1);
  localparam logic [CHK_CNT_W-1:0] CHK_PENDING = CHK_CNT_W'(N + 2);
  localparam longint CHK_BOUND = longint'(1) << (BACC - BIN);
  // Prefix sums of |b_i| in the width of the unit's sum, which cannot wrap.
  localparam int CHK_SUM_W = BCOEFF + $clog2(N);
  localparam int CHK_PRE_W = (N + 1) * CHK_SUM_W;

  // Sum of |b_i| over the shadow taps, in a width that cannot wrap.
  function automatic longint abs_tap_sum(input logic [N*BCOEFF-1:0] taps);
    longint sum;
    longint tap;
    sum = 0;
    for (int i = 0; i < N; i++) begin
      tap = longint'($signed(taps[i*BCOEFF+:BCOEFF]));
      sum += (tap < 0) ? -tap : tap;
    end
    return sum;
  endfunction

  // |b_idx|, zero-extended to the width of the sums.
  function automatic logic [CHK_SUM_W-1:0] abs_tap(input logic [N*BCOEFF-1:0] taps, input int idx);
    longint tap;
    tap = longint'($signed(taps[idx*BCOEFF+:BCOEFF]));
    return CHK_SUM_W'((tap < 0) ? -tap : tap);
  endfunction

  // Prefix sums: element j (bits j*CHK_SUM_W up) is the sum of |b_i| over taps 0..j-1.
  function automatic logic [CHK_PRE_W-1:0] abs_prefix_sums(input logic [N*BCOEFF-1:0] taps);
    logic [CHK_PRE_W-1:0] sums;
    longint sum;
    longint tap;
    sums = '0;
    sum  = 0;
    for (int i = 0; i < N; i++) begin
      tap = longint'($signed(taps[i*BCOEFF+:BCOEFF]));
      sum += (tap < 0) ? -tap : tap;
      sums[(i+1)*CHK_SUM_W+:CHK_SUM_W] = CHK_SUM_W'(sum);
    end
    return sums;
  endfunction

  wire chk_accept = abs_tap_sum(regs_shadow_taps) < CHK_BOUND;

  // Busy cycles since the commit start, saturating.
  logic [CHK_CNT_W-1:0] chk_busy_cnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_busy_cnt <= '0;
    end else if (regs_commit_start) begin
      chk_busy_cnt <= '0;
    end else if (cc_busy && chk_busy_cnt != CHK_CNT_MAX) begin
      chk_busy_cnt <= chk_busy_cnt + 1'b1;
    end
  end

  // The shadow was locked (busy or a commit start) on the last edge, out of reset.
  logic chk_prev_live;
  logic chk_prev_lock;

  always_ff @(posedge clk) begin
    chk_prev_live <= !chk_in_reset;
    chk_prev_lock <= cc_busy || regs_commit_start;
  end

  wire chk_locked = !chk_in_reset && chk_prev_live && chk_prev_lock;

  // Prefix sums of the set under check, as the formal harness keeps them: recomputed while
  // the shadow is free, carried over from the last cycle while it is locked. They agree
  // with the sums of the current taps only if the taps stayed put.
  logic [CHK_PRE_W-1:0] chk_pre;
  logic [CHK_PRE_W-1:0] chk_ref_pre;
  logic [CHK_PRE_W-1:0] chk_held_pre;

  assign chk_pre     = abs_prefix_sums(regs_shadow_taps);
  assign chk_ref_pre = chk_locked ? chk_held_pre : chk_pre;

  always_ff @(posedge clk) begin
    chk_held_pre <= chk_ref_pre;
  end

  // The walk in busy cycle c of CHECK: taps 0..c-1 selected (the next index c, back to 0
  // once all N are), taps 0..c-2 added (the operand register holds tap c-1 while valid).
  logic [CHK_CNT_W-1:0] chk_added;
  wire  [CHK_CNT_W-1:0] chk_next_idx = (chk_busy_cnt >= CHK_TAPS) ? '0 : chk_busy_cnt;

  always_comb begin
    if (chk_busy_cnt == '0) begin
      chk_added = '0;
    end else if (chk_busy_cnt <= CHK_TAPS) begin
      chk_added = chk_busy_cnt - 1'b1;
    end else begin
      chk_added = CHK_TAPS;
    end
  end

  wire [CHK_SUM_W-1:0] chk_walk_sum = chk_ref_pre[32'(chk_added)*CHK_SUM_W+:CHK_SUM_W];
  wire [   BCOEFF-1:0] chk_walk_tap = regs_shadow_taps[32'(chk_added)*BCOEFF+:BCOEFF];

  // ---------------------------------------------------------------------------
  // Busy and swap
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (regs_commit_start |-> !cc_busy)
  else $error("fir_commit_check: commit start while a check or a swap is pending");

  a_start_sets_busy :
  assert property (regs_commit_start |=> cc_busy)
  else $error("fir_commit_check: commit start did not set busy");

  a_busy_from_start :
  assert property ($rose(cc_busy) |-> $past(regs_commit_start))
  else $error("fir_commit_check: busy rose without a commit start");

  a_reject_time :
  assert property ($fell(cc_busy) && !$past(cc_swap) |-> $past(chk_busy_cnt) == CHK_LAST_CHECK)
  else $error("fir_commit_check: rejection not after exactly N+2 cycles in CHECK");

  a_swap_not_early :
  assert property (cc_swap |-> chk_busy_cnt >= CHK_PENDING)
  else $error("fir_commit_check: swap before the N+2 cycles of CHECK are over");

  a_swap_pending :
  assert property (cc_busy && chk_busy_cnt >= CHK_PENDING |-> chk_accept && (cc_swap == ctl_swap_ok))
  else $error("fir_commit_check: after CHECK, busy without an accepted set or swap != swap_ok");

  a_swap_when_ok :
  assert property (cc_swap |-> cc_busy && ctl_swap_ok)
  else $error("fir_commit_check: swap outside SWAP_PENDING or without swap_ok");

  a_swap_ends_busy :
  assert property (cc_swap |=> !cc_busy && !cc_swap)
  else $error("fir_commit_check: busy or swap still high after the swap");

  a_verdict :
  assert property ($fell(cc_busy) |-> $past(cc_swap) == $past(chk_accept))
  else $error("fir_commit_check: verdict differs from sum |b_i| < 2^(BACC-BIN)");

  a_shadow_locked :
  assert property (cc_busy || regs_commit_start |=> $stable(regs_shadow_taps))
  else $error("fir_commit_check: shadow taps changed during the check or the swap wait");

  // ---------------------------------------------------------------------------
  // REJECTED: changes only at the end of a check
  // ---------------------------------------------------------------------------
  a_rejected_at_end :
  assert property ($changed(cc_rejected) |-> $fell(cc_busy))
  else $error("fir_commit_check: REJECTED changed outside the end of a check");

  a_rejected_set :
  assert property ($fell(cc_busy) && !$past(cc_swap) |-> cc_rejected)
  else $error("fir_commit_check: a check ended without a swap but REJECTED is not set");

  a_rejected_clear :
  assert property (cc_swap |=> !cc_rejected)
  else $error("fir_commit_check: REJECTED not cleared by the swap");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> !cc_busy && !cc_rejected && !cc_swap)
  else $error("fir_commit_check: not idle when reset releases");

  a_known :
  assert property (!$isunknown({cc_busy, cc_rejected, cc_swap}))
  else $error("fir_commit_check: an output is X or Z");

  c_accept :
  cover property (cc_swap);

  c_reject :
  cover property ($fell(cc_busy) && !$past(cc_swap));

  c_swap_waits :
  cover property (cc_busy && chk_busy_cnt >= CHK_PENDING && !ctl_swap_ok);

  // State-level forms of the properties that the formal harness proves on cc_state.
  a_state_legal :
  assert property ($onehot({cc_in_idle, cc_in_check, cc_in_pending}))
  else $error("fir_commit_check: the state is not one of IDLE, CHECK, SWAP_PENDING");

  a_busy_state :
  assert property (cc_busy == !cc_in_idle)
  else $error("fir_commit_check: busy is not state != IDLE");

  a_check_span :
  assert property (cc_in_check == (cc_busy && chk_busy_cnt <= CHK_LAST_CHECK))
  else $error("fir_commit_check: CHECK is not exactly the N+2 cycles after the start");

  a_swap_state :
  assert property (cc_swap == (cc_in_pending && ctl_swap_ok))
  else $error("fir_commit_check: swap is not SWAP_PENDING and swap_ok");

  c_reject_then_accept :
  cover property (cc_rejected && cc_swap);

  // ---------------------------------------------------------------------------
  // Induction lemmas of the formal harness, checked here too: the carried-over prefix sums
  // rebuild the chain on the current taps, and the walk registers follow the busy cycle.
  // ---------------------------------------------------------------------------
  a_ref_base :
  assert property (chk_ref_pre[CHK_SUM_W-1:0] == '0)
  else $error("fir_commit_check: reference prefix sum 0 is not zero");

  for (genvar ref_idx = 0; ref_idx < N; ref_idx++) begin : g_ref_step
    wire [CHK_SUM_W-1:0] chk_from = chk_ref_pre[ref_idx*CHK_SUM_W+:CHK_SUM_W];
    wire [CHK_SUM_W-1:0] chk_to = chk_ref_pre[(ref_idx+1)*CHK_SUM_W+:CHK_SUM_W];
    wire [CHK_SUM_W-1:0] chk_abs = abs_tap(regs_shadow_taps, ref_idx);

    a_ref_step :
    assert property (chk_to == chk_from + chk_abs)
    else $error("fir_commit_check: carried-over prefix sums disagree with the current taps");
  end

  a_ref_exact :
  assert property (chk_ref_pre[N*CHK_SUM_W+:CHK_SUM_W] == chk_pre[N*CHK_SUM_W+:CHK_SUM_W])
  else $error("fir_commit_check: carried-over sum of |b_i| differs from the current taps'");

  a_busy_locked :
  assert property (cc_busy |-> chk_locked)
  else $error("fir_commit_check: busy without a lock on the previous edge");

  a_walk_idx_range :
  assert property (32'(cc_idx) < N)
  else $error("fir_commit_check: tap index out of range");

  a_walk_idx :
  assert property (cc_in_check |-> CHK_CNT_W'(cc_idx) == chk_next_idx)
  else $error("fir_commit_check: tap index does not follow the busy cycle");

  a_walk_done :
  assert property (cc_in_check |-> cc_select_done == (chk_busy_cnt >= CHK_TAPS))
  else $error("fir_commit_check: select-done flag does not follow the busy cycle");

  a_walk_valid :
  assert property (cc_in_check |-> cc_tap_valid == (chk_busy_cnt != '0 && chk_busy_cnt <= CHK_TAPS))
  else $error("fir_commit_check: tap-valid flag does not follow the busy cycle");

  a_walk_sum :
  assert property (cc_in_check |-> cc_sum == chk_walk_sum)
  else $error("fir_commit_check: partial sum is not sum |b_i| over the taps added");

  a_walk_tap :
  assert property (cc_in_check && cc_tap_valid |-> cc_tap == chk_walk_tap)
  else $error("fir_commit_check: operand register does not hold the selected tap");

  a_walk_rest :
  assert property (!cc_in_check |-> cc_idx == '0 && !cc_select_done && !cc_tap_valid && cc_sum == '0)
  else $error("fir_commit_check: walk registers not at rest outside CHECK");

endmodule

bind fir_commit_check fir_commit_check_chk #(
    .N     (N),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_fir_commit_check_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_commit_start(regs_commit_start),
    .regs_shadow_taps (regs_shadow_taps),
    .ctl_swap_ok      (ctl_swap_ok),
    .cc_busy          (cc_busy),
    .cc_rejected      (cc_rejected),
    .cc_swap          (cc_swap),
    .cc_in_idle       (cc_state == IDLE),
    .cc_in_check      (cc_state == CHECK),
    .cc_in_pending    (cc_state == SWAP_PENDING),
    .cc_idx           (cc_idx),
    .cc_select_done   (cc_select_done),
    .cc_tap_valid     (cc_tap_valid),
    .cc_tap           (cc_tap),
    .cc_sum           (cc_sum)
);

`default_nettype wire
