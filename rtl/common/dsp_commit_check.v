// Commit check of a coefficient set: on a commit start, walks the NWORDS shadow words one per
// cycle and forms S = (FIXED_EN ? 2^FIXED_LOG2 : 0) + 2^WEIGHT_LOG2 * sum |w_i|; a set whose S
// reaches 2^BOUND_LOG2 is rejected, an accepted set waits for a swap point and is swapped into
// the active bank. A two-stage walk (word select, then absolute-value accumulate) keeps each
// stage to one multiplexer or one adder; the weight and the fixed term are wiring and constants.
module dsp_commit_check #(
    parameter NWORDS      = 32,  // shadow words (taps) walked
    parameter WORD_W      = 12,  // word width, signed
    parameter WEIGHT_LOG2 = 0,   // each |w_i| counts 2^WEIGHT_LOG2 times
    parameter FIXED_EN    = 0,   // 1: a fixed term 2^FIXED_LOG2 is part of S
    parameter FIXED_LOG2  = 0,   // log2 of the fixed term
    parameter BOUND_LOG2  = 16   // accept if and only if S < 2^BOUND_LOG2
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     commit_start,
    input  wire [NWORDS*WORD_W-1:0] shadow_words,
    input  wire                     swap_ok,
    output wire                     busy,
    output reg                      rejected,
    output wire                     swap
);

  localparam CC_STATE_W = 2;
  localparam [CC_STATE_W-1:0] IDLE = 2'd0;  // no commit in progress
  localparam [CC_STATE_W-1:0] CHECK = 2'd1;  // walking the shadow words
  localparam [CC_STATE_W-1:0] SWAP_PENDING = 2'd2;  // accepted, waiting for a swap point

  localparam CC_IDX_W = $clog2(NWORDS);
  localparam CC_LAST_IDX_I = NWORDS - 1;
  localparam [CC_IDX_W-1:0] CC_LAST_IDX = CC_LAST_IDX_I[CC_IDX_W-1:0];
  // S never wraps: NWORDS magnitudes of at most 2^(WORD_W-1), scaled by 2^WEIGHT_LOG2, sum to
  // at most 2^(WORD_W+WEIGHT_LOG2+ceil(log2 NWORDS)-1); the fixed term takes one bit more.
  localparam CC_SUM_W = WORD_W + WEIGHT_LOG2 + $clog2(NWORDS) + FIXED_EN;
  // The walk starts from the fixed term (zero without one), so it costs no adder.
  localparam [CC_SUM_W-1:0] CC_SUM_INIT = (FIXED_EN != 0) ?
      ({{(CC_SUM_W - 1) {1'b0}}, 1'b1} << FIXED_LOG2) : {CC_SUM_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Elaboration checks: an illegal set instantiates a module that does not
  // exist, named after the broken rule.
  // ---------------------------------------------------------------------------
  generate
    if (NWORDS < 2) begin : g_chk_nwords
      dsp_illegal_nwords_below_2 u_dsp_illegal_nwords_below_2 ();
    end
    if (WORD_W < 2) begin : g_chk_word_w
      dsp_illegal_word_w_below_2 u_dsp_illegal_word_w_below_2 ();
    end
    if (WEIGHT_LOG2 < 0) begin : g_chk_weight
      dsp_illegal_weight_log2_negative u_dsp_illegal_weight_log2_negative ();
    end
    if (FIXED_EN != 0 && FIXED_EN != 1) begin : g_chk_fixed_en
      dsp_illegal_fixed_en_not_0_or_1 u_dsp_illegal_fixed_en_not_0_or_1 ();
    end
    if (FIXED_EN == 1 && (FIXED_LOG2 < 0 || FIXED_LOG2 > CC_SUM_W - 1)) begin : g_chk_fixed_log2
      dsp_illegal_fixed_log2_out_of_range u_dsp_illegal_fixed_log2_out_of_range ();
    end
    if (BOUND_LOG2 < 1) begin : g_chk_bound
      dsp_illegal_bound_log2_below_1 u_dsp_illegal_bound_log2_below_1 ();
    end
  endgenerate

  reg  [CC_STATE_W-1:0] cc_state;
  reg  [CC_STATE_W-1:0] cc_state_next;
  reg                   cc_rejected_next;

  // Walk registers: next word index, all words selected, selected word valid, the sum.
  reg  [  CC_IDX_W-1:0] cc_idx;
  reg                   cc_select_done;
  reg                   cc_tap_valid;
  reg  [    WORD_W-1:0] cc_tap;
  reg  [  CC_SUM_W-1:0] cc_sum;

  wire                  cc_checking = (cc_state == CHECK);
  wire                  cc_select = cc_checking && !cc_select_done;
  // The last word has been added: the sum is complete.
  wire                  cc_walk_end = cc_checking && cc_select_done && !cc_tap_valid;
  wire                  cc_over_bound;
  // Busy and the swap strobe under the unit's own names, the observation points of the blocks.
  wire                  cc_busy = (cc_state != IDLE);
  wire                  cc_swap = (cc_state == SWAP_PENDING) && swap_ok;

  assign busy = cc_busy;
  assign swap = cc_swap;

  // ---------------------------------------------------------------------------
  // Stage 1: select word cc_idx on the registered index.
  // ---------------------------------------------------------------------------
  wire [WORD_W-1:0] cc_tap_word[0:NWORDS-1];

  genvar tap_idx;
  generate
    for (tap_idx = 0; tap_idx < NWORDS; tap_idx = tap_idx + 1) begin : g_tap_word
      assign cc_tap_word[tap_idx] = shadow_words[tap_idx*WORD_W+:WORD_W];
    end
  endgenerate

  // Operand register: qualified by cc_tap_valid, so no reset.
  always @(posedge clk) begin
    if (cc_select) begin
      cc_tap <= cc_tap_word[cc_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: sum += 2^WEIGHT_LOG2 * |w|. For a negative w, |w| = ~w + 1, so one
  // adder with the sign as carry-in does it, both shifted by the weight (wiring);
  // |-2^(WORD_W-1)| = 2^(WORD_W-1) still fits, and CC_SUM_W bits hold S without
  // wrapping.
  // ---------------------------------------------------------------------------
  wire cc_tap_neg = cc_tap[WORD_W-1];
  wire [CC_SUM_W-1:0] cc_tap_ones = {{(CC_SUM_W - WORD_W) {1'b0}}, cc_tap ^ {WORD_W{cc_tap_neg}}}
                                    << WEIGHT_LOG2;
  wire [CC_SUM_W-1:0] cc_tap_carry = {{(CC_SUM_W - 1) {1'b0}}, cc_tap_neg} << WEIGHT_LOG2;
  wire [CC_SUM_W-1:0] cc_sum_next = cc_sum + cc_tap_ones + cc_tap_carry;

  // The bound is a power of two: the sum is over it when any bit at or above
  // BOUND_LOG2 is set. A sum too narrow to reach the bound always passes.
  generate
    if (BOUND_LOG2 >= CC_SUM_W) begin : g_bound_never
      assign cc_over_bound = 1'b0;
    end else begin : g_bound_cmp
      assign cc_over_bound = |cc_sum[CC_SUM_W-1:BOUND_LOG2];
    end
  endgenerate

  // Walk control: loads only while CHECK. The index wraps to 0 after the last
  // word and the sum returns to the fixed term at the end, ready for the next commit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_idx         <= {CC_IDX_W{1'b0}};
      cc_select_done <= 1'b0;
      cc_tap_valid   <= 1'b0;
      cc_sum         <= CC_SUM_INIT;
    end else if (cc_checking) begin
      cc_tap_valid <= cc_select;
      if (cc_select) begin
        if (cc_idx == CC_LAST_IDX) begin
          cc_idx         <= {CC_IDX_W{1'b0}};
          cc_select_done <= 1'b1;
        end else begin
          cc_idx <= cc_idx + 1'b1;
        end
      end
      if (cc_walk_end) begin
        cc_select_done <= 1'b0;
        cc_sum         <= CC_SUM_INIT;
      end else if (cc_tap_valid) begin
        cc_sum <= cc_sum_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State machine. A commit start outside IDLE is ignored (a block's register
  // file locks its commit control while busy, so it does not occur there).
  // ---------------------------------------------------------------------------
  always @(*) begin
    cc_state_next    = cc_state;
    cc_rejected_next = rejected;
    case (cc_state)
      IDLE: begin
        if (commit_start) begin
          cc_state_next = CHECK;
        end
      end
      CHECK: begin
        if (cc_walk_end) begin
          if (cc_over_bound) begin
            cc_state_next    = IDLE;
            cc_rejected_next = 1'b1;
          end else begin
            cc_state_next = SWAP_PENDING;
          end
        end
      end
      SWAP_PENDING: begin
        if (swap_ok) begin
          cc_state_next    = IDLE;
          cc_rejected_next = 1'b0;
        end
      end
      default: begin
        cc_state_next = IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_state <= IDLE;
      rejected <= 1'b0;
    end else begin
      cc_state <= cc_state_next;
      rejected <= cc_rejected_next;
    end
  end

endmodule
