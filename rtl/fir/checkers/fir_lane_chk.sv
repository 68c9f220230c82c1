// Checker of fir_lane: each register loads exactly when its enable is high, with the operand,
// the full-precision product or the first/accumulated sum, and holds otherwise.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module fir_lane_chk #(
    parameter int N      = 32,
    parameter int BIN    = 8,
    parameter int BCOEFF = 12,
    parameter int BACC   = 24,
    parameter int BOUT   = 12,
    parameter int L      = 4
) (
    clk,
    ctl_fetch_en_s1,
    sbuf_rd_data_s1,
    bank_tap_s1,
    ctl_mult_en_s2,
    ctl_acc_en_s3,
    ctl_acc_first_s3,
    lane_acc_s4,
    lane_x_s2,
    lane_b_s2,
    lane_prod_s3
);

  `include "fir_params.vh"

  input logic clk;
  input logic ctl_fetch_en_s1;
  input logic [BIN-1:0] sbuf_rd_data_s1;
  input logic [BCOEFF-1:0] bank_tap_s1;
  input logic ctl_mult_en_s2;
  input logic ctl_acc_en_s3;
  input logic ctl_acc_first_s3;
  input logic [BACC-1:0] lane_acc_s4;
  input logic [BIN-1:0] lane_x_s2;
  input logic [BCOEFF-1:0] lane_b_s2;
  input logic [FIR_PROD_W-1:0] lane_prod_s3;

  default clocking chk_clk @(posedge clk);
  endclocking

  // The lane has no reset: its registers are qualified by the valid bits of the sequencer, and
  // every property below holds from the first clock edge on.
  wire signed [FIR_PROD_W-1:0] product = $signed(lane_x_s2) * $signed(lane_b_s2);
  wire signed [BACC-1:0] product_ext = BACC'($signed(lane_prod_s3));
  wire [BACC-1:0] acc_next = ctl_acc_first_s3 ? product_ext : lane_acc_s4 + product_ext;

  a_operands_hold :
  assert property (!ctl_fetch_en_s1 |=> $stable(lane_x_s2) && $stable(lane_b_s2))
  else $error("fir_lane: operand registers changed without a fetch enable");

  a_operands_load :
  assert property (ctl_fetch_en_s1 |=> lane_x_s2 == $past(
      sbuf_rd_data_s1
  ) && lane_b_s2 == $past(
      bank_tap_s1
  ))
  else $error("fir_lane: operand registers did not load the sample and the tap");

  a_product_hold :
  assert property (!ctl_mult_en_s2 |=> $stable(lane_prod_s3))
  else $error("fir_lane: product register changed without a multiply enable");

  a_product_load :
  assert property (ctl_mult_en_s2 |=> lane_prod_s3 == $past(product))
  else $error("fir_lane: product register is not the signed product of the operands");

  a_acc_hold :
  assert property (!ctl_acc_en_s3 |=> $stable(lane_acc_s4))
  else $error("fir_lane: accumulator changed without an accumulate enable");

  a_acc_load :
  assert property (ctl_acc_en_s3 |=> lane_acc_s4 == $past(acc_next))
  else $error("fir_lane: accumulator did not load (first) or add (later) the product");

  c_first :
  cover property (ctl_acc_en_s3 && ctl_acc_first_s3);

  c_add :
  cover property (ctl_acc_en_s3 && !ctl_acc_first_s3);

  c_fetch_while_acc_holds :
  cover property (ctl_fetch_en_s1 && !ctl_acc_en_s3);

endmodule

bind fir_lane fir_lane_chk #(
    .N     (N),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_fir_lane_chk (
    .clk             (clk),
    .ctl_fetch_en_s1 (ctl_fetch_en_s1),
    .sbuf_rd_data_s1 (sbuf_rd_data_s1),
    .bank_tap_s1     (bank_tap_s1),
    .ctl_mult_en_s2  (ctl_mult_en_s2),
    .ctl_acc_en_s3   (ctl_acc_en_s3),
    .ctl_acc_first_s3(ctl_acc_first_s3),
    .lane_acc_s4     (lane_acc_s4),
    .lane_x_s2       (lane_x_s2),
    .lane_b_s2       (lane_b_s2),
    .lane_prod_s3    (lane_prod_s3)
);

`default_nettype wire
