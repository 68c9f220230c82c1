// Checker of hbd_lane: each register loads exactly when its enable is high, with the pre-added
// sample pair and the tap, the full-precision product or the first/accumulated sum, and holds
// otherwise: the samples of a lane whose enable is low (a disabled lane) are never consumed.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module hbd_lane_chk #(
    parameter int NT     = 23,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BACC   = 40,
    parameter int BOUT   = 16,
    parameter int L      = 3
) (
    clk,
    ctl_fetch_en_s1,
    sbuf_rd_a_s1,
    sbuf_rd_b_s1,
    bank_tap_s1,
    ctl_mult_en_s2,
    ctl_acc_en_s3,
    ctl_acc_first_s3,
    lane_acc_s4,
    lane_x_s2,
    lane_c_s2,
    lane_prod_s3
);

  `include "hbd_params.vh"

  input logic clk;
  input logic ctl_fetch_en_s1;
  input logic [BIN-1:0] sbuf_rd_a_s1;
  input logic [BIN-1:0] sbuf_rd_b_s1;
  input logic [BCOEFF-1:0] bank_tap_s1;
  input logic ctl_mult_en_s2;
  input logic ctl_acc_en_s3;
  input logic ctl_acc_first_s3;
  input logic [BACC-1:0] lane_acc_s4;
  input logic [HBD_XW-1:0] lane_x_s2;
  input logic [BCOEFF-1:0] lane_c_s2;
  input logic [HBD_PROD_W-1:0] lane_prod_s3;

  default clocking chk_clk @(posedge clk);
  endclocking

  localparam logic [BIN-1:0] SAMPLE_MIN = {1'b1, {(BIN - 1) {1'b0}}};
  localparam logic [BCOEFF-1:0] TAP_MIN = {1'b1, {(BCOEFF - 1) {1'b0}}};

  // The lane has no reset: its registers are qualified by the valid bits of the sequencer, and
  // every property below holds from the first clock edge on.
  wire signed [BIN-1:0] sample_a = sbuf_rd_a_s1;
  wire signed [BIN-1:0] sample_b = sbuf_rd_b_s1;
  wire signed [HBD_XW-1:0] operand_x = lane_x_s2;
  wire signed [BCOEFF-1:0] operand_c = lane_c_s2;
  wire signed [HBD_XW-1:0] pair_sum = sample_a + sample_b;  // both sign-extended to BIN+1
  wire signed [HBD_PROD_W-1:0] product = operand_x * operand_c;
  wire signed [BACC-1:0] product_ext = BACC'($signed(lane_prod_s3));
  wire [BACC-1:0] acc_next = ctl_acc_first_s3 ? product_ext : lane_acc_s4 + product_ext;

  a_operands_hold :
  assert property (!ctl_fetch_en_s1 |=> $stable(lane_x_s2) && $stable(lane_c_s2))
  else $error("hbd_lane: operand registers changed without a fetch enable");

  a_operands_load :
  assert property (ctl_fetch_en_s1 |=> {lane_x_s2, lane_c_s2} == $past({pair_sum, bank_tap_s1}))
  else $error("hbd_lane: operand registers did not load the pre-added pair and the tap");

  a_product_hold :
  assert property (!ctl_mult_en_s2 |=> $stable(lane_prod_s3))
  else $error("hbd_lane: product register changed without a multiply enable");

  a_product_load :
  assert property (ctl_mult_en_s2 |=> lane_prod_s3 == $past(product))
  else $error("hbd_lane: product register is not the signed product of the operands");

  a_acc_hold :
  assert property (!ctl_acc_en_s3 |=> $stable(lane_acc_s4))
  else $error("hbd_lane: accumulator changed without an accumulate enable");

  a_acc_load :
  assert property (ctl_acc_en_s3 |=> lane_acc_s4 == $past(acc_next))
  else $error("hbd_lane: accumulator did not load (first) or add (later) the product");

  c_first :
  cover property (ctl_acc_en_s3 && ctl_acc_first_s3);

  c_add :
  cover property (ctl_acc_en_s3 && !ctl_acc_first_s3);

  c_fetch_while_acc_holds :
  cover property (ctl_fetch_en_s1 && !ctl_acc_en_s3);

  // The pre-add reaches -2^BIN only when both samples are full-scale negative; with the most
  // negative tap it gives the largest product.
  c_pair_full_scale :
  cover property (ctl_fetch_en_s1 && sbuf_rd_a_s1 == SAMPLE_MIN && sbuf_rd_b_s1 == SAMPLE_MIN);

  c_product_extreme :
  cover property (ctl_mult_en_s2 && lane_x_s2 == {1'b1, {BIN{1'b0}}} && lane_c_s2 == TAP_MIN);

endmodule

bind hbd_lane hbd_lane_chk #(
    .NT    (NT),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_hbd_lane_chk (
    .clk             (clk),
    .ctl_fetch_en_s1 (ctl_fetch_en_s1),
    .sbuf_rd_a_s1    (sbuf_rd_a_s1),
    .sbuf_rd_b_s1    (sbuf_rd_b_s1),
    .bank_tap_s1     (bank_tap_s1),
    .ctl_mult_en_s2  (ctl_mult_en_s2),
    .ctl_acc_en_s3   (ctl_acc_en_s3),
    .ctl_acc_first_s3(ctl_acc_first_s3),
    .lane_acc_s4     (lane_acc_s4),
    .lane_x_s2       (lane_x_s2),
    .lane_c_s2       (lane_c_s2),
    .lane_prod_s3    (lane_prod_s3)
);

`default_nettype wire
