// One stage engine of the lattice FIR: computes one lattice stage per cycle for the stage
// group it owns. Issue and multiply stage: operand select, the g(n-1) state read by the
// registered stage index, and two W x BK products sharing k. Add stage: each rounded product
// added with a carry-in round bit, both sums saturated to W bits. Holds the state of its stages.
module lat_engine (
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
    eng_sat_s2
);

  parameter M = 8;  // lattice stages
  parameter BIN = 16;  // input sample width, signed
  parameter BK = 16;  // reflection coefficient width, signed
  parameter GUARD = 3;  // integer headroom bits of the internal word
  parameter BOUT = 16;  // output sample width, signed
  parameter E = 1;  // stage engines
  parameter ENG_IDX = 0;  // index of this engine, 0..EU-1

  `include "lat_params.vh"

  input wire clk;
  input wire rst_n;
  // issue: load enable (advance and a valid issue), stage index within the group, its k
  input wire seq_mul_en_s0;
  input wire [LAT_JW-1:0] seq_stage_s0;
  input wire [BK-1:0] bank_k_s0;
  // f and g of the previous stage for a sample entering this engine
  input wire [LAT_W-1:0] up_f;
  input wire [LAT_W-1:0] up_g;
  // add: load enable (advance and a valid multiply stage)
  input wire seq_add_en_s1;
  // stage results and the saturation pulse
  output reg [LAT_W-1:0] eng_f_s2;
  output reg [LAT_W-1:0] eng_g_s2;
  output reg eng_sat_s2;

  localparam ENG_STAGES = (ENG_IDX == LAT_EU - 1) ? LAT_R : LAT_S;
  localparam [LAT_JW-1:0] ENG_STAGE_FIRST = 0;

  // ---------------------------------------------------------------------------
  // Issue. Stage 0 of the group takes f and g from upstream; a later stage
  // takes this engine's own results, which the issue two cycles earlier left
  // in the result registers. The state read and the write of g(n) into the
  // same word happen on this issue.
  // ---------------------------------------------------------------------------
  wire eng_first_s0 = (seq_stage_s0 == ENG_STAGE_FIRST);
  wire [LAT_W-1:0] eng_f_op_s0 = eng_first_s0 ? up_f : eng_f_s2;
  wire [LAT_W-1:0] eng_g_op_s0 = eng_first_s0 ? up_g : eng_g_s2;

  // State words g_(m-1)(n-1) of the group's stages; index values past the group read zero.
  wire [LAT_W-1:0] eng_state_cand[0:LAT_JN-1];

  genvar stage_idx;
  generate
    for (stage_idx = 0; stage_idx < LAT_JN; stage_idx = stage_idx + 1) begin : g_state
      if (stage_idx < ENG_STAGES) begin : g_word
        reg [LAT_W-1:0] eng_state;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            eng_state <= {LAT_W{1'b0}};
          end else if (seq_mul_en_s0 && (seq_stage_s0 == stage_idx)) begin
            eng_state <= eng_g_op_s0;
          end
        end
        assign eng_state_cand[stage_idx] = eng_state;
      end else begin : g_none
        assign eng_state_cand[stage_idx] = {LAT_W{1'b0}};
      end
    end
  endgenerate

  wire [LAT_W-1:0] eng_d_op_s0 = eng_state_cand[seq_stage_s0];

  // ---------------------------------------------------------------------------
  // Multiply: two exact signed products of W + BK bits. Only the top W+1 bits
  // (the product shifted right by BK-1) and the first dropped bit, the round
  // bit, are kept: rnd(p) = (p >>> (BK-1)) + p[BK-2].
  // ---------------------------------------------------------------------------
  wire signed [LAT_PROD_W-1:0] eng_kd_prod_s0 = $signed(bank_k_s0) * $signed(eng_d_op_s0);
  wire signed [LAT_PROD_W-1:0] eng_kf_prod_s0 = $signed(bank_k_s0) * $signed(eng_f_op_s0);

  reg [LAT_Q_W-1:0] eng_fq_s1;  // k * g(n-1) for f, rounded down
  reg eng_fr_s1;  // its round bit
  reg [LAT_Q_W-1:0] eng_gq_s1;  // k * f for g, rounded down
  reg eng_gr_s1;  // its round bit
  reg [LAT_W-1:0] eng_f_s1;  // f operand
  reg [LAT_W-1:0] eng_d_s1;  // g(n-1) operand

  always @(posedge clk) begin
    if (seq_mul_en_s0) begin
      eng_fq_s1 <= eng_kd_prod_s0[LAT_PROD_W-1:BK-1];
      eng_fr_s1 <= eng_kd_prod_s0[BK-2];
      eng_gq_s1 <= eng_kf_prod_s0[LAT_PROD_W-1:BK-1];
      eng_gr_s1 <= eng_kf_prod_s0[BK-2];
      eng_f_s1  <= eng_f_op_s0;
      eng_d_s1  <= eng_d_op_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // Add: one W+1-bit carry chain per output (word + rounded product + round
  // bit); the sum is exact in W+1 bits and saturates to W when its top two
  // bits differ.
  // ---------------------------------------------------------------------------
  localparam [LAT_W-1:0] ENG_MAX = {1'b0, {(LAT_W - 1) {1'b1}}};
  localparam [LAT_W-1:0] ENG_MIN = {1'b1, {(LAT_W - 1) {1'b0}}};

  wire [LAT_Q_W-1:0] eng_f_sum_s1 = {eng_f_s1[LAT_W-1], eng_f_s1} + eng_fq_s1 +
      {{LAT_W{1'b0}}, eng_fr_s1};
  wire [LAT_Q_W-1:0] eng_g_sum_s1 = {eng_d_s1[LAT_W-1], eng_d_s1} + eng_gq_s1 +
      {{LAT_W{1'b0}}, eng_gr_s1};
  wire eng_f_ovf_s1 = (eng_f_sum_s1[LAT_W] != eng_f_sum_s1[LAT_W-1]);
  wire eng_g_ovf_s1 = (eng_g_sum_s1[LAT_W] != eng_g_sum_s1[LAT_W-1]);
  wire [LAT_W-1:0] eng_f_sat_s1 = eng_f_ovf_s1 ? (eng_f_sum_s1[LAT_W] ? ENG_MIN : ENG_MAX) :
      eng_f_sum_s1[LAT_W-1:0];
  wire [LAT_W-1:0] eng_g_sat_s1 = eng_g_ovf_s1 ? (eng_g_sum_s1[LAT_W] ? ENG_MIN : ENG_MAX) :
      eng_g_sum_s1[LAT_W-1:0];

  always @(posedge clk) begin
    if (seq_add_en_s1) begin
      eng_f_s2 <= eng_f_sat_s1;
      eng_g_s2 <= eng_g_sat_s1;
    end
  end

  // Saturation pulse for the sticky SAT bit: one cycle per saturating add.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sat_s2 <= 1'b0;
    end else begin
      eng_sat_s2 <= seq_add_en_s1 && (eng_f_ovf_s1 || eng_g_ovf_s1);
    end
  end

endmodule
