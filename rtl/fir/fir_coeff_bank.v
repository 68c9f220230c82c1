// Active tap bank of the FIR core: N taps and the output shift Qout, copied from the shadow
// bank in one cycle on a swap and held otherwise. L read ports: lane j gets tap
// (pass * L + j), or zero for a lane past the last tap, through a multiplexer over the P
// candidate taps of that lane selected by the registered pass index.
module fir_coeff_bank #(
    parameter N      = 32,  // taps
    parameter BIN    = 8,   // input sample width, signed
    parameter BCOEFF = 12,  // tap width, signed
    parameter BACC   = 24,  // accumulator width
    parameter BOUT   = 12,  // output sample width, signed
    parameter L      = 4    // MAC lanes
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire [                                 N*BCOEFF-1:0] regs_shadow_taps,
    input  wire [                             $clog2(BACC)-1:0] regs_shadow_qout,  // FIR_QW bits
    input  wire                                                 cc_swap,
    // FIR_PW bits
    input  wire [(((N+L-1)/L > 1) ? $clog2((N+L-1)/L) : 1)-1:0] ctl_pass_idx_s1,
    output wire [                                 L*BCOEFF-1:0] bank_taps_s1,
    output reg  [                             $clog2(BACC)-1:0] bank_qout          // FIR_QW bits
);

  `include "fir_params.vh"

  localparam BANK_CAND = 1 << FIR_PW;  // pass-index values each read multiplexer decodes

  // ---------------------------------------------------------------------------
  // Active set: loads only on a swap, so it toggles once per accepted commit.
  // ---------------------------------------------------------------------------
  reg [N*BCOEFF-1:0] bank_active_taps;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_active_taps <= {(N * BCOEFF) {1'b0}};
      bank_qout        <= FIR_QOUT_RST[FIR_QW-1:0];
    end else if (cc_swap) begin
      bank_active_taps <= regs_shadow_taps;
      bank_qout        <= regs_shadow_qout;
    end
  end

  // ---------------------------------------------------------------------------
  // Read ports. Candidate p of lane j is tap p*L+j, a constant per input, or
  // zero where that is N or more (lanes past R in the last pass, and pass-index
  // values of P and above).
  // ---------------------------------------------------------------------------
  genvar lane_idx;
  genvar pass_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx = lane_idx + 1) begin : g_lane
      wire [BCOEFF-1:0] bank_cand[0:BANK_CAND-1];
      for (pass_idx = 0; pass_idx < BANK_CAND; pass_idx = pass_idx + 1) begin : g_cand
        if (pass_idx * L + lane_idx < N) begin : g_tap
          assign bank_cand[pass_idx] = bank_active_taps[(pass_idx*L+lane_idx)*BCOEFF+:BCOEFF];
        end else begin : g_zero
          assign bank_cand[pass_idx] = {BCOEFF{1'b0}};
        end
      end
      assign bank_taps_s1[lane_idx*BCOEFF+:BCOEFF] = bank_cand[ctl_pass_idx_s1];
    end
  endgenerate

endmodule
