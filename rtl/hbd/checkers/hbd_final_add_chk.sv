// Checker of hbd_final_add: the centre registers load only on pass 0's enables, in stage order
// and each with advance, and hold otherwise; a sum is valid only with its centre sample in
// stage 4; a reference of the tree and round stage over the lane sums and the centre term
// predicts the valid bit, the rounded, saturated, sign-extended result and the SAT flag.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module hbd_final_add_chk #(
    parameter int NT     = 23,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BACC   = 40,
    parameter int BOUT   = 16,
    parameter int L      = 3
) (
    clk,
    rst_n,
    ctl_advance,
    ctl_centre_en_s1,
    sbuf_centre_s1,
    ctl_centre_en_s2,
    ctl_centre_en_s3,
    ctl_sum_valid_s4,
    ctl_sum_qout_s4,
    lane_acc_s4,
    fa_res_valid,
    fa_res_data,
    fa_res_sat,
    fa_centre_s2,
    fa_centre_s3,
    fa_centre_s4
);

  `include "hbd_params.vh"

  input logic clk;
  input logic rst_n;
  input logic ctl_advance;
  input logic ctl_centre_en_s1;
  input logic [BIN-1:0] sbuf_centre_s1;
  input logic ctl_centre_en_s2;
  input logic ctl_centre_en_s3;
  input logic ctl_sum_valid_s4;
  input logic [HBD_QW-1:0] ctl_sum_qout_s4;
  input logic [L*BACC-1:0] lane_acc_s4;
  input logic fa_res_valid;
  input logic [HBD_MW-1:0] fa_res_data;
  input logic fa_res_sat;
  input logic [BIN-1:0] fa_centre_s2;
  input logic [BIN-1:0] fa_centre_s3;
  input logic [BIN-1:0] fa_centre_s4;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // Stages from the sums to the result: T tree stages and the round stage.
  localparam int STAGES = HBD_TREE_ST + 1;
  localparam longint ACC_MAX = (longint'(1) << (BACC - 1)) - 1;
  localparam longint ACC_MIN = -(longint'(1) << (BACC - 1));
  localparam longint OUT_MAX = (longint'(1) << (BOUT - 1)) - 1;
  localparam longint OUT_MIN = -(longint'(1) << (BOUT - 1));
  localparam longint CENTRE_TAP = longint'(1) << HBD_CENTRE_LOG2;  // 1/2 in tap LSBs
  localparam logic [BIN-1:0] SAMPLE_MIN = {1'b1, {(BIN - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Centre registers: pass 0 of an output moves the centre sample one stage per
  // advancing edge, with the lane operands, products and sums.
  // ---------------------------------------------------------------------------
  logic chk_centre_due_s2;  // pass 0 sits in the multiply stage
  logic chk_centre_due_s3;  // pass 0 sits in the accumulate stage
  logic chk_centre_in_s4;  // stage 4 holds the centre of the output not yet summed

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_centre_due_s2 <= 1'b0;
      chk_centre_due_s3 <= 1'b0;
      chk_centre_in_s4  <= 1'b0;
    end else begin
      if (ctl_advance) begin
        chk_centre_due_s2 <= ctl_centre_en_s1;
        chk_centre_due_s3 <= chk_centre_due_s2;
      end
      if (ctl_centre_en_s3) begin
        chk_centre_in_s4 <= 1'b1;
      end else if (ctl_advance && ctl_sum_valid_s4) begin
        chk_centre_in_s4 <= 1'b0;
      end
    end
  end

  a_centre_en_s1_advance :
  assert property (ctl_centre_en_s1 |-> ctl_advance)
  else $error("hbd_final_add: centre fetch enable without advance");

  a_centre_en_s2_order :
  assert property (ctl_centre_en_s2 == (ctl_advance && chk_centre_due_s2))
  else $error("hbd_final_add: centre multiply-stage enable is not pass 0's, one stage on");

  a_centre_en_s3_order :
  assert property (ctl_centre_en_s3 == (ctl_advance && chk_centre_due_s3))
  else $error("hbd_final_add: centre accumulate-stage enable is not pass 0's, one stage on");

  a_centre_s2_hold :
  assert property (!ctl_centre_en_s1 |=> $stable(fa_centre_s2))
  else $error("hbd_final_add: centre stage-2 register changed without its enable");

  a_centre_s2_load :
  assert property (ctl_centre_en_s1 |=> fa_centre_s2 == $past(sbuf_centre_s1))
  else $error("hbd_final_add: centre stage-2 register did not load the centre sample");

  a_centre_s3_hold :
  assert property (!ctl_centre_en_s2 |=> $stable(fa_centre_s3))
  else $error("hbd_final_add: centre stage-3 register changed without its enable");

  a_centre_s3_load :
  assert property (ctl_centre_en_s2 |=> fa_centre_s3 == $past(fa_centre_s2))
  else $error("hbd_final_add: centre stage-3 register did not load stage 2");

  a_centre_s4_hold :
  assert property (!ctl_centre_en_s3 |=> $stable(fa_centre_s4))
  else $error("hbd_final_add: centre stage-4 register changed without its enable");

  a_centre_s4_load :
  assert property (ctl_centre_en_s3 |=> fa_centre_s4 == $past(fa_centre_s3))
  else $error("hbd_final_add: centre stage-4 register did not load stage 3");

  a_sum_with_centre :
  assert property (ctl_sum_valid_s4 |-> chk_centre_in_s4)
  else $error("hbd_final_add: sum valid without its centre sample in stage 4");

  a_sum_qout_range :
  assert property (ctl_sum_valid_s4 |-> int'(ctl_sum_qout_s4) < BACC)
  else $error("hbd_final_add: Qout of a valid sum outside 0..BACC-1");

  // ---------------------------------------------------------------------------
  // Result reference: the exact sum of the L lane sums and o * 2^(BCOEFF-2),
  // rounded half up by Qout and saturated, moving on advance.
  // ---------------------------------------------------------------------------
  function automatic longint total_sum(input logic [L*BACC-1:0] sums, input logic [BIN-1:0] centre);
    longint total;
    total = longint'($signed(centre)) * CENTRE_TAP;
    for (int lane = 0; lane < L; lane++) begin
      total += longint'($signed(sums[lane*BACC+:BACC]));
    end
    return total;
  endfunction

  function automatic longint rounded(input longint acc, input int qout);
    return (qout > 0) ? ((acc + (longint'(1) << (qout - 1))) >>> qout) : acc;
  endfunction

  function automatic logic [HBD_MW-1:0] clamp(input longint value);
    if (value > OUT_MAX) begin
      return HBD_MW'(OUT_MAX);
    end else if (value < OUT_MIN) begin
      return HBD_MW'(OUT_MIN);
    end
    return HBD_MW'(value);
  endfunction

  wire [63:0] sum_now = total_sum(lane_acc_s4, fa_centre_s4);
  wire [63:0] rounded_now = rounded($signed(sum_now), int'(ctl_sum_qout_s4));
  // The block never lets the exact sum leave BACC bits (commit check) and Qout is at most
  // BACC-1 (register range check); outside that the result is not defined.
  wire sum_defined = $signed(
      sum_now
  ) <= ACC_MAX && $signed(
      sum_now
  ) >= ACC_MIN && int'(ctl_sum_qout_s4) < BACC;
  wire [HBD_MW-1:0] result_now = clamp($signed(rounded_now));
  wire sat_now = $signed(rounded_now) > OUT_MAX || $signed(rounded_now) < OUT_MIN;

  logic chk_valid[0:STAGES-1];
  logic chk_defined[0:STAGES-1];
  logic [HBD_MW-1:0] chk_result[0:STAGES-1];
  logic chk_sat[0:STAGES-1];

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
      chk_sat[0]     <= sat_now;
      for (int stage = 1; stage < STAGES; stage++) begin
        chk_defined[stage] <= chk_defined[stage-1];
        chk_result[stage]  <= chk_result[stage-1];
        chk_sat[stage]     <= chk_sat[stage-1];
      end
    end
  end

  // The result register as one word, and the valid bit of the stage that feeds it.
  wire [HBD_MW+1:0] result_word = {fa_res_valid, fa_res_sat, fa_res_data};
  wire round_feed_valid = (STAGES == 1) ? ctl_sum_valid_s4 : chk_valid[(STAGES>1)?STAGES-2 : 0];

  a_valid :
  assert property (fa_res_valid == chk_valid[STAGES-1])
  else $error("hbd_final_add: result valid is not the sum valid T+1 advancing edges earlier");

  a_result :
  assert property (fa_res_valid && chk_defined[STAGES-1] |-> fa_res_data == chk_result[STAGES-1])
  else $error("hbd_final_add: result is not sat(round(lane sums + centre term, Qout))");

  a_sat :
  assert property (fa_res_valid && chk_defined[STAGES-1] |-> fa_res_sat == chk_sat[STAGES-1])
  else $error("hbd_final_add: SAT flag is not set exactly for a clamped result");

  a_result_sign_ext :
  assert property (fa_res_valid |-> $signed(
      fa_res_data
  ) == $signed(
      HBD_MW'($signed(fa_res_data[BOUT-1:0]))
  ))
  else $error("hbd_final_add: result not sign-extended from BOUT bits");

  a_hold :
  assert property (!ctl_advance |=> $stable(result_word))
  else $error("hbd_final_add: result, SAT or valid changed while advance was low");

  a_result_gated :
  assert property (!(ctl_advance && round_feed_valid) |=> $stable(fa_res_data))
  else $error("hbd_final_add: result register loaded without a valid tree output");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> !fa_res_valid)
  else $error("hbd_final_add: result valid when reset releases");

  c_saturate_high :
  cover property (ctl_advance && ctl_sum_valid_s4 && sum_defined && sat_now && !sum_now[63]);

  c_saturate_low :
  cover property (ctl_advance && ctl_sum_valid_s4 && sum_defined && sat_now && sum_now[63]);

  c_stall_with_result :
  cover property (!ctl_advance && fa_res_valid);

  c_qout_zero :
  cover property (ctl_advance && ctl_sum_valid_s4 && ctl_sum_qout_s4 == '0);

  c_centre_full_scale :
  cover property (ctl_advance && ctl_sum_valid_s4 && fa_centre_s4 == SAMPLE_MIN);

  // With two or more passes the centre waits in stage 4 for the later passes.
  generate
    if (HBD_P > 1) begin : g_multi_pass
      c_centre_waits :
      cover property (chk_centre_in_s4 && !ctl_sum_valid_s4 && !ctl_centre_en_s3);
    end
  endgenerate

endmodule

bind hbd_final_add hbd_final_add_chk #(
    .NT    (NT),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_hbd_final_add_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_advance     (ctl_advance),
    .ctl_centre_en_s1(ctl_centre_en_s1),
    .sbuf_centre_s1  (sbuf_centre_s1),
    .ctl_centre_en_s2(ctl_centre_en_s2),
    .ctl_centre_en_s3(ctl_centre_en_s3),
    .ctl_sum_valid_s4(ctl_sum_valid_s4),
    .ctl_sum_qout_s4 (ctl_sum_qout_s4),
    .lane_acc_s4     (lane_acc_s4),
    .fa_res_valid    (fa_res_valid),
    .fa_res_data     (fa_res_data),
    .fa_res_sat      (fa_res_sat),
    .fa_centre_s2    (fa_centre_s2),
    .fa_centre_s3    (fa_centre_s3),
    .fa_centre_s4    (fa_centre_s4)
);

`default_nettype wire
