// Checker of bq_coeff_bank: the active set (coefficients, shifts, SECTIONS, G and the per-engine
// configuration) changes only on a swap; a swap copies SECTIONS and G; the history clear only on
// a swap that changes SECTIONS; the engine configuration matches SECTIONS and G.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module bq_coeff_bank_chk #(
    parameter int NSEC   = 4,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BDATA  = 24,
    parameter int BACC   = 48,
    parameter int BOUT   = 16,
    parameter int L      = 1
) (
    clk,
    rst_n,
    regs_shadow_sections,
    cc_group,
    cc_swap,
    bank_g1,
    bank_eng_used,
    bank_eng_last_sec,
    bank_eng_final,
    bank_hist_clear,
    bank_sections,
    bank_group,
    bank_active_coef,
    bank_active_shift
);

  `include "bq_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [3:0] regs_shadow_sections;
  input logic [3:0] cc_group;
  input logic cc_swap;
  input logic bank_g1;
  input logic [L-1:0] bank_eng_used;
  input logic [L*BQ_GW-1:0] bank_eng_last_sec;
  input logic [L-1:0] bank_eng_final;
  input logic bank_hist_clear;
  input logic [3:0] bank_sections;
  input logic [3:0] bank_group;
  input logic [BQ_PHYS*BQ_NCOEF*BCOEFF-1:0] bank_active_coef;
  input logic [BQ_PHYS*BQ_SHW-1:0] bank_active_shift;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset); a_config_hold :
  assert property (!cc_swap |=> $stable(
      {bank_sections, bank_group, bank_eng_used, bank_eng_last_sec, bank_eng_final}
  ))
  else $error("bq_coeff_bank: active configuration changed without a swap");

  a_swap_copies :
  assert property (cc_swap |=> bank_sections == $past(
      regs_shadow_sections
  ) && bank_group == $past(
      cc_group
  ))
  else $error("bq_coeff_bank: swap did not copy SECTIONS and G");

  a_clear :
  assert property (bank_hist_clear == (cc_swap && regs_shadow_sections != bank_sections))
  else $error("bq_coeff_bank: history clear not exactly on a swap that changes SECTIONS");

  a_g1 :
  assert property (bank_g1 == (bank_group == 4'd1))
  else $error("bq_coeff_bank: G = 1 flag wrong");

  a_group :
  assert property (int'(bank_group) == (int'(bank_sections) + L - 1) / L)
  else $error("bq_coeff_bank: active G is not ceil(SECTIONS/L)");

  genvar place;
  generate
    for (place = 0; place < BQ_PHYS; place = place + 1) begin : g_place
      a_place_hold :
      assert property (!cc_swap |=> $stable(
          bank_active_coef[place*BQ_NCOEF*BCOEFF+:BQ_NCOEF*BCOEFF]
      ) && $stable(
          bank_active_shift[place*BQ_SHW+:BQ_SHW]
      ))
      else $error("bq_coeff_bank: active place %0d changed without a swap", place);
    end
  endgenerate

  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin : g_eng
      a_used :
      assert property (bank_eng_used[eng_idx] == (int'(bank_sections) > eng_idx * int'(bank_group)))
      else $error("bq_coeff_bank: engine %0d used flag wrong", eng_idx);

      a_last :
      assert property (bank_eng_used[eng_idx] |-> int'(bank_eng_last_sec[eng_idx*BQ_GW+:BQ_GW]) ==
                       ((int'(bank_sections) - eng_idx * int'(bank_group) > int'(bank_group)) ?
                        int'(bank_group) : int'(bank_sections) - eng_idx * int'(bank_group)) - 1)
      else $error("bq_coeff_bank: engine %0d last section wrong", eng_idx);

      a_final :
      assert property (bank_eng_final[eng_idx] ==
                       (bank_eng_used[eng_idx] &&
                        int'(bank_sections) <= (eng_idx + 1) * int'(bank_group)))
      else $error("bq_coeff_bank: engine %0d final flag wrong", eng_idx);
    end
  endgenerate

  c_swap_change :
  cover property (bank_hist_clear);

  c_swap_keep :
  cover property (cc_swap && !bank_hist_clear);

endmodule

bind bq_coeff_bank bq_coeff_bank_chk #(
    .NSEC  (NSEC),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BDATA (BDATA),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_bq_coeff_bank_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_shadow_sections(regs_shadow_sections),
    .cc_group            (cc_group),
    .cc_swap             (cc_swap),
    .bank_g1             (bank_g1),
    .bank_eng_used       (bank_eng_used),
    .bank_eng_last_sec   (bank_eng_last_sec),
    .bank_eng_final      (bank_eng_final),
    .bank_hist_clear     (bank_hist_clear),
    .bank_sections       (bank_sections),
    .bank_group          (bank_group),
    .bank_active_coef    (bank_active_coef),
    .bank_active_shift   (bank_active_shift)
);

`default_nettype wire
