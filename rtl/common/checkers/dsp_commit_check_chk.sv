// Checker of dsp_commit_check: busy from the commit start to the swap or rejection, the verdict
// against S = fixed term + 2^WEIGHT_LOG2 * sum |w_i| recomputed here, swap only with swap_ok,
// REJECTED updates, and the walk registers (index, done, word valid, operand, partial sum) cycle
// by cycle. A commit start while busy is ignored: the busy-cycle count runs on through it.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module dsp_commit_check_chk #(
    parameter int NWORDS      = 32,
    parameter int WORD_W      = 12,
    parameter int WEIGHT_LOG2 = 0,
    parameter int FIXED_EN    = 0,
    parameter int FIXED_LOG2  = 0,
    parameter int BOUND_LOG2  = 16
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  commit_start,
    input logic [                             NWORDS*WORD_W-1:0] shadow_words,
    input logic                                                  swap_ok,
    input logic                                                  busy,
    input logic                                                  rejected,
    input logic                                                  swap,
    // The state register decoded with the unit's own named states, in the bind.
    input logic                                                  cc_in_idle,
    input logic                                                  cc_in_check,
    input logic                                                  cc_in_pending,
    // The walk registers of the unit, through the bind.
    input logic [                            $clog2(NWORDS)-1:0] cc_idx,
    input logic                                                  cc_select_done,
    input logic                                                  cc_tap_valid,
    input logic [                                    WORD_W-1:0] cc_tap,
    input logic [WORD_W+WEIGHT_LOG2+$clog2(NWORDS)+FIXED_EN-1:0] cc_sum
);

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // The walk spends NWORDS+2 cycles in CHECK after the commit start; a rejected set leaves
  // BUSY then, an accepted one waits at least one more cycle in SWAP_PENDING.
  localparam int CHK_CNT_W = 10;
  localparam logic [CHK_CNT_W-1:0] CHK_CNT_MAX = {CHK_CNT_W{1'b1}};
  localparam logic [CHK_CNT_W-1:0] CHK_TAPS = CHK_CNT_W'(NWORDS);
  localparam logic [CHK_CNT_W-1:0] CHK_LAST_CHECK = CHK_CNT_W'(NWORDS + 1);
  localparam logic [CHK_CNT_W-1:0] CHK_PENDING = CHK_CNT_W'(NWORDS + 2);
  localparam longint CHK_BOUND = longint'(1) << BOUND_LOG2;
  localparam longint CHK_FIXED = (FIXED_EN != 0) ? (longint'(1) << FIXED_LOG2) : longint'(0);
  // Prefix values of S in the width of the unit's sum, which cannot wrap.
  localparam int CHK_SUM_W = WORD_W + WEIGHT_LOG2 + $clog2(NWORDS) + FIXED_EN;
  localparam int CHK_PRE_W = (NWORDS + 1) * CHK_SUM_W;
  localparam logic [CHK_SUM_W-1:0] CHK_SUM_INIT = CHK_SUM_W'(CHK_FIXED);

  // S over the shadow words, in a width that cannot wrap.
  function automatic longint weighted_sum(input logic [NWORDS*WORD_W-1:0] words);
    longint sum;
    longint word;
    sum = CHK_FIXED;
    for (int i = 0; i < NWORDS; i++) begin
      word = longint'($signed(words[i*WORD_W+:WORD_W]));
      sum += ((word < 0) ? -word : word) << WEIGHT_LOG2;
    end
    return sum;
  endfunction

  // 2^WEIGHT_LOG2 * |w_idx|, zero-extended to the width of the sums.
  function automatic logic [CHK_SUM_W-1:0] weighted_abs(input logic [NWORDS*WORD_W-1:0] words,
                                                        input int idx);
    longint word;
    word = longint'($signed(words[idx*WORD_W+:WORD_W]));
    return CHK_SUM_W'(((word < 0) ? -word : word) << WEIGHT_LOG2);
  endfunction

  // Prefix values: element j (bits j*CHK_SUM_W up) is the fixed term plus the weighted
  // magnitudes of words 0..j-1.
  function automatic logic [CHK_PRE_W-1:0] prefix_sums(input logic [NWORDS*WORD_W-1:0] words);
    logic [CHK_PRE_W-1:0] sums;
    longint sum;
    longint word;
    sums = '0;
    sum = CHK_FIXED;
    sums[CHK_SUM_W-1:0] = CHK_SUM_INIT;
    for (int i = 0; i < NWORDS; i++) begin
      word = longint'($signed(words[i*WORD_W+:WORD_W]));
      sum += ((word < 0) ? -word : word) << WEIGHT_LOG2;
      sums[(i+1)*CHK_SUM_W+:CHK_SUM_W] = CHK_SUM_W'(sum);
    end
    return sums;
  endfunction

  wire chk_accept = weighted_sum(shadow_words) < CHK_BOUND;
  // A commit start that the unit takes: one while busy is ignored.
  wire chk_start = commit_start && !busy;

  // Busy cycles since the commit start, saturating.
  logic [CHK_CNT_W-1:0] chk_busy_cnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_busy_cnt <= '0;
    end else if (chk_start) begin
      chk_busy_cnt <= '0;
    end else if (busy && chk_busy_cnt != CHK_CNT_MAX) begin
      chk_busy_cnt <= chk_busy_cnt + 1'b1;
    end
  end

  // The shadow was locked (busy or a commit start) on the last edge, out of reset.
  logic chk_prev_live;
  logic chk_prev_lock;

  always_ff @(posedge clk) begin
    chk_prev_live <= !chk_in_reset;
    chk_prev_lock <= busy || commit_start;
  end

  wire chk_locked = !chk_in_reset && chk_prev_live && chk_prev_lock;

  // Prefix values of the set under check, as the formal harness keeps them: recomputed while
  // the shadow is free, carried over from the last cycle while it is locked. They agree
  // with the values of the current words only if the words stayed put.
  logic [CHK_PRE_W-1:0] chk_pre;
  logic [CHK_PRE_W-1:0] chk_ref_pre;
  logic [CHK_PRE_W-1:0] chk_held_pre;

  assign chk_pre     = prefix_sums(shadow_words);
  assign chk_ref_pre = chk_locked ? chk_held_pre : chk_pre;

  always_ff @(posedge clk) begin
    chk_held_pre <= chk_ref_pre;
  end

  // The walk in busy cycle c of CHECK: words 0..c-1 selected (the next index c, back to 0
  // once all NWORDS are), words 0..c-2 added (the operand register holds word c-1 while valid).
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
  wire [   WORD_W-1:0] chk_walk_tap = shadow_words[32'(chk_added)*WORD_W+:WORD_W];

  // ---------------------------------------------------------------------------
  // Busy and swap
  // ---------------------------------------------------------------------------
  a_start_sets_busy :
  assert property (chk_start |=> busy)
  else $error("dsp_commit_check: commit start did not set busy");

  a_busy_from_start :
  assert property ($rose(busy) |-> $past(commit_start))
  else $error("dsp_commit_check: busy rose without a commit start");

  a_reject_time :
  assert property ($fell(busy) && !$past(swap) |-> $past(chk_busy_cnt) == CHK_LAST_CHECK)
  else $error("dsp_commit_check: rejection not after exactly NWORDS+2 cycles in CHECK");

  a_swap_not_early :
  assert property (swap |-> chk_busy_cnt >= CHK_PENDING)
  else $error("dsp_commit_check: swap before the NWORDS+2 cycles of CHECK are over");

  a_swap_pending :
  assert property (busy && chk_busy_cnt >= CHK_PENDING |-> chk_accept && (swap == swap_ok))
  else $error("dsp_commit_check: after CHECK, busy without an accepted set or swap != swap_ok");

  a_swap_when_ok :
  assert property (swap |-> busy && swap_ok)
  else $error("dsp_commit_check: swap outside SWAP_PENDING or without swap_ok");

  a_swap_ends_busy :
  assert property (swap |=> !busy && !swap)
  else $error("dsp_commit_check: busy or swap still high after the swap");

  a_verdict :
  assert property ($fell(busy) |-> $past(swap) == $past(chk_accept))
  else $error("dsp_commit_check: verdict differs from S < 2^BOUND_LOG2");

  // Usage rule of the cell (a block's register file locks its shadow bank): the words hold
  // from a commit start until busy has fallen.
  a_shadow_locked :
  assert property (busy || commit_start |=> $stable(shadow_words))
  else $error("dsp_commit_check: shadow words changed during the check or the swap wait");

  // ---------------------------------------------------------------------------
  // REJECTED: changes only at the end of a check
  // ---------------------------------------------------------------------------
  a_rejected_at_end :
  assert property ($changed(rejected) |-> $fell(busy))
  else $error("dsp_commit_check: REJECTED changed outside the end of a check");

  a_rejected_set :
  assert property ($fell(busy) && !$past(swap) |-> rejected)
  else $error("dsp_commit_check: a check ended without a swap but REJECTED is not set");

  a_rejected_clear :
  assert property (swap |=> !rejected)
  else $error("dsp_commit_check: REJECTED not cleared by the swap");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> !busy && !rejected && !swap)
  else $error("dsp_commit_check: not idle when reset releases");

  a_known :
  assert property (!$isunknown({busy, rejected, swap}))
  else $error("dsp_commit_check: an output is X or Z");

  c_accept :
  cover property (swap);

  c_reject :
  cover property ($fell(busy) && !$past(swap));

  c_swap_waits :
  cover property (busy && chk_busy_cnt >= CHK_PENDING && !swap_ok);

  c_start_while_busy :
  cover property (commit_start && busy);

  // State-level forms of the properties that the formal harness proves on cc_state.
  a_state_legal :
  assert property ($onehot({cc_in_idle, cc_in_check, cc_in_pending}))
  else $error("dsp_commit_check: the state is not one of IDLE, CHECK, SWAP_PENDING");

  a_busy_state :
  assert property (busy == !cc_in_idle)
  else $error("dsp_commit_check: busy is not state != IDLE");

  a_check_span :
  assert property (cc_in_check == (busy && chk_busy_cnt <= CHK_LAST_CHECK))
  else $error("dsp_commit_check: CHECK is not exactly the NWORDS+2 cycles after the start");

  a_swap_state :
  assert property (swap == (cc_in_pending && swap_ok))
  else $error("dsp_commit_check: swap is not SWAP_PENDING and swap_ok");

  c_reject_then_accept :
  cover property (rejected && swap);

  // ---------------------------------------------------------------------------
  // Induction lemmas of the formal harness, checked here too: the carried-over prefix values
  // rebuild the chain on the current words, and the walk registers follow the busy cycle.
  // ---------------------------------------------------------------------------
  a_ref_base :
  assert property (chk_ref_pre[CHK_SUM_W-1:0] == CHK_SUM_INIT)
  else $error("dsp_commit_check: reference prefix value 0 is not the fixed term");

  for (genvar ref_idx = 0; ref_idx < NWORDS; ref_idx++) begin : g_ref_step
    wire [CHK_SUM_W-1:0] chk_from = chk_ref_pre[ref_idx*CHK_SUM_W+:CHK_SUM_W];
    wire [CHK_SUM_W-1:0] chk_to = chk_ref_pre[(ref_idx+1)*CHK_SUM_W+:CHK_SUM_W];
    wire [CHK_SUM_W-1:0] chk_abs = weighted_abs(shadow_words, ref_idx);

    a_ref_step :
    assert property (chk_to == chk_from + chk_abs)
    else $error("dsp_commit_check: carried-over prefix values disagree with the current words");
  end

  a_ref_exact :
  assert property (chk_ref_pre[NWORDS*CHK_SUM_W+:CHK_SUM_W] == chk_pre[NWORDS*CHK_SUM_W+:CHK_SUM_W])
  else $error("dsp_commit_check: carried-over S differs from the current words'");

  a_busy_locked :
  assert property (busy |-> chk_locked)
  else $error("dsp_commit_check: busy without a lock on the previous edge");

  a_walk_idx_range :
  assert property (32'(cc_idx) < NWORDS)
  else $error("dsp_commit_check: word index out of range");

  a_walk_idx :
  assert property (cc_in_check |-> CHK_CNT_W'(cc_idx) == chk_next_idx)
  else $error("dsp_commit_check: word index does not follow the busy cycle");

  a_walk_done :
  assert property (cc_in_check |-> cc_select_done == (chk_busy_cnt >= CHK_TAPS))
  else $error("dsp_commit_check: select-done flag does not follow the busy cycle");

  a_walk_valid :
  assert property (cc_in_check |-> cc_tap_valid == (chk_busy_cnt != '0 && chk_busy_cnt <= CHK_TAPS))
  else $error("dsp_commit_check: word-valid flag does not follow the busy cycle");

  a_walk_sum :
  assert property (cc_in_check |-> cc_sum == chk_walk_sum)
  else $error("dsp_commit_check: partial sum is not S over the words added");

  a_walk_tap :
  assert property (cc_in_check && cc_tap_valid |-> cc_tap == chk_walk_tap)
  else $error("dsp_commit_check: operand register does not hold the selected word");

  a_walk_rest :
  assert property (!cc_in_check |-> cc_idx == '0 && !cc_select_done && !cc_tap_valid &&
      cc_sum == CHK_SUM_INIT)
  else $error("dsp_commit_check: walk registers not at rest outside CHECK");

endmodule

bind dsp_commit_check dsp_commit_check_chk #(
    .NWORDS     (NWORDS),
    .WORD_W     (WORD_W),
    .WEIGHT_LOG2(WEIGHT_LOG2),
    .FIXED_EN   (FIXED_EN),
    .FIXED_LOG2 (FIXED_LOG2),
    .BOUND_LOG2 (BOUND_LOG2)
) u_dsp_commit_check_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .commit_start  (commit_start),
    .shadow_words  (shadow_words),
    .swap_ok       (swap_ok),
    .busy          (busy),
    .rejected      (rejected),
    .swap          (swap),
    .cc_in_idle    (cc_state == IDLE),
    .cc_in_check   (cc_state == CHECK),
    .cc_in_pending (cc_state == SWAP_PENDING),
    .cc_idx        (cc_idx),
    .cc_select_done(cc_select_done),
    .cc_tap_valid  (cc_tap_valid),
    .cc_tap        (cc_tap),
    .cc_sum        (cc_sum)
);

`default_nettype wire
