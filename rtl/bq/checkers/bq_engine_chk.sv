// Checker of bq_engine: every pipeline register holds without its load condition and loads the
// right value (the two-stage product is the full product of its operands); history changes only
// on its write or a clear; the forward path only with G = 1 on an a1 slot.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module bq_engine_chk #(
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
    seq_advance,
    seq_valid_s1,
    seq_slot_s1,
    bank_g1,
    bank_hist_clear,
    chain_x,
    eng_y_s6,
    eng_final_s6,
    eng_sat,
    eng_fwd,
    eng_load_s2,
    eng_load_s3,
    eng_load_s4,
    eng_load_s5,
    eng_result_s5,
    eng_xin_we,
    eng_y_we,
    eng_sec_s6,
    eng_xin1,
    eng_xin2,
    eng_x_s2,
    eng_b_s2,
    eng_fwd_s2,
    eng_mx_s2,
    eng_prod_s4,
    eng_acc_s5,
    eng_shift_s5,
    eng_valid_s2,
    eng_valid_s3,
    eng_valid_s4,
    eng_valid_s5,
    eng_wb_s6,
    eng_sat_s6,
    eng_hist1,
    eng_hist2
);

  `include "bq_params.vh"

  localparam int HIST_N = (1 << BQ_GW) + 1;

  input logic clk;
  input logic rst_n;
  input logic seq_advance;
  input logic seq_valid_s1;
  input logic [BQ_SLOT_W-1:0] seq_slot_s1;
  input logic bank_g1;
  input logic bank_hist_clear;
  input logic [BDATA-1:0] chain_x;
  input logic [BDATA-1:0] eng_y_s6;
  input logic eng_final_s6;
  input logic eng_sat;
  input logic eng_fwd;
  input logic eng_load_s2;
  input logic eng_load_s3;
  input logic eng_load_s4;
  input logic eng_load_s5;
  input logic eng_result_s5;
  input logic eng_xin_we;
  input logic eng_y_we;
  input logic [BQ_GW-1:0] eng_sec_s6;
  input logic [BDATA-1:0] eng_xin1;
  input logic [BDATA-1:0] eng_xin2;
  input logic [BDATA-1:0] eng_x_s2;
  input logic [BCOEFF-1:0] eng_b_s2;
  input logic eng_fwd_s2;
  input logic [BDATA-1:0] eng_mx_s2;
  input logic [BQ_PROD_W-1:0] eng_prod_s4;
  input logic [BQ_ACC_W-1:0] eng_acc_s5;
  input logic [BQ_SHW-1:0] eng_shift_s5;
  input logic eng_valid_s2;
  input logic eng_valid_s3;
  input logic eng_valid_s4;
  input logic eng_valid_s5;
  input logic eng_wb_s6;
  input logic eng_sat_s6;
  input logic [HIST_N*BDATA-1:0] eng_hist1;
  input logic [HIST_N*BDATA-1:0] eng_hist2;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // Full product of the operands at the multiplier input, carried one stage by the checker.
  wire signed [BQ_PROD_W-1:0] chk_product = $signed(eng_mx_s2) * $signed(eng_b_s2);
  logic [BQ_PROD_W-1:0] chk_product_s3;

  always_ff @(posedge clk) begin
    if (eng_load_s3) begin
      chk_product_s3 <= chk_product;
    end
  end

  // Expected section output: the arithmetic shift of the accumulator, saturated to BDATA.
  wire signed [BQ_ACC_W-1:0] chk_shifted = $signed(eng_acc_s5) >>> eng_shift_s5;
  localparam logic signed [BQ_ACC_W-1:0] Y_MAX = (BQ_ACC_W'(1) <<< (BDATA - 1)) - 1;
  localparam logic signed [BQ_ACC_W-1:0] Y_MIN = -(BQ_ACC_W'(1) <<< (BDATA - 1));
  wire signed [BQ_ACC_W-1:0] chk_y_wide = (chk_shifted > Y_MAX) ? Y_MAX :
      ((chk_shifted < Y_MIN) ? Y_MIN : chk_shifted);
  wire [BDATA-1:0] chk_y = chk_y_wide[BDATA-1:0];
  wire [BQ_ACC_W-BDATA-1:0] unused_chk_y_sign = chk_y_wide[BQ_ACC_W-1:BDATA];
  wire chk_sat = (chk_shifted > Y_MAX) || (chk_shifted < Y_MIN);

  a_valid_hold :
  assert property (!seq_advance |=> $stable(
      {eng_valid_s2, eng_valid_s3, eng_valid_s4, eng_valid_s5}
  ))
  else $error("bq_engine: the pipeline moved while advance was low");

  a_operand_hold :
  assert property (!(eng_load_s2 && !eng_fwd) |=> $stable(eng_x_s2))
  else $error("bq_engine: data operand changed without a load");

  a_coeff_hold :
  assert property (!eng_load_s2 |=> $stable(eng_b_s2))
  else $error("bq_engine: coefficient operand changed without a load");

  a_product_hold :
  assert property (!eng_load_s4 |=> $stable(eng_prod_s4))
  else $error("bq_engine: product changed without a load");

  a_product_value :
  assert property (eng_load_s4 |=> eng_prod_s4 == $past(chk_product_s3))
  else $error("bq_engine: the two-stage product is not the product of the operands");

  a_acc_hold :
  assert property (!eng_load_s5 |=> $stable(eng_acc_s5))
  else $error("bq_engine: accumulator changed without a load");

  a_y_hold :
  assert property (!(seq_advance && eng_result_s5) |=> $stable(eng_y_s6))
  else $error("bq_engine: section output changed without a result");

  a_y_value :
  assert property (seq_advance && eng_result_s5 |=> eng_y_s6 == $past(chk_y))
  else $error("bq_engine: section output is not the shifted, saturated accumulator");

  a_sat_flag :
  assert property (seq_advance && eng_result_s5 |=> eng_sat_s6 == $past(chk_sat))
  else $error("bq_engine: saturation flag does not match the section output");

  a_sat_event :
  assert property (eng_sat == (eng_sat_s6 && seq_advance))
  else $error("bq_engine: saturation event is not one cycle per saturating result");

  a_hist_input :
  assert property (eng_hist1[0+:BDATA] == eng_xin1 && eng_hist2[0+:BDATA] == eng_xin2)
  else $error("bq_engine: history entry 0 is not the input history");

  // Section history: column 1 newest. Entry k >= 1 belongs to section k-1 of the group. The
  // properties index module-level vectors with the generate index only.
  logic [HIST_N-1:1] chk_write;
  always_comb begin
    for (int k = 1; k < HIST_N; k++) begin
      chk_write[k] = eng_y_we && (int'(eng_sec_s6) == k - 1);
    end
  end

  genvar hist_idx;
  generate
    for (hist_idx = 1; hist_idx < HIST_N; hist_idx = hist_idx + 1) begin : g_hist
      a_hist_hold :
      assert property (!chk_write[hist_idx] && !bank_hist_clear |=> $stable(
          eng_hist1[hist_idx*BDATA+:BDATA]
      ) && $stable(
          eng_hist2[hist_idx*BDATA+:BDATA]
      ))
      else $error("bq_engine: history of section %0d changed without its write", hist_idx - 1);

      a_hist_write :
      assert property (chk_write[hist_idx] && !bank_hist_clear |=>
                       eng_hist1[hist_idx*BDATA+:BDATA] == $past(
          eng_y_s6
      ) && eng_hist2[hist_idx*BDATA+:BDATA] == $past(
          eng_hist1[hist_idx*BDATA+:BDATA]
      ))
      else $error("bq_engine: history of section %0d did not shift in the output", hist_idx - 1);

      a_hist_clear :
      assert property (bank_hist_clear |=> eng_hist1[hist_idx*BDATA+:BDATA] == '0 &&
                       eng_hist2[hist_idx*BDATA+:BDATA] == '0)
      else $error("bq_engine: history of section %0d not cleared", hist_idx - 1);
    end
  endgenerate

  a_xin_hold :
  assert property (!eng_xin_we && !bank_hist_clear |=> $stable({eng_xin1, eng_xin2}))
  else $error("bq_engine: input history changed without its write or a clear");

  a_xin_clear :
  assert property (bank_hist_clear |=> eng_xin1 == '0 && eng_xin2 == '0)
  else $error("bq_engine: input history not cleared");

  a_y_we :
  assert property (eng_y_we |-> seq_advance && eng_wb_s6)
  else $error("bq_engine: history written without a b0 result leaving s6");

  a_fwd_only_g1_a1 :
  assert property (eng_fwd |-> bank_g1 && seq_slot_s1 == BQ_SLOT_A1)
  else $error("bq_engine: forward path used outside an a1 slot with G = 1");

  a_fwd_operand :
  assert property (eng_fwd_s2 |-> eng_mx_s2 == eng_y_s6)
  else $error("bq_engine: forwarded a1 slot does not multiply the section output");

  a_final_result :
  assert property (eng_final_s6 |-> $past(eng_result_s5 && seq_advance) || !$past(seq_advance))
  else $error("bq_engine: final flag without a section result");

  c_forward :
  cover property (eng_fwd && seq_valid_s1);

  c_sat :
  cover property (eng_sat);

  c_clear :
  cover property (bank_hist_clear);

  c_chain_in :
  cover property (eng_xin_we && chain_x != '0);

  c_stalled_result :
  cover property (eng_valid_s5 && !seq_advance);

  c_history_write_section :
  cover property (eng_y_we && eng_sec_s6 != '0);

endmodule

bind bq_engine bq_engine_chk #(
    .NSEC  (NSEC),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BDATA (BDATA),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_bq_engine_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_advance    (seq_advance),
    .seq_valid_s1   (seq_valid_s1),
    .seq_slot_s1    (seq_slot_s1),
    .bank_g1        (bank_g1),
    .bank_hist_clear(bank_hist_clear),
    .chain_x        (chain_x),
    .eng_y_s6       (eng_y_s6),
    .eng_final_s6   (eng_final_s6),
    .eng_sat        (eng_sat),
    .eng_fwd        (eng_fwd),
    .eng_load_s2    (eng_load_s2),
    .eng_load_s3    (eng_load_s3),
    .eng_load_s4    (eng_load_s4),
    .eng_load_s5    (eng_load_s5),
    .eng_result_s5  (eng_result_s5),
    .eng_xin_we     (eng_xin_we),
    .eng_y_we       (eng_y_we),
    .eng_sec_s6     (eng_sec_s6),
    .eng_xin1       (eng_xin1),
    .eng_xin2       (eng_xin2),
    .eng_x_s2       (eng_x_s2),
    .eng_b_s2       (eng_b_s2),
    .eng_fwd_s2     (eng_fwd_s2),
    .eng_mx_s2      (eng_mx_s2),
    .eng_prod_s4    (eng_prod_s4),
    .eng_acc_s5     (eng_acc_s5),
    .eng_shift_s5   (eng_shift_s5),
    .eng_valid_s2   (eng_valid_s2),
    .eng_valid_s3   (eng_valid_s3),
    .eng_valid_s4   (eng_valid_s4),
    .eng_valid_s5   (eng_valid_s5),
    .eng_wb_s6      (eng_wb_s6),
    .eng_sat_s6     (eng_sat_s6),
    .eng_hist1      (eng_hist1),
    .eng_hist2      (eng_hist2)
);

`default_nettype wire
