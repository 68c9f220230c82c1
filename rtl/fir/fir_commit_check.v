// Commit check of the FIR core: on a commit start, walks the shadow taps one per cycle and
// sums |b_i|; a set whose sum reaches 2^(BACC-BIN) is rejected, an accepted set waits for an
// output boundary and is swapped into the active bank. A two-stage walk (tap select, then
// absolute-value accumulate) keeps each stage to one multiplexer or one adder.
module fir_commit_check #(
    parameter N      = 32,  // taps
    parameter BIN    = 8,   // input sample width, signed
    parameter BCOEFF = 12,  // tap width, signed
    parameter BACC   = 24,  // accumulator width
    parameter BOUT   = 12,  // output sample width, signed
    parameter L      = 4    // MAC lanes
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                regs_commit_start,
    input  wire [N*BCOEFF-1:0] regs_shadow_taps,
    input  wire                ctl_swap_ok,
    output wire                cc_busy,
    output reg                 cc_rejected,
    output wire                cc_swap
);

  `include "fir_params.vh"

  localparam CC_STATE_W = 2;
  localparam [CC_STATE_W-1:0] IDLE = 2'd0;  // no commit in progress
  localparam [CC_STATE_W-1:0] CHECK = 2'd1;  // walking the shadow taps
  localparam [CC_STATE_W-1:0] SWAP_PENDING = 2'd2;  // accepted, waiting for an output boundary

  localparam CC_IDX_W = FIR_AW;
  localparam CC_LAST_IDX_I = N - 1;
  localparam [CC_IDX_W-1:0] CC_LAST_IDX = CC_LAST_IDX_I[CC_IDX_W-1:0];
  localparam CC_BOUND_LOG2 = BACC - BIN;  // accept if and only if sum |b_i| < 2^CC_BOUND_LOG2

  reg  [CC_STATE_W-1:0] cc_state;
  reg  [CC_STATE_W-1:0] cc_state_next;
  reg                   cc_rejected_next;

  // Walk registers: next tap index, all taps selected, selected tap valid, the sum.
  reg  [  CC_IDX_W-1:0] cc_idx;
  reg                   cc_select_done;
  reg                   cc_tap_valid;
  reg  [    BCOEFF-1:0] cc_tap;
  reg  [ FIR_SUM_W-1:0] cc_sum;

  wire                  cc_checking = (cc_state == CHECK);
  wire                  cc_select = cc_checking && !cc_select_done;
  // The last tap has been added: the sum is complete.
  wire                  cc_walk_end = cc_checking && cc_select_done && !cc_tap_valid;
  wire                  cc_over_bound;

  assign cc_busy = (cc_state != IDLE);
  assign cc_swap = (cc_state == SWAP_PENDING) && ctl_swap_ok;

  // ---------------------------------------------------------------------------
  // Stage 1: select tap cc_idx on the registered index.
  // ---------------------------------------------------------------------------
  wire [BCOEFF-1:0] cc_tap_word[0:N-1];

  genvar tap_idx;
  generate
    for (tap_idx = 0; tap_idx < N; tap_idx = tap_idx + 1) begin : g_tap_word
      assign cc_tap_word[tap_idx] = regs_shadow_taps[tap_idx*BCOEFF+:BCOEFF];
    end
  endgenerate

  // Operand register: qualified by cc_tap_valid, so no reset.
  always @(posedge clk) begin
    if (cc_select) begin
      cc_tap <= cc_tap_word[cc_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: sum += |b|. For a negative b, |b| = ~b + 1, so one adder with the
  // sign as carry-in does it; |-2^(BCOEFF-1)| = 2^(BCOEFF-1) still fits, and
  // FIR_SUM_W = BCOEFF + ceil(log2 N) bits hold N of them without wrapping.
  // ---------------------------------------------------------------------------
  wire cc_tap_neg = cc_tap[BCOEFF-1];
  wire [FIR_SUM_W-1:0] cc_tap_ones = {{(FIR_SUM_W - BCOEFF) {1'b0}}, cc_tap ^ {BCOEFF{cc_tap_neg}}};
  wire [FIR_SUM_W-1:0] cc_sum_next = cc_sum + cc_tap_ones + {{(FIR_SUM_W - 1) {1'b0}}, cc_tap_neg};

  // The bound is a power of two: the sum is over it when any bit at or above
  // CC_BOUND_LOG2 is set. A sum too narrow to reach the bound always passes.
  generate
    if (CC_BOUND_LOG2 >= FIR_SUM_W) begin : g_bound_never
      assign cc_over_bound = 1'b0;
    end else begin : g_bound_cmp
      assign cc_over_bound = |cc_sum[FIR_SUM_W-1:CC_BOUND_LOG2];
    end
  endgenerate

  // Walk control: loads only while CHECK. The index wraps to 0 after the last
  // tap and the sum clears at the end, ready for the next commit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_idx         <= {CC_IDX_W{1'b0}};
      cc_select_done <= 1'b0;
      cc_tap_valid   <= 1'b0;
      cc_sum         <= {FIR_SUM_W{1'b0}};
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
        cc_sum         <= {FIR_SUM_W{1'b0}};
      end else if (cc_tap_valid) begin
        cc_sum <= cc_sum_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State machine. A commit start outside IDLE cannot occur (the register file
  // locks COMMIT while busy) and is ignored.
  // ---------------------------------------------------------------------------
  always @(*) begin
    cc_state_next    = cc_state;
    cc_rejected_next = cc_rejected;
    case (cc_state)
      IDLE: begin
        if (regs_commit_start) begin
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
        if (ctl_swap_ok) begin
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
      cc_state    <= IDLE;
      cc_rejected <= 1'b0;
    end else begin
      cc_state    <= cc_state_next;
      cc_rejected <= cc_rejected_next;
    end
  end

endmodule
