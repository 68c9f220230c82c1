// Checker of dsp_final_add: a reference of the adder tree and the round stage, moving on
// advance, predicts the valid bit, the rounded, saturated, sign-extended result and the clamp
// flag; all hold while advance is low, and the result registers load only for a valid tree
// output.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module dsp_final_add_chk #(
    parameter int NIN  = 4,
    parameter int BACC = 24,
    parameter int BOUT = 12
) (
    clk,
    rst_n,
    advance,
    sum_valid,
    sum_qout,
    sums,
    res_valid,
    res_data,
    res_sat
);

  localparam int QW = $clog2(BACC);
  localparam int MW = 8 * ((BOUT + 7) / 8);
  // Tree stages, as the unit derives them: ceil(log4 NIN), 0 for a single sum.
  localparam int TREE_ST = (NIN <= 1) ? 0 : ((NIN <= 4) ? 1 : ((NIN <= 16) ? 2 : 3));

  input logic clk;
  input logic rst_n;
  input logic advance;
  input logic sum_valid;
  input logic [QW-1:0] sum_qout;
  input logic [NIN*BACC-1:0] sums;
  input logic res_valid;
  input logic [MW-1:0] res_data;
  input logic res_sat;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // Stages from the sums to the result: T tree stages and the round stage.
  localparam int STAGES = TREE_ST + 1;
  localparam longint ACC_MAX = (longint'(1) << (BACC - 1)) - 1;
  localparam longint ACC_MIN = -(longint'(1) << (BACC - 1));
  localparam longint OUT_MAX = (longint'(1) << (BOUT - 1)) - 1;
  localparam longint OUT_MIN = -(longint'(1) << (BOUT - 1));

  function automatic longint input_sum(input logic [NIN*BACC-1:0] values);
    longint total;
    total = 0;
    for (int idx = 0; idx < NIN; idx++) begin
      total += longint'($signed(values[idx*BACC+:BACC]));
    end
    return total;
  endfunction

  // Round half up by Qout (arithmetic shift).
  function automatic longint round_half_up(input longint acc, input int qout);
    return (qout > 0) ? ((acc + (longint'(1) << (qout - 1))) >>> qout) : acc;
  endfunction

  // Saturate a rounded value to BOUT bits, sign-extended to MW.
  function automatic logic [MW-1:0] saturate(input longint rounded);
    if (rounded > OUT_MAX) begin
      return MW'(OUT_MAX);
    end
    if (rounded < OUT_MIN) begin
      return MW'(OUT_MIN);
    end
    return MW'(rounded);
  endfunction

  wire [63:0] sum_now = input_sum(sums);
  // The block never lets the exact sum leave BACC bits (its commit check) and Qout is at most
  // BACC-1 (its register range check); outside that the result is not defined.
  wire sum_defined = $signed(
      sum_now
  ) <= ACC_MAX && $signed(
      sum_now
  ) >= ACC_MIN && int'(sum_qout) < BACC;
  wire [63:0] rounded_now = round_half_up($signed(sum_now), int'(sum_qout));
  wire [MW-1:0] result_now = saturate($signed(rounded_now));
  wire clamped_now = $signed(rounded_now) > OUT_MAX || $signed(rounded_now) < OUT_MIN;

  logic chk_valid[0:STAGES-1];
  logic chk_defined[0:STAGES-1];
  logic [MW-1:0] chk_result[0:STAGES-1];
  logic chk_clamped[0:STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        chk_valid[stage] <= 1'b0;
      end
    end else if (advance) begin
      chk_valid[0] <= sum_valid;
      for (int stage = 1; stage < STAGES; stage++) begin
        chk_valid[stage] <= chk_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      chk_defined[0] <= sum_defined;
      chk_result[0]  <= result_now;
      chk_clamped[0] <= clamped_now;
      for (int stage = 1; stage < STAGES; stage++) begin
        chk_defined[stage] <= chk_defined[stage-1];
        chk_result[stage]  <= chk_result[stage-1];
        chk_clamped[stage] <= chk_clamped[stage-1];
      end
    end
  end

  // Valid bit of the stage that feeds the round register.
  wire round_feed_valid = (STAGES == 1) ? sum_valid : chk_valid[(STAGES>1)?STAGES-2 : 0];

  a_valid :
  assert property (res_valid == chk_valid[STAGES-1])
  else $error("dsp_final_add: result valid is not the sum valid T+1 advancing edges earlier");

  a_result :
  assert property (res_valid && chk_defined[STAGES-1] |-> res_data == chk_result[STAGES-1])
  else $error("dsp_final_add: result is not sat(round(sum of the inputs, Qout))");

  a_sat :
  assert property (res_valid && chk_defined[STAGES-1] |-> res_sat == chk_clamped[STAGES-1])
  else $error("dsp_final_add: clamp flag differs from the rounded sum leaving BOUT bits");

  a_result_sign_ext :
  assert property (res_valid |-> $signed(res_data) == $signed(MW'($signed(res_data[BOUT-1:0]))))
  else $error("dsp_final_add: result not sign-extended from BOUT bits");

  a_hold :
  assert property (!advance |=> $stable(res_valid) && $stable(res_data) && $stable(res_sat))
  else $error("dsp_final_add: result, clamp flag or valid changed while advance was low");

  a_result_gated :
  assert property (!(advance && round_feed_valid) |=> $stable(res_data) && $stable(res_sat))
  else $error("dsp_final_add: result register loaded without a valid tree output");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> !res_valid)
  else $error("dsp_final_add: result valid when reset releases");

  c_saturate_high :
  cover property (advance && sum_valid && sum_defined && clamped_now && result_now == MW'(OUT_MAX));

  c_saturate_low :
  cover property (advance && sum_valid && sum_defined && clamped_now && result_now == MW'(OUT_MIN));

  c_clamped :
  cover property (res_valid && res_sat);

  c_stall_with_result :
  cover property (!advance && res_valid);

  c_qout_zero :
  cover property (advance && sum_valid && sum_qout == '0);

endmodule

bind dsp_final_add dsp_final_add_chk #(
    .NIN (NIN),
    .BACC(BACC),
    .BOUT(BOUT)
) u_dsp_final_add_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .advance  (advance),
    .sum_valid(sum_valid),
    .sum_qout (sum_qout),
    .sums     (sums),
    .res_valid(res_valid),
    .res_data (res_data),
    .res_sat  (res_sat)
);

`default_nettype wire
