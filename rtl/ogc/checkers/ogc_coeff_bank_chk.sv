// Checker of ogc_coeff_bank: the swap falls only on a frame boundary edge while a commit is
// pending (and then always), the active set changes only on a swap and loads the shadow, the
// active BYPASS moves only at a boundary, BUSY runs from the commit to the swap, and the read
// multiplexer gives the active pair of the counter's channel.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module ogc_coeff_bank_chk #(
    parameter int NCH   = 4,
    parameter int BIN   = 16,
    parameter int BGAIN = 18,
    parameter int BOUT  = 16
) (
    clk,
    rst_n,
    regs_shadow_offset,
    regs_shadow_gain,
    regs_commit,
    regs_bypass,
    frm_swap_ok,
    frm_chan,
    bank_busy,
    bank_swap,
    bank_active_offset,
    bank_active_gain,
    bank_offset,
    bank_gain,
    bank_bypass
);

  `include "ogc_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [NCH*OGC_OW-1:0] regs_shadow_offset;
  input logic [NCH*BGAIN-1:0] regs_shadow_gain;
  input logic regs_commit;
  input logic regs_bypass;
  input logic frm_swap_ok;
  input logic [OGC_CHW-1:0] frm_chan;
  input logic bank_busy;
  input logic bank_swap;
  input logic [NCH*OGC_OW-1:0] bank_active_offset;
  input logic [NCH*BGAIN-1:0] bank_active_gain;
  input logic [OGC_OW-1:0] bank_offset;
  input logic [BGAIN-1:0] bank_gain;
  input logic bank_bypass;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset); a_swap_pending_boundary :
  assert property (bank_swap == (bank_busy && frm_swap_ok))
  else $error("ogc_coeff_bank: swap not exactly a pending commit at a frame boundary");

  a_active_only_on_swap :
  assert property (!bank_swap |=> $stable(bank_active_offset) && $stable(bank_active_gain))
  else $error("ogc_coeff_bank: active set changed without a swap");

  a_active_loads_shadow :
  assert property (bank_swap |=> bank_active_offset == $past(
      regs_shadow_offset
  ) && bank_active_gain == $past(
      regs_shadow_gain
  ))
  else $error("ogc_coeff_bank: swap did not copy the whole shadow bank");

  a_bypass_only_at_boundary :
  assert property (!frm_swap_ok |=> $stable(bank_bypass))
  else $error("ogc_coeff_bank: active BYPASS changed inside a frame");

  a_bypass_loads :
  assert property (frm_swap_ok |=> bank_bypass == $past(regs_bypass))
  else $error("ogc_coeff_bank: active BYPASS not taken at a frame boundary");

  a_no_commit_while_busy :
  assert property (regs_commit |-> !bank_busy)
  else $error("ogc_coeff_bank: commit accepted while one is pending");

  a_busy_after_commit :
  assert property (regs_commit |=> bank_busy)
  else $error("ogc_coeff_bank: BUSY not set by a commit");

  a_busy_until_swap :
  assert property (bank_busy && !bank_swap |=> bank_busy)
  else $error("ogc_coeff_bank: BUSY cleared without a swap");

  a_busy_clears_on_swap :
  assert property (bank_swap |=> !bank_busy)
  else $error("ogc_coeff_bank: BUSY still set after the swap");

  a_busy_rises_on_commit :
  assert property (!bank_busy && !regs_commit |=> !bank_busy)
  else $error("ogc_coeff_bank: BUSY set without a commit");

  a_read_offset :
  assert property (bank_offset == bank_active_offset[int'(frm_chan)*OGC_OW+:OGC_OW])
  else $error("ogc_coeff_bank: OFFSET multiplexer does not give the counter's channel");

  a_read_gain :
  assert property (bank_gain == bank_active_gain[int'(frm_chan)*BGAIN+:BGAIN])
  else $error("ogc_coeff_bank: GAIN multiplexer does not give the counter's channel");

  c_swap :
  cover property (bank_swap);

  c_commit_waits :
  cover property (bank_busy && !frm_swap_ok);

  c_bypass_change :
  cover property (frm_swap_ok && regs_bypass != bank_bypass);

endmodule

bind ogc_coeff_bank ogc_coeff_bank_chk #(
    .NCH  (NCH),
    .BIN  (BIN),
    .BGAIN(BGAIN),
    .BOUT (BOUT)
) u_ogc_coeff_bank_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_shadow_offset(regs_shadow_offset),
    .regs_shadow_gain  (regs_shadow_gain),
    .regs_commit       (regs_commit),
    .regs_bypass       (regs_bypass),
    .frm_swap_ok       (frm_swap_ok),
    .frm_chan          (frm_chan),
    .bank_busy         (bank_busy),
    .bank_swap         (bank_swap),
    .bank_active_offset(bank_active_offset),
    .bank_active_gain  (bank_active_gain),
    .bank_offset       (bank_offset),
    .bank_gain         (bank_gain),
    .bank_bypass       (bank_bypass)
);

`default_nettype wire
