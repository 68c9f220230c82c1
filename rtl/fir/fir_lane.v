// One multiply-accumulate lane of the folded FIR core: operand registers (fetch stage),
// a registered full-precision signed product (multiply stage) and a BACC-bit accumulator
// (accumulate stage). Pure datapath: no reset and no control state; every register loads
// only on its stage's lane enable, so an idle or disabled lane does not toggle.
module fir_lane #(
    parameter N      = 32,  // taps
    parameter BIN    = 8,   // input sample width, signed
    parameter BCOEFF = 12,  // tap width, signed
    parameter BACC   = 24,  // accumulator width
    parameter BOUT   = 12,  // output sample width, signed
    parameter L      = 4    // MAC lanes
) (
    input  wire              clk,
    input  wire              ctl_fetch_en_s1,
    input  wire [   BIN-1:0] sbuf_rd_data_s1,
    input  wire [BCOEFF-1:0] bank_tap_s1,
    input  wire              ctl_mult_en_s2,
    input  wire              ctl_acc_en_s3,
    input  wire              ctl_acc_first_s3,
    output reg  [  BACC-1:0] lane_acc_s4
);

  `include "fir_params.vh"

  // ---------------------------------------------------------------------------
  // Fetch: operand isolation. The operands load only on an issued pass in which
  // this lane is enabled, so the multiplier inputs are quiet otherwise.
  // ---------------------------------------------------------------------------
  reg signed [BIN-1:0] lane_x_s2;
  reg signed [BCOEFF-1:0] lane_b_s2;

  always @(posedge clk) begin
    if (ctl_fetch_en_s1) begin
      lane_x_s2 <= sbuf_rd_data_s1;
      lane_b_s2 <= bank_tap_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply: the full BIN+BCOEFF-bit product of two signed operands never
  // overflows (the extreme case, -2^(BIN-1) * -2^(BCOEFF-1), needs exactly
  // BIN+BCOEFF bits). Both operands are signed, so they are sign-extended to the
  // product width before the multiply.
  // ---------------------------------------------------------------------------
  wire signed [FIR_PROD_W-1:0] lane_prod_s2;
  reg signed  [FIR_PROD_W-1:0] lane_prod_s3;

  assign lane_prod_s2 = lane_x_s2 * lane_b_s2;

  always @(posedge clk) begin
    if (ctl_mult_en_s2) begin
      lane_prod_s3 <= lane_prod_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate: the product is sign-extended to the accumulator width. The first
  // pass of an output loads the product, later passes add it. The commit check
  // bounds the sum of |b_i|, so no partial sum wraps in BACC bits.
  // ---------------------------------------------------------------------------
  wire [BACC-1:0] lane_prod_ext_s3;

  generate
    if (BACC > FIR_PROD_W) begin : g_prod_ext
      assign lane_prod_ext_s3 = {{(BACC - FIR_PROD_W) {lane_prod_s3[FIR_PROD_W-1]}}, lane_prod_s3};
    end else begin : g_prod_same
      assign lane_prod_ext_s3 = lane_prod_s3;
    end
  endgenerate

  always @(posedge clk) begin
    if (ctl_acc_en_s3) begin
      if (ctl_acc_first_s3) begin
        lane_acc_s4 <= lane_prod_ext_s3;
      end else begin
        lane_acc_s4 <= lane_acc_s4 + lane_prod_ext_s3;
      end
    end
  end

endmodule
