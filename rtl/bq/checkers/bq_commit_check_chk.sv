// Checker of bq_commit_check: the swap only while SWAP_PENDING with swap_ok; BUSY while a check
// or a swap is pending; the verdict changes only at the end of a check or on a swap and equals
// the stability triangle at each section's SHIFT, recomputed here at full width; the check takes
// SECTIONS + 2 cycles; the group is ceil(SECTIONS/L) of the checked set; the walk registers
// cycle by cycle; the usage rules the unit's formal proof assumes. Every property of that proof
// is an assertion here ("dovetail-fir: biquad IIR cascade: formal proofs").
`default_nettype none  // a misspelt bind connection must not become an implicit net
module bq_commit_check_chk #(
    parameter int NSEC   = 4,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BDATA  = 24,
    parameter int BACC   = 48,
    parameter int BOUT   = 16,
    parameter int L      = 1
) (
    clk,
    rst_n,
    regs_commit_start,
    regs_shadow_coeff,
    regs_shadow_shift,
    regs_shadow_sections,
    seq_swap_ok,
    cc_busy,
    cc_rejected,
    cc_pending,
    cc_swap,
    cc_group,
    cc_state,
    cc_walk_end,
    cc_idx,
    cc_select_done,
    cc_pair_valid,
    cc_a1,
    cc_a2,
    cc_pow,
    cc_unstable_any
);

  `include "bq_params.vh"

  input logic clk;
  input logic rst_n;
  input logic regs_commit_start;
  input logic [NSEC*BQ_NCOEF*BCOEFF-1:0] regs_shadow_coeff;
  input logic [NSEC*BQ_SHW-1:0] regs_shadow_shift;
  input logic [3:0] regs_shadow_sections;
  input logic seq_swap_ok;
  input logic cc_busy;
  input logic cc_rejected;
  input logic cc_pending;
  input logic cc_swap;
  input logic [3:0] cc_group;
  input logic [1:0] cc_state;
  input logic cc_walk_end;
  // The walk registers of the unit, through the bind.
  input logic [BQ_SECIDX_W-1:0] cc_idx;
  input logic cc_select_done;
  input logic cc_pair_valid;
  input logic [BCOEFF-1:0] cc_a1;
  input logic [BCOEFF-1:0] cc_a2;
  input logic [BCOEFF+1:0] cc_pow;
  input logic cc_unstable_any;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] CHECK = 2'd1;
  localparam logic [1:0] SWAP_PENDING = 2'd2;
  // Reference width: 2^SHIFT for every SHW-bit SHIFT (up to 2^63), plus A2 and a sign.
  localparam int REF_W = 72;
  localparam int CHK_POW_W = BCOEFF + 2;  // the unit's one-hot scale
  localparam int CHK_POW_TOP = BCOEFF + 1;  // the clamped exponent
  localparam int CHK_CNT_W = 5;
  localparam logic [CHK_CNT_W-1:0] CHK_CNT_MAX = '1;

  // Cycles spent in CHECK, counted by the checker.
  logic [4:0] chk_check_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_check_cycles <= '0;
    end else if (cc_state == CHECK) begin
      chk_check_cycles <= chk_check_cycles + 1'b1;
    end else begin
      chk_check_cycles <= '0;
    end
  end

  // Busy cycles since the commit start, saturating: busy cycle c is CHECK for c <= S+1.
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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_prev_live <= 1'b0;
      chk_prev_lock <= 1'b0;
    end else begin
      chk_prev_live <= 1'b1;
      chk_prev_lock <= cc_busy || regs_commit_start;
    end
  end
  wire chk_locked = chk_prev_live && chk_prev_lock;

  wire [3:0] chk_group = 4'((int'(regs_shadow_sections) + L - 1) / L);
  wire [CHK_CNT_W-1:0] chk_sections = CHK_CNT_W'(regs_shadow_sections);
  wire [CHK_CNT_W-1:0] chk_last_check = chk_sections + 1'b1;
  wire [CHK_CNT_W-1:0] chk_pending_cnt = chk_sections + CHK_CNT_W'(2);

  // The verdict from the specification's rule, with no clamp: every section below SECTIONS has
  // |A2| < 2^SHIFT and |A1| < 2^SHIFT + A2, in REF_W-bit integers. chk_unst_pre[j]: a section
  // among 0..j-1 is unstable (the walk's any-unstable flag after j compares).
  logic chk_stable_set;
  logic [NSEC:0] chk_unst_pre;
  always_comb begin
    logic signed [REF_W-1:0] ref_a1;
    logic signed [REF_W-1:0] ref_a2;
    logic signed [REF_W-1:0] ref_abs1;
    logic signed [REF_W-1:0] ref_abs2;
    logic signed [REF_W-1:0] ref_pow;
    logic ref_ok;
    logic ref_unst;
    chk_stable_set  = 1'b1;
    ref_unst        = 1'b0;
    chk_unst_pre[0] = 1'b0;
    for (int sec = 0; sec < NSEC; sec++) begin
      ref_a1 = REF_W'($signed(regs_shadow_coeff[(sec*BQ_NCOEF+BQ_C_A1)*BCOEFF+:BCOEFF]));
      ref_a2 = REF_W'($signed(regs_shadow_coeff[(sec*BQ_NCOEF+BQ_C_A2)*BCOEFF+:BCOEFF]));
      ref_abs1 = (ref_a1 < 0) ? -ref_a1 : ref_a1;
      ref_abs2 = (ref_a2 < 0) ? -ref_a2 : ref_a2;
      ref_pow = REF_W'(1) <<< regs_shadow_shift[sec*BQ_SHW+:BQ_SHW];
      ref_ok = ref_abs2 < ref_pow && ref_abs1 < ref_pow + ref_a2;
      ref_unst = ref_unst || !ref_ok;
      chk_unst_pre[sec+1] = ref_unst;
      if (sec < int'(regs_shadow_sections) && !ref_ok) begin
        chk_stable_set = 1'b0;
      end
    end
  end

  // The walk in busy cycle c of CHECK: sections 0..c-1 selected (next index c, 0 once all S
  // are), sections 0..c-2 compared (the operand registers hold section c-1 while valid), with
  // the clamped one-hot scale 2^min(SHIFT, BCOEFF+1).
  logic [CHK_CNT_W-1:0] chk_added;
  wire  [CHK_CNT_W-1:0] chk_next_idx = (chk_busy_cnt >= chk_sections) ? '0 : chk_busy_cnt;
  always_comb begin
    if (chk_busy_cnt == '0) begin
      chk_added = '0;
    end else if (chk_busy_cnt <= chk_sections) begin
      chk_added = chk_busy_cnt - 1'b1;
    end else begin
      chk_added = chk_sections;
    end
  end

  wire [BQ_SHW-1:0] chk_walk_shift = regs_shadow_shift[32'(chk_added)*BQ_SHW+:BQ_SHW];
  wire [     BCOEFF-1:0] chk_walk_a1 =
      regs_shadow_coeff[(32'(chk_added)*BQ_NCOEF+BQ_C_A1)*BCOEFF+:BCOEFF];
  wire [     BCOEFF-1:0] chk_walk_a2 =
      regs_shadow_coeff[(32'(chk_added)*BQ_NCOEF+BQ_C_A2)*BCOEFF+:BCOEFF];
  wire [CHK_POW_W-1:0] chk_walk_pow = (int'(chk_walk_shift) >= CHK_POW_TOP) ?
      CHK_POW_W'(1) << CHK_POW_TOP : CHK_POW_W'(1) << chk_walk_shift;
  localparam int CHK_PRE_IW = $clog2(NSEC + 1);
  wire chk_walk_unst = chk_unst_pre[CHK_PRE_IW'(chk_added)];

  // ---------------------------------------------------------------------------
  // State, busy, pending and swap.
  // ---------------------------------------------------------------------------
  a_state_legal :
  assert property (cc_state == IDLE || cc_state == CHECK || cc_state == SWAP_PENDING)
  else $error("bq_commit_check: illegal state");

  a_busy :
  assert property (cc_busy == (cc_state != IDLE))
  else $error("bq_commit_check: BUSY does not match the state");

  a_pending :
  assert property (cc_pending == (cc_state == SWAP_PENDING))
  else $error("bq_commit_check: pending does not match the state");

  a_swap :
  assert property (cc_swap == (cc_state == SWAP_PENDING && seq_swap_ok))
  else $error("bq_commit_check: swap outside SWAP_PENDING with swap_ok");

  a_start :
  assert property (cc_state == IDLE && regs_commit_start |=> cc_state == CHECK)
  else $error("bq_commit_check: a commit start did not begin a check");

  a_busy_from_start :
  assert property ($rose(cc_busy) |-> $past(regs_commit_start))
  else $error("bq_commit_check: BUSY rose without a commit start");

  a_check_length :
  assert property (cc_state == CHECK && $past(
      cc_state
  ) == CHECK && cc_walk_end |-> int'(chk_check_cycles) == int'(regs_shadow_sections) + 1)
  else $error("bq_commit_check: the walk did not take SECTIONS + 2 cycles");

  a_check_span :
  assert property ((cc_state == CHECK) == (cc_busy && chk_busy_cnt <= chk_last_check))
  else $error("bq_commit_check: CHECK is not exactly the SECTIONS + 2 cycles after the start");

  a_walk_end_time :
  assert property (cc_walk_end == (cc_state == CHECK && chk_busy_cnt == chk_last_check))
  else $error("bq_commit_check: the walk did not end in busy cycle SECTIONS + 1");

  a_reject_time :
  assert property ($fell(
      cc_busy
  ) && !$past(
      cc_swap
  ) |-> $past(
      chk_busy_cnt
  ) == $past(
      chk_last_check
  ))
  else $error("bq_commit_check: a rejection did not end exactly SECTIONS + 2 cycles in CHECK");

  a_swap_not_early :
  assert property (cc_swap |-> chk_busy_cnt >= chk_pending_cnt)
  else $error("bq_commit_check: swap before the walk ended");

  a_swap_when_ok :
  assert property (cc_swap |-> cc_busy && seq_swap_ok)
  else $error("bq_commit_check: swap while idle or without swap_ok");

  a_swap_pending :
  assert property (cc_busy && chk_busy_cnt >= chk_pending_cnt |->
                   chk_stable_set && (cc_swap == seq_swap_ok))
  else $error("bq_commit_check: after the walk, busy without a stable set or swap != swap_ok");

  a_accept_stable :
  assert property (cc_walk_end && chk_stable_set |=> cc_state == SWAP_PENDING)
  else $error("bq_commit_check: a set stable at every section's SHIFT was rejected");

  a_reject_unstable :
  assert property (cc_walk_end && !chk_stable_set |=> cc_state == IDLE && cc_rejected)
  else $error("bq_commit_check: a set unstable at some section's SHIFT was accepted");

  a_verdict :
  assert property ($fell(cc_busy) |-> $past(cc_swap) == $past(chk_stable_set))
  else $error("bq_commit_check: BUSY fell with a swap other than the verdict");

  a_rejected_changes :
  assert property ($changed(cc_rejected) |-> $past(cc_walk_end || cc_swap))
  else $error("bq_commit_check: REJECTED changed outside the end of a check or a swap");

  a_rejected_at_end :
  assert property ($changed(cc_rejected) |-> $fell(cc_busy))
  else $error("bq_commit_check: REJECTED changed while BUSY stayed");

  a_rejected_set :
  assert property ($fell(cc_busy) && !$past(cc_swap) |-> cc_rejected)
  else $error("bq_commit_check: a check ended without a swap but REJECTED is not set");

  a_swap_clears_rejected :
  assert property (cc_swap |=> !cc_rejected && cc_state == IDLE && !cc_swap)
  else $error("bq_commit_check: a swap did not clear REJECTED and end the commit");

  a_group :
  assert property (cc_state != IDLE |-> cc_group == chk_group)
  else $error("bq_commit_check: G is not ceil(SECTIONS/L) of the checked set");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> !cc_busy && !cc_rejected && !cc_swap)
  else $error("bq_commit_check: not idle when reset releases");

  // Usage rules of the unit (the register file's guarantees, the assumptions of the proof):
  // SECTIONS in 1..NSEC where the unit uses it (the start and the busy cycles), a commit start
  // only while not busy, and the shadow unchanged in every busy cycle (the register file locks
  // it from the start pulse until busy has fallen).
  a_sections_range :
  assert property (cc_busy || regs_commit_start |->
                   regs_shadow_sections >= 4'd1 && int'(regs_shadow_sections) <= NSEC)
  else $error("bq_commit_check: shadow SECTIONS outside 1..NSEC");

  a_start_not_busy :
  assert property (regs_commit_start |-> !cc_busy)
  else $error("bq_commit_check: a commit start while busy");

  a_shadow_stable_busy :
  assert property (chk_prev_live && cc_busy |-> $stable(
      regs_shadow_coeff
  ) && $stable(
      regs_shadow_shift
  ) && $stable(
      regs_shadow_sections
  ))
  else $error("bq_commit_check: the shadow changed during the check or the swap wait");

  // ---------------------------------------------------------------------------
  // Induction lemmas of the formal proof, checked here too: busy only after a lock, and the
  // walk registers following the busy cycle.
  // ---------------------------------------------------------------------------
  a_busy_locked :
  assert property (cc_busy |-> chk_locked)
  else $error("bq_commit_check: busy without a lock on the previous edge");

  a_walk_idx_range :
  assert property (int'(cc_idx) < NSEC)
  else $error("bq_commit_check: section index out of range");

  a_walk_idx :
  assert property (cc_state == CHECK |-> CHK_CNT_W'(cc_idx) == chk_next_idx)
  else $error("bq_commit_check: section index does not follow the busy cycle");

  a_walk_done :
  assert property (cc_state == CHECK |-> cc_select_done == (chk_busy_cnt >= chk_sections))
  else $error("bq_commit_check: select-done flag does not follow the busy cycle");

  a_walk_valid :
  assert property (cc_state == CHECK |->
                   cc_pair_valid == (chk_busy_cnt != '0 && chk_busy_cnt <= chk_sections))
  else $error("bq_commit_check: pair-valid flag does not follow the busy cycle");

  a_walk_unstable :
  assert property (cc_state == CHECK |-> cc_unstable_any == chk_walk_unst)
  else $error("bq_commit_check: any-unstable flag is not the verdict of the sections compared");

  a_walk_pair :
  assert property (cc_state == CHECK && cc_pair_valid |->
                   cc_a1 == chk_walk_a1 && cc_a2 == chk_walk_a2 && cc_pow == chk_walk_pow)
  else $error("bq_commit_check: operand registers do not hold the selected section");

  a_walk_rest :
  assert property (cc_state != CHECK |->
                   cc_idx == '0 && !cc_select_done && !cc_pair_valid && !cc_unstable_any)
  else $error("bq_commit_check: walk registers not at rest outside CHECK");

  c_rejected :
  cover property (cc_walk_end && !$past(cc_rejected) ##1 cc_rejected);

  c_swap :
  cover property (cc_swap);

  c_swap_waits :
  cover property (cc_pending && !seq_swap_ok);

  c_reject_then_accept :
  cover property (cc_rejected && cc_swap);

  // A commit decided at a SHIFT other than F, each way.
  c_accept_shift_not_f :
  cover property (cc_walk_end && chk_stable_set &&
                  regs_shadow_shift[BQ_SHW-1:0] != BQ_SHW'(BQ_FRAC));

  c_reject_shift_not_f :
  cover property (cc_walk_end && !chk_stable_set &&
                  regs_shadow_shift[BQ_SHW-1:0] != BQ_SHW'(BQ_FRAC));

endmodule

bind bq_commit_check bq_commit_check_chk #(
    .NSEC  (NSEC),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BDATA (BDATA),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_bq_commit_check_chk (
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
    .cc_group            (cc_group),
    .cc_state            (cc_state),
    .cc_walk_end         (cc_walk_end),
    .cc_idx              (cc_idx),
    .cc_select_done      (cc_select_done),
    .cc_pair_valid       (cc_pair_valid),
    .cc_a1               (cc_a1),
    .cc_a2               (cc_a2),
    .cc_pow              (cc_pow),
    .cc_unstable_any     (cc_unstable_any)
);

`default_nettype wire
