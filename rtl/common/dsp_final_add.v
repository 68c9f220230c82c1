// Final adder of a folded filter: a pipelined adder tree over NIN sums (any NIN from 1 to 64),
// then the round-half-up shift by the output's Qout, the saturation to BOUT bits and a flag that
// the result was clamped. Each of the T = ceil(log4 NIN) tree stages sums groups of up to four
// values as two levels of two-input adds. Valid bits reset; data registers load only with valid
// data.
module dsp_final_add #(
    parameter NIN  = 4,   // sums added
    parameter BACC = 24,  // sum (accumulator) width, signed
    parameter BOUT = 12   // output sample width, signed
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      advance,
    input  wire                      sum_valid,
    input  wire [  $clog2(BACC)-1:0] sum_qout,
    input  wire [      NIN*BACC-1:0] sums,
    output reg                       res_valid,
    output reg  [8*((BOUT+7)/8)-1:0] res_data,
    output reg                       res_sat
);

  localparam FA_QW = $clog2(BACC);  // Qout width
  localparam FA_MW = 8 * ((BOUT + 7) / 8);  // result width, whole bytes
  localparam FA_GROUP = 4;  // values summed per tree stage (two adder levels)
  // Tree stages: each divides the number of values by four, rounding up.
  localparam FA_TREE_ST = (NIN <= 1) ? 0 : ((NIN <= 4) ? 1 : ((NIN <= 16) ? 2 : 3));
  localparam FA_RND_W = BACC + 1;  // rounding add width: cannot wrap
  localparam [BOUT-1:0] FA_SAT_MAX = {1'b0, {(BOUT - 1) {1'b1}}};  // 2^(BOUT-1) - 1
  localparam [BOUT-1:0] FA_SAT_MIN = {1'b1, {(BOUT - 1) {1'b0}}};  // -2^(BOUT-1)
  localparam [FA_RND_W-1:0] FA_RND_ONE = {{(FA_RND_W - 1) {1'b0}}, 1'b1};

  // ---------------------------------------------------------------------------
  // Elaboration checks: an illegal set instantiates a module that does not
  // exist, named after the broken rule.
  // ---------------------------------------------------------------------------
  generate
    if (NIN < 1 || NIN > 64) begin : g_chk_nin
      dsp_illegal_nin_out_of_range u_dsp_illegal_nin_out_of_range ();
    end
    if (BOUT < 2 || BOUT > BACC) begin : g_chk_bout
      dsp_illegal_bout_out_of_range u_dsp_illegal_bout_out_of_range ();
    end
  endgenerate

  // Sum, Qout and valid presented to the round stage by the last tree stage (or by the
  // input directly when there is a single sum).
  wire [BACC-1:0] fa_pre_sum;
  wire [FA_QW-1:0] fa_pre_qout;
  wire fa_pre_valid;

  // ---------------------------------------------------------------------------
  // Adder tree. Sums and partial sums are two's complement of the same width,
  // so the adds need no extension: the block's commit check bounds every
  // partial sum (a sum over a subset of the taps) inside BACC bits.
  // ---------------------------------------------------------------------------
  generate
    if (FA_TREE_ST == 0) begin : g_tree_none
      // One sum: it goes straight to the round stage.
      assign fa_pre_sum   = sums;
      assign fa_pre_qout  = sum_qout;
      assign fa_pre_valid = sum_valid;
    end else begin : g_tree
      // Stage t (1..T) takes the ceil(NIN/4^(t-1)) values of the stage before (the NIN
      // inputs for t = 1) in consecutive groups of up to four, one partial sum a group.
      genvar st_idx;
      genvar grp_idx;
      for (st_idx = 1; st_idx <= FA_TREE_ST; st_idx = st_idx + 1) begin : g_stage
        localparam ST_DIV = 1 << (2 * (st_idx - 1));
        localparam ST_IN = (NIN + ST_DIV - 1) / ST_DIV;  // values into this stage
        localparam ST_OUT = (ST_IN + FA_GROUP - 1) / FA_GROUP;  // partial sums out of it
        wire [ ST_IN*BACC-1:0] fa_in;
        wire [      FA_QW-1:0] fa_qout_in;
        wire                   fa_valid_in;
        wire [ST_OUT*BACC-1:0] fa_sum_t_next;
        reg  [ST_OUT*BACC-1:0] fa_sum_t;
        reg  [      FA_QW-1:0] fa_qout_t;
        reg                    fa_valid_t;

        if (st_idx == 1) begin : g_from_sums
          assign fa_in       = sums;
          assign fa_qout_in  = sum_qout;
          assign fa_valid_in = sum_valid;
        end else begin : g_from_stage
          assign fa_in       = g_stage[st_idx-1].fa_sum_t;
          assign fa_qout_in  = g_stage[st_idx-1].fa_qout_t;
          assign fa_valid_in = g_stage[st_idx-1].fa_valid_t;
        end

        for (grp_idx = 0; grp_idx < ST_OUT; grp_idx = grp_idx + 1) begin : g_grp
          // Values in this group: four, except possibly the last group.
          localparam GRP_BASE = grp_idx * FA_GROUP;
          localparam GRP_CNT = (ST_IN - GRP_BASE < FA_GROUP) ? (ST_IN - GRP_BASE) : FA_GROUP;
          // Two adder levels: the two pairs side by side, then their sum.
          if (GRP_CNT == 4) begin : g_add4
            wire [BACC-1:0] fa_pair_lo;
            wire [BACC-1:0] fa_pair_hi;
            assign fa_pair_lo = fa_in[GRP_BASE*BACC+:BACC] + fa_in[(GRP_BASE+1)*BACC+:BACC];
            assign fa_pair_hi = fa_in[(GRP_BASE+2)*BACC+:BACC] + fa_in[(GRP_BASE+3)*BACC+:BACC];
            assign fa_sum_t_next[grp_idx*BACC+:BACC] = fa_pair_lo + fa_pair_hi;
          end else if (GRP_CNT == 3) begin : g_add3
            wire [BACC-1:0] fa_pair_lo;
            assign fa_pair_lo = fa_in[GRP_BASE*BACC+:BACC] + fa_in[(GRP_BASE+1)*BACC+:BACC];
            assign fa_sum_t_next[grp_idx*BACC+:BACC] = fa_pair_lo + fa_in[(GRP_BASE+2)*BACC+:BACC];
          end else if (GRP_CNT == 2) begin : g_add2
            assign fa_sum_t_next[grp_idx*BACC+:BACC] = fa_in[GRP_BASE*BACC+:BACC]
                                                     + fa_in[(GRP_BASE+1)*BACC+:BACC];
          end else begin : g_add1
            assign fa_sum_t_next[grp_idx*BACC+:BACC] = fa_in[GRP_BASE*BACC+:BACC];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            fa_valid_t <= 1'b0;
          end else if (advance) begin
            fa_valid_t <= fa_valid_in;
          end
        end

        always @(posedge clk) begin
          if (advance && fa_valid_in) begin
            fa_sum_t  <= fa_sum_t_next;
            fa_qout_t <= fa_qout_in;
          end
        end
      end

      // The last stage holds one value: the complete sum.
      assign fa_pre_sum   = g_stage[FA_TREE_ST].fa_sum_t;
      assign fa_pre_qout  = g_stage[FA_TREE_ST].fa_qout_t;
      assign fa_pre_valid = g_stage[FA_TREE_ST].fa_valid_t;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Round stage: (sum + 2^(Qout-1)) >>> Qout in BACC+1 bits, which is round half
  // up; the half-LSB constant (2^Qout) >> 1 is zero for Qout = 0, so the same
  // path gives the plain sum there. One add, one barrel shift, one range compare.
  // ---------------------------------------------------------------------------
  wire signed [FA_RND_W-1:0] fa_sum_ext_rnd;
  wire signed [FA_RND_W-1:0] fa_half_rnd;
  wire signed [FA_RND_W-1:0] fa_biased_rnd;
  wire signed [FA_RND_W-1:0] fa_shifted_rnd;
  wire fa_in_range_rnd;
  wire [BOUT-1:0] fa_sat_rnd;
  wire [FA_MW-1:0] fa_res_data_next;

  assign fa_sum_ext_rnd = {fa_pre_sum[BACC-1], fa_pre_sum};
  assign fa_half_rnd = (FA_RND_ONE << fa_pre_qout) >> 1;
  assign fa_biased_rnd = fa_sum_ext_rnd + fa_half_rnd;
  assign fa_shifted_rnd = fa_biased_rnd >>> fa_pre_qout;

  // The value fits in BOUT signed bits when every bit above the BOUT-bit sign bit
  // repeats it; otherwise clamp towards the sign of the full value.
  assign fa_in_range_rnd = (&fa_shifted_rnd[FA_RND_W-1:BOUT-1]) |
                           ~(|fa_shifted_rnd[FA_RND_W-1:BOUT-1]);
  assign fa_sat_rnd = fa_in_range_rnd ? fa_shifted_rnd[BOUT-1:0] :
                      (fa_shifted_rnd[FA_RND_W-1] ? FA_SAT_MIN : FA_SAT_MAX);

  generate
    if (FA_MW > BOUT) begin : g_res_ext
      assign fa_res_data_next = {{(FA_MW - BOUT) {fa_sat_rnd[BOUT-1]}}, fa_sat_rnd};
    end else begin : g_res_same
      assign fa_res_data_next = fa_sat_rnd;
    end
  endgenerate

  // The result register is the round stage's output: its valid follows the stage
  // before on every advance; the data and the clamp flag load only with a valid sum.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else if (advance) begin
      res_valid <= fa_pre_valid;
    end
  end

  always @(posedge clk) begin
    if (advance && fa_pre_valid) begin
      res_data <= fa_res_data_next;
      res_sat  <= !fa_in_range_rnd;
    end
  end

endmodule
