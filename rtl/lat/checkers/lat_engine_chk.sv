// Checker of lat_engine: operand select, the g(n-1) state (a shadow copy written on every issue
// and compared with every read), the products and results against the contract's arithmetic
// computed here in 64-bit integers, the saturation pulse, and every register holding without
// its enable.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module lat_engine_chk #(
    parameter int M       = 8,
    parameter int BIN     = 16,
    parameter int BK      = 16,
    parameter int GUARD   = 3,
    parameter int BOUT    = 16,
    parameter int E       = 1,
    parameter int ENG_IDX = 0
) (
    clk,
    rst_n,
    seq_mul_en_s0,
    seq_stage_s0,
    bank_k_s0,
    up_f,
    up_g,
    seq_add_en_s1,
    eng_f_s2,
    eng_g_s2,
    eng_sat_s2,
    eng_f_op_s0,
    eng_g_op_s0,
    eng_d_op_s0,
    eng_fq_s1,
    eng_fr_s1,
    eng_gq_s1,
    eng_gr_s1,
    eng_f_s1,
    eng_d_s1
);

  `include "lat_params.vh"

  input logic clk;
  input logic rst_n;
  input logic seq_mul_en_s0;
  input logic [LAT_JW-1:0] seq_stage_s0;
  input logic [BK-1:0] bank_k_s0;
  input logic [LAT_W-1:0] up_f;
  input logic [LAT_W-1:0] up_g;
  input logic seq_add_en_s1;
  input logic [LAT_W-1:0] eng_f_s2;
  input logic [LAT_W-1:0] eng_g_s2;
  input logic eng_sat_s2;
  input logic [LAT_W-1:0] eng_f_op_s0;
  input logic [LAT_W-1:0] eng_g_op_s0;
  input logic [LAT_W-1:0] eng_d_op_s0;
  input logic [LAT_Q_W-1:0] eng_fq_s1;
  input logic eng_fr_s1;
  input logic [LAT_Q_W-1:0] eng_gq_s1;
  input logic eng_gr_s1;
  input logic [LAT_W-1:0] eng_f_s1;
  input logic [LAT_W-1:0] eng_d_s1;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int STAGES = (ENG_IDX == LAT_EU - 1) ? LAT_R : LAT_S;
  localparam longint W_MAX = (64'sd1 <<< (LAT_W - 1)) - 1;
  localparam longint W_MIN = -(64'sd1 <<< (LAT_W - 1));

  function automatic longint rnd(input longint prod);
    return (prod + (64'sd1 <<< (BK - 2))) >>> (BK - 1);
  endfunction

  function automatic longint sat_w(input longint value);
    if (value > W_MAX) return W_MAX;
    if (value < W_MIN) return W_MIN;
    return value;
  endfunction

  wire signed [63:0] k = 64'($signed(bank_k_s0));
  wire signed [63:0] f_op = 64'($signed(eng_f_op_s0));
  wire signed [63:0] d_op = 64'($signed(eng_d_op_s0));
  wire signed [63:0] f_sum = f_op + rnd(k * d_op);
  wire signed [63:0] g_sum = rnd(k * f_op) + d_op;
  wire exp_ovf = (sat_w(f_sum) != f_sum) || (sat_w(g_sum) != g_sum);

  // Reference results of the issue in the multiply stage, and the shadow state.
  logic [LAT_W-1:0] chk_f_s1;
  logic [LAT_W-1:0] chk_g_s1;
  logic chk_ovf_s1;
  logic [LAT_W-1:0] chk_state[STAGES];

  always_ff @(posedge clk) begin
    if (seq_mul_en_s0) begin
      chk_f_s1   <= LAT_W'(sat_w(f_sum));
      chk_g_s1   <= LAT_W'(sat_w(g_sum));
      chk_ovf_s1 <= exp_ovf;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < STAGES; i++) chk_state[i] <= '0;
    end else if (seq_mul_en_s0 && int'(seq_stage_s0) < STAGES) begin
      chk_state[int'(seq_stage_s0)] <= eng_g_op_s0;
    end
  end

  a_stage_in_range :
  assert property (seq_mul_en_s0 |-> int'(seq_stage_s0) < STAGES)
  else $error("lat_engine: issue of a stage past the group");

  a_operands_first :
  assert property (seq_mul_en_s0 && seq_stage_s0 == '0 |-> eng_f_op_s0 == up_f &&
      eng_g_op_s0 == up_g)
  else $error("lat_engine: stage 0 of the group does not take f and g from upstream");

  a_operands_own :
  assert property (seq_mul_en_s0 && seq_stage_s0 != '0 |-> eng_f_op_s0 == eng_f_s2 &&
      eng_g_op_s0 == eng_g_s2)
  else $error("lat_engine: a later stage does not take the engine's own results");

  a_state_read :
  assert property (seq_mul_en_s0 |-> eng_d_op_s0 == chk_state[int'(seq_stage_s0)])
  else $error("lat_engine: state read is not the g written by the last issue of the stage");

  a_products :
  assert property (seq_mul_en_s0 |=> {eng_fq_s1, eng_fr_s1} == $past(
      (LAT_Q_W + 1)'((k * d_op) >>> (BK - 2))
  ) && {eng_gq_s1, eng_gr_s1} == $past(
      (LAT_Q_W + 1)'((k * f_op) >>> (BK - 2))
  ) && eng_f_s1 == $past(
      eng_f_op_s0
  ) && eng_d_s1 == $past(
      eng_d_op_s0
  ))
  else $error("lat_engine: product or operand registers wrong");

  a_mul_hold :
  assert property (!seq_mul_en_s0 |=> $stable(
      eng_fq_s1
  ) && $stable(
      eng_gq_s1
  ) && $stable(
      eng_fr_s1
  ) && $stable(
      eng_gr_s1
  ) && $stable(
      eng_f_s1
  ) && $stable(
      eng_d_s1
  ))
  else $error("lat_engine: multiply-stage registers changed without an issue");

  a_results :
  assert property (seq_add_en_s1 |=> eng_f_s2 == $past(chk_f_s1) && eng_g_s2 == $past(chk_g_s1))
  else $error("lat_engine: stage result differs from sat_W(f + rnd(k g)), sat_W(rnd(k f) + g)");

  a_results_hold :
  assert property (!seq_add_en_s1 |=> $stable(eng_f_s2) && $stable(eng_g_s2))
  else $error("lat_engine: results changed without an add");

  a_sat_pulse :
  assert property (eng_sat_s2 == $past(seq_add_en_s1 && chk_ovf_s1))
  else $error("lat_engine: saturation pulse differs from the reference");

  c_sat :
  cover property (eng_sat_s2);

  c_first_stage :
  cover property (seq_mul_en_s0 && seq_stage_s0 == '0);

  c_last_stage :
  cover property (seq_mul_en_s0 && int'(seq_stage_s0) == STAGES - 1);

endmodule

bind lat_engine lat_engine_chk #(
    .M      (M),
    .BIN    (BIN),
    .BK     (BK),
    .GUARD  (GUARD),
    .BOUT   (BOUT),
    .E      (E),
    .ENG_IDX(ENG_IDX)
) u_lat_engine_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_mul_en_s0(seq_mul_en_s0),
    .seq_stage_s0 (seq_stage_s0),
    .bank_k_s0    (bank_k_s0),
    .up_f         (up_f),
    .up_g         (up_g),
    .seq_add_en_s1(seq_add_en_s1),
    .eng_f_s2     (eng_f_s2),
    .eng_g_s2     (eng_g_s2),
    .eng_sat_s2   (eng_sat_s2),
    .eng_f_op_s0  (eng_f_op_s0),
    .eng_g_op_s0  (eng_g_op_s0),
    .eng_d_op_s0  (eng_d_op_s0),
    .eng_fq_s1    (eng_fq_s1),
    .eng_fr_s1    (eng_fr_s1),
    .eng_gq_s1    (eng_gq_s1),
    .eng_gr_s1    (eng_gr_s1),
    .eng_f_s1     (eng_f_s1),
    .eng_d_s1     (eng_d_s1)
);

`default_nettype wire
