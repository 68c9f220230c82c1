// Final adder of the folded FIR core: a pipelined adder tree over the L lane sums (any L,
// not only powers of two), then the round-half-up shift by the output's Qout and the
// saturation to BOUT bits. Each tree stage sums groups of up to four values as two levels
// of two-input adds. Valid bits reset; data registers load only with valid data.
module fir_final_add #(
    parameter N      = 32,  // taps
    parameter BIN    = 8,   // input sample width, signed
    parameter BCOEFF = 12,  // tap width, signed
    parameter BACC   = 24,  // accumulator width
    parameter BOUT   = 12,  // output sample width, signed
    parameter L      = 4    // MAC lanes
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      ctl_advance,
    input  wire                      ctl_sum_valid_s4,
    input  wire [  $clog2(BACC)-1:0] ctl_sum_qout_s4,
    input  wire [        L*BACC-1:0] lane_acc_s4,
    output reg                       fa_res_valid,
    output reg  [8*((BOUT+7)/8)-1:0] fa_res_data
);

  `include "fir_params.vh"

  localparam FA_GROUP = 4;  // values summed per tree stage (two adder levels)
  localparam FA_S5_GROUPS = (L + FA_GROUP - 1) / FA_GROUP;  // partial sums after stage 5
  localparam FA_RND_W = BACC + 1;  // rounding add width: cannot wrap
  localparam [BOUT-1:0] FA_SAT_MAX = {1'b0, {(BOUT - 1) {1'b1}}};  // 2^(BOUT-1) - 1
  localparam [BOUT-1:0] FA_SAT_MIN = {1'b1, {(BOUT - 1) {1'b0}}};  // -2^(BOUT-1)
  localparam [FA_RND_W-1:0] FA_RND_ONE = {{(FA_RND_W - 1) {1'b0}}, 1'b1};

  // Sum, Qout and valid presented to the round stage by the last tree stage (or by the
  // lanes directly when there is a single lane).
  wire [BACC-1:0] fa_pre_sum;
  wire [FIR_QW-1:0] fa_pre_qout;
  wire fa_pre_valid;

  // ---------------------------------------------------------------------------
  // Adder tree. Lane sums and partial sums are two's complement of the same
  // width, so the adds need no extension: the commit check bounds every partial
  // sum (a sum over a subset of the taps) inside BACC bits.
  // ---------------------------------------------------------------------------
  generate
    if (FIR_TREE_ST == 0) begin : g_tree_none
      // One lane: its sum goes straight to the round stage.
      assign fa_pre_sum   = lane_acc_s4;
      assign fa_pre_qout  = ctl_sum_qout_s4;
      assign fa_pre_valid = ctl_sum_valid_s4;
    end else begin : g_tree
      // Stage 5: the L lane sums in groups of up to four, one partial sum a group.
      wire [FA_S5_GROUPS*BACC-1:0] fa_sum_s5_next;
      reg  [FA_S5_GROUPS*BACC-1:0] fa_sum_s5;
      reg  [           FIR_QW-1:0] fa_qout_s5;
      reg                          fa_valid_s5;

      genvar grp_idx;
      for (grp_idx = 0; grp_idx < FA_S5_GROUPS; grp_idx = grp_idx + 1) begin : g_s5_grp
        // Lanes in this group: four, except possibly the last group.
        localparam GRP_BASE = grp_idx * FA_GROUP;
        localparam GRP_CNT = (L - GRP_BASE < FA_GROUP) ? (L - GRP_BASE) : FA_GROUP;
        // Two adder levels: the two pairs side by side, then their sum.
        if (GRP_CNT == 4) begin : g_add4
          wire [BACC-1:0] fa_pair_lo_s4;
          wire [BACC-1:0] fa_pair_hi_s4;
          assign fa_pair_lo_s4 = lane_acc_s4[GRP_BASE*BACC+:BACC]
                               + lane_acc_s4[(GRP_BASE+1)*BACC+:BACC];
          assign fa_pair_hi_s4 = lane_acc_s4[(GRP_BASE+2)*BACC+:BACC]
                               + lane_acc_s4[(GRP_BASE+3)*BACC+:BACC];
          assign fa_sum_s5_next[grp_idx*BACC+:BACC] = fa_pair_lo_s4 + fa_pair_hi_s4;
        end else if (GRP_CNT == 3) begin : g_add3
          wire [BACC-1:0] fa_pair_lo_s4;
          assign fa_pair_lo_s4 = lane_acc_s4[GRP_BASE*BACC+:BACC]
                               + lane_acc_s4[(GRP_BASE+1)*BACC+:BACC];
          assign fa_sum_s5_next[grp_idx*BACC+:BACC] = fa_pair_lo_s4
                                                    + lane_acc_s4[(GRP_BASE+2)*BACC+:BACC];
        end else if (GRP_CNT == 2) begin : g_add2
          assign fa_sum_s5_next[grp_idx*BACC+:BACC] = lane_acc_s4[GRP_BASE*BACC+:BACC]
                                                    + lane_acc_s4[(GRP_BASE+1)*BACC+:BACC];
        end else begin : g_add1
          assign fa_sum_s5_next[grp_idx*BACC+:BACC] = lane_acc_s4[GRP_BASE*BACC+:BACC];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fa_valid_s5 <= 1'b0;
        end else if (ctl_advance) begin
          fa_valid_s5 <= ctl_sum_valid_s4;
        end
      end

      always @(posedge clk) begin
        if (ctl_advance && ctl_sum_valid_s4) begin
          fa_sum_s5  <= fa_sum_s5_next;
          fa_qout_s5 <= ctl_sum_qout_s4;
        end
      end

      if (FIR_TREE_ST == 1) begin : g_tree_one
        // Up to four lanes: one group, stage 5 holds the complete sum.
        assign fa_pre_sum   = fa_sum_s5;
        assign fa_pre_qout  = fa_qout_s5;
        assign fa_pre_valid = fa_valid_s5;
      end else begin : g_tree_two
        // Stage 6: the two to four partial sums of stage 5, as one group.
        wire [  BACC-1:0] fa_sum_s6_next;
        reg  [  BACC-1:0] fa_sum_s6;
        reg  [FIR_QW-1:0] fa_qout_s6;
        reg               fa_valid_s6;

        // Two adder levels, as in stage 5; there are at least two partial sums.
        if (FA_S5_GROUPS == 4) begin : g_add4
          wire [BACC-1:0] fa_pair_lo_s5;
          wire [BACC-1:0] fa_pair_hi_s5;
          assign fa_pair_lo_s5  = fa_sum_s5[0+:BACC] + fa_sum_s5[BACC+:BACC];
          assign fa_pair_hi_s5  = fa_sum_s5[2*BACC+:BACC] + fa_sum_s5[3*BACC+:BACC];
          assign fa_sum_s6_next = fa_pair_lo_s5 + fa_pair_hi_s5;
        end else if (FA_S5_GROUPS == 3) begin : g_add3
          wire [BACC-1:0] fa_pair_lo_s5;
          assign fa_pair_lo_s5  = fa_sum_s5[0+:BACC] + fa_sum_s5[BACC+:BACC];
          assign fa_sum_s6_next = fa_pair_lo_s5 + fa_sum_s5[2*BACC+:BACC];
        end else begin : g_add2
          assign fa_sum_s6_next = fa_sum_s5[0+:BACC] + fa_sum_s5[BACC+:BACC];
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            fa_valid_s6 <= 1'b0;
          end else if (ctl_advance) begin
            fa_valid_s6 <= fa_valid_s5;
          end
        end

        always @(posedge clk) begin
          if (ctl_advance && fa_valid_s5) begin
            fa_sum_s6  <= fa_sum_s6_next;
            fa_qout_s6 <= fa_qout_s5;
          end
        end

        assign fa_pre_sum   = fa_sum_s6;
        assign fa_pre_qout  = fa_qout_s6;
        assign fa_pre_valid = fa_valid_s6;
      end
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
  wire [FIR_MW-1:0] fa_res_data_next;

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
    if (FIR_MW > BOUT) begin : g_res_ext
      assign fa_res_data_next = {{(FIR_MW - BOUT) {fa_sat_rnd[BOUT-1]}}, fa_sat_rnd};
    end else begin : g_res_same
      assign fa_res_data_next = fa_sat_rnd;
    end
  endgenerate

  // The result register is the round stage's output: its valid follows the stage
  // before on every advance; the data loads only with a valid sum.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fa_res_valid <= 1'b0;
    end else if (ctl_advance) begin
      fa_res_valid <= fa_pre_valid;
    end
  end

  always @(posedge clk) begin
    if (ctl_advance && fa_pre_valid) begin
      fa_res_data <= fa_res_data_next;
    end
  end

endmodule
