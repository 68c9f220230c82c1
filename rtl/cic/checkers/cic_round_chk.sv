// Checker of cic_round: the frame's SHIFT changes only at a channel-0 word, the rounding add and
// the shift-and-clamp against an independent signed formulation, the sticky-SAT pulse exactly
// on a clamped word, and every register holding while advance is low.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module cic_round_chk #(
    parameter int ORDER = 5,
    parameter int D     = 1,
    parameter int RMAX  = 64,
    parameter int BIN   = 4,
    parameter int BOUT  = 24,
    parameter int NCH   = 1
) (
    clk,
    rst_n,
    frm_advance,
    regs_shift,
    in_valid_s0,
    in_chan_s0,
    in_data_s0,
    rnd_valid_r1,
    rnd_shift_r1,
    rnd_sum_r1,
    rnd_last_r1,
    rnd_valid_r2,
    rnd_last_r2,
    rnd_data_r2,
    rnd_sat
);

  `include "cic_params.vh"

  input logic clk;
  input logic rst_n;
  input logic frm_advance;
  input logic [CIC_SHW-1:0] regs_shift;
  input logic in_valid_s0;
  input logic [CIC_CW-1:0] in_chan_s0;
  input logic [CIC_BREG-1:0] in_data_s0;
  input logic rnd_valid_r1;
  input logic [CIC_SHW-1:0] rnd_shift_r1;
  input logic [CIC_SUM_W-1:0] rnd_sum_r1;
  input logic rnd_last_r1;
  input logic rnd_valid_r2;
  input logic rnd_last_r2;
  input logic [CIC_MW-1:0] rnd_data_r2;
  input logic rnd_sat;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  wire load_s0 = frm_advance && in_valid_s0;
  wire load_r1 = frm_advance && rnd_valid_r1;
  wire first_word = in_chan_s0 == '0;

  // Independent formulation: signed values, 2^(s-1) as (2^s)/2, the clamp by comparison.
  logic signed [CIC_SUM_W:0] exp_sum_s0;
  logic signed [CIC_SUM_W:0] exp_shifted_r1;
  logic signed [CIC_SUM_W:0] out_max;
  logic signed [CIC_SUM_W:0] out_min;
  logic signed [CIC_SUM_W:0] exp_y_r1;
  logic exp_clamped_r1;
  logic [CIC_SHW-1:0] shift_s0;

  always_comb begin
    shift_s0 = first_word ? regs_shift : rnd_shift_r1;
    exp_sum_s0 = (CIC_SUM_W + 1)'($signed(in_data_s0)) +
        ((CIC_SUM_W + 1)'(1) << shift_s0) / (CIC_SUM_W + 1)'(2);
    exp_shifted_r1 = (CIC_SUM_W + 1)'($signed(rnd_sum_r1)) >>> rnd_shift_r1;
    out_max = (CIC_SUM_W + 1)'(1) << (BOUT - 1);
    out_max = out_max - 1;
    out_min = -((CIC_SUM_W + 1)'(1) << (BOUT - 1));
    exp_clamped_r1 = exp_shifted_r1 > out_max || exp_shifted_r1 < out_min;
    if (exp_shifted_r1 > out_max) exp_y_r1 = out_max;
    else if (exp_shifted_r1 < out_min) exp_y_r1 = out_min;
    else exp_y_r1 = exp_shifted_r1;
  end

  a_shift_legal :
  assert property (int'(rnd_shift_r1) <= CIC_BREG - 1)
  else $error("cic_round: frame SHIFT above BREG-1");

  a_shift_at_frame_start :
  assert property (!$stable(rnd_shift_r1) |-> $past(load_s0 && first_word))
  else $error("cic_round: SHIFT changed inside an output frame");

  a_shift_taken :
  assert property (load_s0 && first_word |=> rnd_shift_r1 == $past(regs_shift))
  else $error("cic_round: the channel-0 word did not take SHIFT");

  a_round_add :
  assert property (load_s0 |=> (CIC_SUM_W + 1)'($signed(
      rnd_sum_r1
  )) == $past(
      exp_sum_s0
  ) && rnd_last_r1 == ($past(
      int'(in_chan_s0)
  ) == NCH - 1))
  else $error("cic_round: rounding add is not word + 2^(SHIFT-1)");

  a_shift_clamp :
  assert property (load_r1 |=> (CIC_SUM_W + 1)'($signed(
      rnd_data_r2
  )) == $past(
      exp_y_r1
  ) && rnd_last_r2 == $past(
      rnd_last_r1
  ))
  else $error("cic_round: result is not the shifted sum clamped to BOUT");

  a_sat_pulse :
  assert property (rnd_sat == $past(load_r1 && exp_clamped_r1))
  else $error("cic_round: SAT pulse does not match a clamped word");

  a_hold :
  assert property (!frm_advance |=> $stable(
      rnd_valid_r2
  ) && $stable(
      rnd_data_r2
  ) && $stable(
      rnd_last_r2
  ) && $stable(
      rnd_valid_r1
  ) && $stable(
      rnd_sum_r1
  ))
  else $error("cic_round: a register moved while advance was low");

  c_clamp_high :
  cover property (load_r1 && exp_clamped_r1 && !rnd_sum_r1[CIC_SUM_W-1]);

  c_clamp_low :
  cover property (load_r1 && exp_clamped_r1 && rnd_sum_r1[CIC_SUM_W-1]);

  c_shift_zero :
  cover property (load_r1 && rnd_shift_r1 == '0);

endmodule

bind cic_round cic_round_chk #(
    .ORDER(ORDER),
    .D    (D),
    .RMAX (RMAX),
    .BIN  (BIN),
    .BOUT (BOUT),
    .NCH  (NCH)
) u_cic_round_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .frm_advance (frm_advance),
    .regs_shift  (regs_shift),
    .in_valid_s0 (in_valid_s0),
    .in_chan_s0  (in_chan_s0),
    .in_data_s0  (in_data_s0),
    .rnd_valid_r1(rnd_valid_r1),
    .rnd_shift_r1(rnd_shift_r1),
    .rnd_sum_r1  (rnd_sum_r1),
    .rnd_last_r1 (rnd_last_r1),
    .rnd_valid_r2(rnd_valid_r2),
    .rnd_last_r2 (rnd_last_r2),
    .rnd_data_r2 (rnd_data_r2),
    .rnd_sat     (rnd_sat)
);

`default_nettype wire
