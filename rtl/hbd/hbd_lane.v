// One lane of the half-band decimator: the pre-add of the two even samples that share a tap
// and the tap itself (fetch stage), a registered full-precision signed product (multiply
// stage) and a BACC-bit accumulator (accumulate stage). Pure datapath: no reset and no control
// state; every register loads only on its stage's lane enable, so a held lane does not toggle.
module hbd_lane #(
    parameter NT     = 23,  // half-band taps, NT = 4K - 1
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // tap width, signed
    parameter BACC   = 40,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 3    // lanes
) (
    clk,
    ctl_fetch_en_s1,
    sbuf_rd_a_s1,
    sbuf_rd_b_s1,
    bank_tap_s1,
    ctl_mult_en_s2,
    ctl_acc_en_s3,
    ctl_acc_first_s3,
    lane_acc_s4
);

  `include "hbd_params.vh"

  input wire clk;
  // fetch: e(m-k), e(m-2K+1+k) and C_k of the issued pass
  input wire ctl_fetch_en_s1;
  input wire [BIN-1:0] sbuf_rd_a_s1;
  input wire [BIN-1:0] sbuf_rd_b_s1;
  input wire [BCOEFF-1:0] bank_tap_s1;
  // multiply and accumulate enables; the first pass of an output loads instead of adding
  input wire ctl_mult_en_s2;
  input wire ctl_acc_en_s3;
  input wire ctl_acc_first_s3;
  output reg [BACC-1:0] lane_acc_s4;

  // ---------------------------------------------------------------------------
  // Fetch: the symmetric taps h[2k] and h[NT-1-2k] are equal, so the two samples
  // they weight are added first. The sum of two BIN-bit signed samples needs
  // BIN+1 bits (-2^(BIN-1) twice gives -2^BIN). Operand isolation: both
  // registers load only on an issued pass in which this lane is enabled.
  // ---------------------------------------------------------------------------
  wire [HBD_XW-1:0] lane_pair_sum_s1;
  reg signed [HBD_XW-1:0] lane_x_s2;
  reg signed [BCOEFF-1:0] lane_c_s2;

  assign lane_pair_sum_s1 = {sbuf_rd_a_s1[BIN-1], sbuf_rd_a_s1} + {sbuf_rd_b_s1[BIN-1], sbuf_rd_b_s1};

  always @(posedge clk) begin
    if (ctl_fetch_en_s1) begin
      lane_x_s2 <= lane_pair_sum_s1;
      lane_c_s2 <= bank_tap_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply: the (BIN+1) x BCOEFF signed product fits BIN+1+BCOEFF bits (the
  // extreme, -2^BIN * -2^(BCOEFF-1), needs exactly that). Both operands are
  // signed, so they are sign-extended to the product width before the multiply.
  // ---------------------------------------------------------------------------
  wire signed [HBD_PROD_W-1:0] lane_prod_s2;
  reg signed  [HBD_PROD_W-1:0] lane_prod_s3;

  assign lane_prod_s2 = lane_x_s2 * lane_c_s2;

  always @(posedge clk) begin
    if (ctl_mult_en_s2) begin
      lane_prod_s3 <= lane_prod_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate: the product is sign-extended to the accumulator width. The first
  // pass of an output loads the product, later passes add it. The commit check
  // bounds the whole tap set, and every partial sum is a sum over a subset of it,
  // so nothing wraps in BACC bits.
  // ---------------------------------------------------------------------------
  wire [BACC-1:0] lane_prod_ext_s3;

  generate
    if (BACC > HBD_PROD_W) begin : g_prod_ext
      assign lane_prod_ext_s3 = {{(BACC - HBD_PROD_W) {lane_prod_s3[HBD_PROD_W-1]}}, lane_prod_s3};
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
