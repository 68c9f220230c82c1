// Checker of fir_final_add: a reference of the adder tree and the round stage, moving on
// advance, predicts the valid bit and the rounded, saturated, sign-extended result; both hold
// while advance is low, and the result register loads only for a valid tree output.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module fir_final_add_chk #(
    parameter int N      = 32,
    parameter int BIN    = 8,
    parameter int BCOEFF = 12,
    parameter int BACC   = 24,
    parameter int BOUT   = 12,
    parameter int L      = 4
) (
    clk,
    rst_n,
    ctl_advance,
    ctl_sum_valid_s4,
    ctl_sum_qout_s4,
    lane_acc_s4,
    fa_res_valid,
    fa_res_data
);

  `include "fir_params.vh"

  input logic clk;
  input logic rst_n;
  input logic ctl_advance;
  input logic ctl_sum_valid_s4;
  input logic [FIR_QW-1:0] ctl_sum_qout_s4;
  input logic [L*BACC-1:0] lane_acc_s4;
  input logic fa_res_valid;
  input logic [FIR_MW-1:0] fa_res_data;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // Stages from the lane sums to the result: T tree stages and the round stage.
  localparam int STAGES = FIR_TREE_ST + 1;
  localparam longint ACC_MAX = (longint'(1) << (BACC - 1)) - 1;
  localparam longint ACC_MIN = -(longint'(1) << (BACC - 1));
  localparam longint OUT_MAX = (longint'(1) << (BOUT - 1)) - 1;
  localparam longint OUT_MIN = -(longint'(1) << (BOUT - 1));

  function automatic longint lane_sum(input logic [L*BACC-1:0] sums);
    longint total;
    total = 0;
    for (int lane = 0; lane < L; lane++) begin
      total += longint'($signed(sums[lane*BACC+:BACC]));
    end
    return total;
  endfunction

  // Round half up by Qout (arithmetic shift), then saturate to BOUT bits.
  function automatic logic [FIR_MW-1:0] round_sat(input longint acc, input int qout);
    longint rounded;
    rounded = (qout > 0) ? ((acc + (longint'(1) << (qout - 1))) >>> qout) : acc;
    if (rounded > OUT_MAX) begin
      rounded = OUT_MAX;
    end else if (rounded < OUT_MIN) begin
      rounded = OUT_MIN;
    end
    return FIR_MW'(rounded);
  endfunction

  wire [63:0] sum_now = lane_sum(lane_acc_s4);
  // The core never lets the exact sum leave BACC bits (commit check) and Qout is at most
  // BACC-1 (register range check); outside that the result is not defined.
  wire sum_defined = $signed(
      sum_now
  ) <= ACC_MAX && $signed(
      sum_now
  ) >= ACC_MIN && int'(ctl_sum_qout_s4) < BACC;
  wire [FIR_MW-1:0] result_now = round_sat($signed(sum_now), int'(ctl_sum_qout_s4));

  logic chk_valid[0:STAGES-1];
  logic chk_defined[0:STAGES-1];
  logic [FIR_MW-1:0] chk_result[0:STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        chk_valid[stage] <= 1'b0;
      end
    end else if (ctl_advance) begin
      chk_valid[0] <= ctl_sum_valid_s4;
      for (int stage = 1; stage < STAGES; stage++) begin
        chk_valid[stage] <= chk_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_advance) begin
      chk_defined[0] <= sum_defined;
      chk_result[0]  <= result_now;
      for (int stage = 1; stage < STAGES; stage++) begin
        chk_defined[stage] <= chk_defined[stage-1];
        chk_result[stage]  <= chk_result[stage-1];
      end
    end
  end

  // Valid bit of the stage that feeds the round register.
  wire round_feed_valid = (STAGES == 1) ? ctl_sum_valid_s4 : chk_valid[(STAGES>1)?STAGES-2 : 0];

  a_valid :
  assert property (fa_res_valid == chk_valid[STAGES-1])
  else $error("fir_final_add: result valid is not the sum valid T+1 advancing edges earlier");

  a_result :
  assert property (fa_res_valid && chk_defined[STAGES-1] |-> fa_res_data == chk_result[STAGES-1])
  else $error("fir_final_add: result is not sat(round(sum of lane sums, Qout))");

  a_result_sign_ext :
  assert property (fa_res_valid |-> $signed(
      fa_res_data
  ) == $signed(
      FIR_MW'($signed(fa_res_data[BOUT-1:0]))
  ))
  else $error("fir_final_add: result not sign-extended from BOUT bits");

  a_hold :
  assert property (!ctl_advance |=> $stable(fa_res_valid) && $stable(fa_res_data))
  else $error("fir_final_add: result or valid changed while advance was low");

  a_result_gated :
  assert property (!(ctl_advance && round_feed_valid) |=> $stable(fa_res_data))
  else $error("fir_final_add: result register loaded without a valid tree output");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> !fa_res_valid)
  else $error("fir_final_add: result valid when reset releases");

  c_saturate_high :
  cover property (ctl_advance && ctl_sum_valid_s4 && sum_defined && result_now == FIR_MW'(OUT_MAX));

  c_saturate_low :
  cover property (ctl_advance && ctl_sum_valid_s4 && sum_defined && result_now == FIR_MW'(OUT_MIN));

  c_stall_with_result :
  cover property (!ctl_advance && fa_res_valid);

  c_qout_zero :
  cover property (ctl_advance && ctl_sum_valid_s4 && ctl_sum_qout_s4 == '0);

endmodule

bind fir_final_add fir_final_add_chk #(
    .N     (N),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_fir_final_add_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_advance     (ctl_advance),
    .ctl_sum_valid_s4(ctl_sum_valid_s4),
    .ctl_sum_qout_s4 (ctl_sum_qout_s4),
    .lane_acc_s4     (lane_acc_s4),
    .fa_res_valid    (fa_res_valid),
    .fa_res_data     (fa_res_data)
);

`default_nettype wire
