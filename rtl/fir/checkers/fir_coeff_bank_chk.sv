// Checker of fir_coeff_bank: a reference active bank, reset to zero taps and the Qout reset
// value and loaded from the shadow only on a swap, must match the bank's read port and Qout.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module fir_coeff_bank_chk #(
    parameter int N      = 32,
    parameter int BIN    = 8,
    parameter int BCOEFF = 12,
    parameter int BACC   = 24,
    parameter int BOUT   = 12,
    parameter int L      = 4
) (
    clk,
    rst_n,
    regs_shadow_taps,
    regs_shadow_qout,
    cc_swap,
    ctl_pass_idx_s1,
    bank_taps_s1,
    bank_qout
);

  `include "fir_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [N*BCOEFF-1:0] regs_shadow_taps;
  input logic [FIR_QW-1:0] regs_shadow_qout;
  input logic cc_swap;
  input logic [FIR_PW-1:0] ctl_pass_idx_s1;
  input logic [L*BCOEFF-1:0] bank_taps_s1;
  input logic [FIR_QW-1:0] bank_qout;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [FIR_QW-1:0] CHK_QOUT_RST = FIR_QW'(FIR_QOUT_RST);

  // Reference active bank.
  logic [N*BCOEFF-1:0] chk_active_taps;
  logic [  FIR_QW-1:0] chk_active_qout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_active_taps <= '0;
      chk_active_qout <= CHK_QOUT_RST;
    end else if (cc_swap) begin
      chk_active_taps <= regs_shadow_taps;
      chk_active_qout <= regs_shadow_qout;
    end
  end

  // Lane j of pass p reads tap p*L+j, zero from N on.
  function automatic logic [L*BCOEFF-1:0] lane_taps(input logic [N*BCOEFF-1:0] taps,
                                                    input logic [FIR_PW-1:0] pass_idx);
    logic [L*BCOEFF-1:0] lanes;
    int tap_idx;
    lanes = '0;
    for (int j = 0; j < L; j++) begin
      tap_idx = int'(pass_idx) * L + j;
      if (tap_idx < N) begin
        lanes[j*BCOEFF+:BCOEFF] = taps[tap_idx*BCOEFF+:BCOEFF];
      end
    end
    return lanes;
  endfunction

  a_taps_read :
  assert property (bank_taps_s1 == lane_taps(chk_active_taps, ctl_pass_idx_s1))
  else $error("fir_coeff_bank: lane taps differ from the active bank at the pass index");

  a_qout_active :
  assert property (bank_qout == chk_active_qout)
  else $error("fir_coeff_bank: Qout differs from the active set");

  a_qout_hold :
  assert property (!cc_swap |=> $stable(bank_qout))
  else $error("fir_coeff_bank: active Qout changed without a swap");

  a_taps_hold :
  assert property (!cc_swap ##1 $stable(ctl_pass_idx_s1) |-> $stable(bank_taps_s1))
  else $error("fir_coeff_bank: active taps changed without a swap");

  a_known :
  assert property (!$isunknown({bank_taps_s1, bank_qout}))
  else $error("fir_coeff_bank: an output is X or Z");

  c_swap :
  cover property (cc_swap);

  c_swap_new_qout :
  cover property (cc_swap && regs_shadow_qout != bank_qout);

endmodule

bind fir_coeff_bank fir_coeff_bank_chk #(
    .N     (N),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_fir_coeff_bank_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_shadow_taps(regs_shadow_taps),
    .regs_shadow_qout(regs_shadow_qout),
    .cc_swap         (cc_swap),
    .ctl_pass_idx_s1 (ctl_pass_idx_s1),
    .bank_taps_s1    (bank_taps_s1),
    .bank_qout       (bank_qout)
);

`default_nettype wire
