// Active coefficient bank: NTAPS taps and the output shift Qout, copied from the shadow bank in
// one cycle on a swap and held otherwise. L read ports: lane j gets tap (pass * L + j), or zero
// for a lane past the last tap, through a multiplexer over the P = ceil(NTAPS/L) candidate taps
// of that lane selected by the registered pass index.
module dsp_coeff_bank #(
    parameter NTAPS    = 32,  // taps in the bank
    parameter BCOEFF   = 12,  // tap width, signed
    parameter QW       = 5,   // Qout width
    parameter QOUT_RST = 7,   // Qout after reset
    parameter L        = 4    // read ports (lanes)
) (
    input  wire                                                         clk,
    input  wire                                                         rst_n,
    input  wire [                                     NTAPS*BCOEFF-1:0] shadow_taps,
    input  wire [                                               QW-1:0] shadow_qout,
    input  wire                                                         swap,
    // PW = ceil(log2 P) bits, 1 when P = 1
    input  wire [(((NTAPS+L-1)/L > 1) ? $clog2((NTAPS+L-1)/L) : 1)-1:0] pass_idx_s1,
    output wire [                                         L*BCOEFF-1:0] taps_s1,
    output reg  [                                               QW-1:0] qout
);

  localparam BANK_P = (L > 0) ? (NTAPS + L - 1) / L : 1;  // passes (L = 0 reaches the check)
  localparam BANK_PW = (BANK_P > 1) ? $clog2(BANK_P) : 1;  // pass index width
  localparam BANK_CAND = 1 << BANK_PW;  // pass-index values each read multiplexer decodes

  // ---------------------------------------------------------------------------
  // Elaboration checks: an illegal set instantiates a module that does not
  // exist, named after the broken rule.
  // ---------------------------------------------------------------------------
  generate
    if (L < 1 || L > NTAPS) begin : g_chk_l
      dsp_illegal_l_out_of_range u_dsp_illegal_l_out_of_range ();
    end
    if (QW < 1 || QOUT_RST < 0 || QOUT_RST >= (1 << QW)) begin : g_chk_qout_rst
      dsp_illegal_qout_rst_out_of_range u_dsp_illegal_qout_rst_out_of_range ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Active set: loads only on a swap, so it toggles once per accepted commit.
  // ---------------------------------------------------------------------------
  reg [NTAPS*BCOEFF-1:0] bank_active_taps;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_taps <= {(NTAPS * BCOEFF) {1'b0}};
      qout             <= QOUT_RST[QW-1:0];
    end else if (swap) begin
      bank_active_taps <= shadow_taps;
      qout             <= shadow_qout;
    end
  end

  // ---------------------------------------------------------------------------
  // Read ports. Candidate p of lane j is tap p*L+j, a constant per input, or
  // zero where that is NTAPS or more (lanes past the last tap in the last pass,
  // and pass-index values of P and above).
  // ---------------------------------------------------------------------------
  genvar lane_idx;
  genvar pass_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx = lane_idx + 1) begin : g_lane
      wire [BCOEFF-1:0] bank_cand[0:BANK_CAND-1];
      for (pass_idx = 0; pass_idx < BANK_CAND; pass_idx = pass_idx + 1) begin : g_cand
        if (pass_idx * L + lane_idx < NTAPS) begin : g_tap
          assign bank_cand[pass_idx] = bank_active_taps[(pass_idx*L+lane_idx)*BCOEFF+:BCOEFF];
        end else begin : g_zero
          assign bank_cand[pass_idx] = {BCOEFF{1'b0}};
        end
      end
      assign taps_s1[lane_idx*BCOEFF+:BCOEFF] = bank_cand[pass_idx_s1];
    end
  endgenerate

endmodule
