// Final adder of the half-band decimator: the centre sample's delay registers, in step with
// the fetch, multiply and accumulate stages of pass 0, and the centre term o(m-K) * 2^(BCOEFF-2)
// (the centre tap 1/2 as a shift) as addend L of the shared adder tree with round and saturate
// (dsp_final_add over the L lane sums and the centre term).
module hbd_final_add #(
    parameter NT     = 23,  // half-band taps, NT = 4K - 1
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // tap width, signed
    parameter BACC   = 40,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 3    // lanes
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
    fa_res_sat
);

  `include "hbd_params.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_advance;
  // centre sample and the enables of pass 0's fetch, multiply and accumulate stages
  input wire ctl_centre_en_s1;
  input wire [BIN-1:0] sbuf_centre_s1;
  input wire ctl_centre_en_s2;
  input wire ctl_centre_en_s3;
  // a complete output in the lane sums and the centre register, with its Qout
  input wire ctl_sum_valid_s4;
  input wire [HBD_QW-1:0] ctl_sum_qout_s4;
  input wire [L*BACC-1:0] lane_acc_s4;
  // rounded, saturated, sign-extended result; fa_res_sat: the result was clamped
  output wire fa_res_valid;
  output wire [HBD_MW-1:0] fa_res_data;
  output wire fa_res_sat;

  // ---------------------------------------------------------------------------
  // Centre delay: the centre sample needs no multiplier, only the three stages
  // that the lane products pass through, so that it reaches stage 4 together
  // with pass 0's accumulate. Each register loads only on pass 0's enable of its
  // stage and holds through the later passes of the same output.
  // ---------------------------------------------------------------------------
  reg [BIN-1:0] fa_centre_s2;
  reg [BIN-1:0] fa_centre_s3;
  reg [BIN-1:0] fa_centre_s4;

  always @(posedge clk) begin
    if (ctl_centre_en_s1) begin
      fa_centre_s2 <= sbuf_centre_s1;
    end
  end

  always @(posedge clk) begin
    if (ctl_centre_en_s2) begin
      fa_centre_s3 <= fa_centre_s2;
    end
  end

  always @(posedge clk) begin
    if (ctl_centre_en_s3) begin
      fa_centre_s4 <= fa_centre_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Centre term: h[c] = 1/2 is 2^(BCOEFF-2) in the tap format, so the term is the
  // sample sign-extended to BACC bits and shifted left by BCOEFF-2 (wiring). It
  // fits: BACC - BIN >= BCOEFF + 1 sign bits are available for the shift.
  // ---------------------------------------------------------------------------
  wire [         BACC-1:0] fa_centre_ext_s4;
  wire [         BACC-1:0] fa_centre_term_s4;
  wire [HBD_NSUM*BACC-1:0] fa_sums_s4;

  assign fa_centre_ext_s4  = {{(BACC - BIN) {fa_centre_s4[BIN-1]}}, fa_centre_s4};
  assign fa_centre_term_s4 = fa_centre_ext_s4 << HBD_CENTRE_LOG2;
  assign fa_sums_s4        = {fa_centre_term_s4, lane_acc_s4};

  // Adder tree over lanes 0..L-1 and the centre term (addend L), then round and saturate.
  dsp_final_add #(
      .NIN (HBD_NSUM),
      .BACC(BACC),
      .BOUT(BOUT)
  ) u_final_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (ctl_advance),
      .sum_valid(ctl_sum_valid_s4),
      .sum_qout (ctl_sum_qout_s4),
      .sums     (fa_sums_s4),
      .res_valid(fa_res_valid),
      .res_data (fa_res_data),
      .res_sat  (fa_res_sat)
  );

endmodule
