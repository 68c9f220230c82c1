// Checker of bq_commit_check: the swap only while SWAP_PENDING with swap_ok; BUSY while a check
// or a swap is pending; the verdict changes only at the end of a check or on a swap and equals
// the stability triangle at each section's SHIFT, recomputed here at full width; the check takes
// SECTIONS + 2 cycles; the group is ceil(SECTIONS/L) of the checked set.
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
    cc_walk_end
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

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] CHECK = 2'd1;
  localparam logic [1:0] SWAP_PENDING = 2'd2;
  // Reference width: 2^SHIFT reaches 2^(BACC-1) <= 2^63, plus A2 and a sign.
  localparam int REF_W = 72;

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

  wire [3:0] chk_group = 4'((int'(regs_shadow_sections) + L - 1) / L);

  // The verdict from the specification's rule, with no clamp: every section below SECTIONS has
  // |A2| < 2^SHIFT and |A1| < 2^SHIFT + A2, in REF_W-bit integers.
  logic chk_stable_set;
  always_comb begin
    logic signed [REF_W-1:0] ref_a1;
    logic signed [REF_W-1:0] ref_a2;
    logic signed [REF_W-1:0] ref_abs1;
    logic signed [REF_W-1:0] ref_abs2;
    logic signed [REF_W-1:0] ref_pow;
    chk_stable_set = 1'b1;
    for (int sec = 0; sec < NSEC; sec++) begin
      ref_a1   = REF_W'($signed(regs_shadow_coeff[(sec*BQ_NCOEF+BQ_C_A1)*BCOEFF+:BCOEFF]));
      ref_a2   = REF_W'($signed(regs_shadow_coeff[(sec*BQ_NCOEF+BQ_C_A2)*BCOEFF+:BCOEFF]));
      ref_abs1 = (ref_a1 < 0) ? -ref_a1 : ref_a1;
      ref_abs2 = (ref_a2 < 0) ? -ref_a2 : ref_a2;
      ref_pow  = REF_W'(1) <<< regs_shadow_shift[sec*BQ_SHW+:BQ_SHW];
      if (sec < int'(regs_shadow_sections) && !(ref_abs2 < ref_pow && ref_abs1 < ref_pow + ref_a2))
      begin
        chk_stable_set = 1'b0;
      end
    end
  end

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

  a_check_length :
  assert property (cc_state == CHECK && $past(
      cc_state
  ) == CHECK && cc_walk_end |-> int'(chk_check_cycles) == int'(regs_shadow_sections) + 1)
  else $error("bq_commit_check: the walk did not take SECTIONS + 2 cycles");

  a_accept_stable :
  assert property (cc_walk_end && chk_stable_set |=> cc_state == SWAP_PENDING)
  else $error("bq_commit_check: a set stable at every section's SHIFT was rejected");

  a_reject_unstable :
  assert property (cc_walk_end && !chk_stable_set |=> cc_state == IDLE && cc_rejected)
  else $error("bq_commit_check: a set unstable at some section's SHIFT was accepted");

  a_rejected_changes :
  assert property ($changed(cc_rejected) |-> $past(cc_walk_end || cc_swap))
  else $error("bq_commit_check: REJECTED changed outside the end of a check or a swap");

  a_swap_clears_rejected :
  assert property (cc_swap |=> !cc_rejected && cc_state == IDLE)
  else $error("bq_commit_check: a swap did not clear REJECTED and end the commit");

  a_group :
  assert property (cc_state != IDLE |-> cc_group == chk_group)
  else $error("bq_commit_check: G is not ceil(SECTIONS/L) of the checked set");

  c_rejected :
  cover property (cc_walk_end && !$past(cc_rejected) ##1 cc_rejected);

  c_swap :
  cover property (cc_swap);

  c_swap_waits :
  cover property (cc_pending && !seq_swap_ok);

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
    .cc_walk_end         (cc_walk_end)
);

`default_nettype wire
