// Checker of dsp_coeff_bank: a reference active bank, reset to zero taps and the Qout reset
// value and loaded from the shadow only on a swap, must match the bank's read ports and Qout.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module dsp_coeff_bank_chk #(
    parameter int NTAPS    = 32,
    parameter int BCOEFF   = 12,
    parameter int QW       = 5,
    parameter int QOUT_RST = 7,
    parameter int L        = 4
) (
    clk,
    rst_n,
    shadow_taps,
    shadow_qout,
    swap,
    pass_idx_s1,
    taps_s1,
    qout
);

  // Passes and the pass index width, as the unit derives them.
  localparam int P = (NTAPS + L - 1) / L;
  localparam int PW = (P > 1) ? $clog2(P) : 1;

  input logic clk;
  input logic rst_n;
  input logic [NTAPS*BCOEFF-1:0] shadow_taps;
  input logic [QW-1:0] shadow_qout;
  input logic swap;
  input logic [PW-1:0] pass_idx_s1;
  input logic [L*BCOEFF-1:0] taps_s1;
  input logic [QW-1:0] qout;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [QW-1:0] CHK_QOUT_RST = QW'(QOUT_RST);

  // Reference active bank.
  logic [NTAPS*BCOEFF-1:0] chk_active_taps;
  logic [          QW-1:0] chk_active_qout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_active_taps <= '0;
      chk_active_qout <= CHK_QOUT_RST;
    end else if (swap) begin
      chk_active_taps <= shadow_taps;
      chk_active_qout <= shadow_qout;
    end
  end

  // Lane j of pass p reads tap p*L+j, zero from NTAPS on.
  function automatic logic [L*BCOEFF-1:0] lane_taps(input logic [NTAPS*BCOEFF-1:0] taps,
                                                    input logic [PW-1:0] pass_idx);
    logic [L*BCOEFF-1:0] lanes;
    int tap_idx;
    lanes = '0;
    for (int j = 0; j < L; j++) begin
      tap_idx = int'(pass_idx) * L + j;
      if (tap_idx < NTAPS) begin
        lanes[j*BCOEFF+:BCOEFF] = taps[tap_idx*BCOEFF+:BCOEFF];
      end
    end
    return lanes;
  endfunction

  a_taps_read :
  assert property (taps_s1 == lane_taps(chk_active_taps, pass_idx_s1))
  else $error("dsp_coeff_bank: lane taps differ from the active bank at the pass index");

  a_qout_active :
  assert property (qout == chk_active_qout)
  else $error("dsp_coeff_bank: Qout differs from the active set");

  a_qout_hold :
  assert property (!swap |=> $stable(qout))
  else $error("dsp_coeff_bank: active Qout changed without a swap");

  a_taps_hold :
  assert property (!swap ##1 $stable(pass_idx_s1) |-> $stable(taps_s1))
  else $error("dsp_coeff_bank: active taps changed without a swap");

  a_known :
  assert property (!$isunknown({taps_s1, qout}))
  else $error("dsp_coeff_bank: an output is X or Z");

  c_swap :
  cover property (swap);

  c_swap_new_qout :
  cover property (swap && shadow_qout != qout);

endmodule

bind dsp_coeff_bank dsp_coeff_bank_chk #(
    .NTAPS   (NTAPS),
    .BCOEFF  (BCOEFF),
    .QW      (QW),
    .QOUT_RST(QOUT_RST),
    .L       (L)
) u_dsp_coeff_bank_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .shadow_taps(shadow_taps),
    .shadow_qout(shadow_qout),
    .swap       (swap),
    .pass_idx_s1(pass_idx_s1),
    .taps_s1    (taps_s1),
    .qout       (qout)
);

`default_nettype wire
