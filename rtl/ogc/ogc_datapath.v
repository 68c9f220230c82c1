// Correction datapath of the offset and gain correction block: subtract the channel's OFFSET,
// multiply by its GAIN at full precision, round half up to the output's alignment and saturate,
// one sample per cycle in three stages. BYPASS runs the same stages with OFFSET 0 and unity
// GAIN. Every stage holds while the output buffer is full.
module ogc_datapath #(
    parameter NCH   = 4,   // interleaved channels
    parameter BIN   = 16,  // input sample width, signed
    parameter BGAIN = 18,  // gain width, signed, two integer bits
    parameter BOUT  = 16   // output sample width, signed
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     frm_admit,     // a sample enters stage 1
    input  wire [                          BIN-1:0] inbuf_x,       // the admitted sample
    input  wire [((NCH > 1) ? $clog2(NCH) : 1)-1:0] frm_chan,      // its channel
    input  wire                                     frm_last,      // its channel is NCH-1
    input  wire [                        BIN+1-1:0] bank_offset,   // active OFFSET of frm_chan
    input  wire [                        BGAIN-1:0] bank_gain,     // active GAIN of frm_chan
    input  wire                                     bank_bypass,   // active BYPASS
    input  wire                                     outbuf_ready,  // output buffer has room
    output wire                                     dp_advance,    // every stage moves on
    output reg                                      dp_valid_s3,   // result waits for the buffer
    output reg  [               8*((BOUT+7)/8)-1:0] dp_res_s3,     // result, sign-extended
    output reg                                      dp_last_s3,    // result is channel NCH-1
    output reg  [                          NCH-1:0] dp_sat_set     // channel saturates now
);

  `include "ogc_params.vh"

  localparam [BGAIN-1:0] DP_UNITY = OGC_UNITY[BGAIN-1:0];
  localparam [OGC_OW-1:0] DP_OFFSET_NONE = {OGC_OW{1'b0}};
  localparam signed [BOUT-1:0] DP_OUT_MAX = {1'b0, {(BOUT - 1) {1'b1}}};
  localparam signed [BOUT-1:0] DP_OUT_MIN = {1'b1, {(BOUT - 1) {1'b0}}};

  // The round stage's result leaves only into a buffer with room: with the buffer full and a
  // result waiting, every stage holds. A function of registers only.
  assign dp_advance = !(dp_valid_s3 && !outbuf_ready);

  // ---------------------------------------------------------------------------
  // Stage 1, subtract: the admitted sample minus its channel's OFFSET, exact in
  // BIN+2 bits. BYPASS substitutes OFFSET 0 and GAIN 1.0, which makes the later
  // stages compute exactly the pass-through with the width change.
  // ---------------------------------------------------------------------------
  reg                       dp_valid_s1;
  reg signed  [ OGC_DW-1:0] dp_diff_s1;
  reg signed  [  BGAIN-1:0] dp_gain_s1;
  reg         [OGC_CHW-1:0] dp_chan_s1;
  reg                       dp_last_s1;

  wire        [ OGC_OW-1:0] dp_offset_sel = bank_bypass ? DP_OFFSET_NONE : bank_offset;
  wire        [  BGAIN-1:0] dp_gain_sel = bank_bypass ? DP_UNITY : bank_gain;
  wire signed [ OGC_DW-1:0] dp_x_ext = {{2{inbuf_x[BIN-1]}}, inbuf_x};
  wire signed [ OGC_DW-1:0] dp_offset_ext = {dp_offset_sel[OGC_OW-1], dp_offset_sel};

  always @(posedge clk) begin
    if (frm_admit) begin
      dp_diff_s1 <= dp_x_ext - dp_offset_ext;
      dp_gain_s1 <= dp_gain_sel;
      dp_chan_s1 <= frm_chan;
      dp_last_s1 <= frm_last;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, multiply: the full product of a BIN+2-bit and a BGAIN-bit signed
  // operand fits PW bits (its magnitude stays below 3*2^(BIN+BGAIN-2)).
  // ---------------------------------------------------------------------------
  reg                       dp_valid_s2;
  reg signed  [ OGC_PW-1:0] dp_prod_s2;
  reg         [OGC_CHW-1:0] dp_chan_s2;
  reg                       dp_last_s2;

  wire                      dp_load_s2 = dp_advance && dp_valid_s1;
  wire signed [ OGC_PW-1:0] dp_prod_s1 = dp_diff_s1 * dp_gain_s1;

  always @(posedge clk) begin
    if (dp_load_s2) begin
      dp_prod_s2 <= dp_prod_s1;
      dp_chan_s2 <= dp_chan_s1;
      dp_last_s2 <= dp_last_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3, round and saturate: drop SH fraction bits with round half up (add
  // half an output LSB, arithmetic shift), or shift left exactly when SH < 0.
  // The rounded value fits BOUT+4 bits; it saturates unless its top five bits
  // agree.
  // ---------------------------------------------------------------------------
  wire dp_load_s3 = dp_advance && dp_valid_s2;
  wire [OGC_RW-1:0] dp_rnd_s2;

  generate
    if (OGC_SH > 0) begin : g_round
      localparam [OGC_PW-1:0] DP_HALF = {{(OGC_PW - 1) {1'b0}}, 1'b1} << (OGC_SH - 1);
      // The add cannot wrap: |p| + 2^(SH-1) stays below 2^(PW-1).
      wire [OGC_PW-1:0] dp_rnd_sum_s2 = dp_prod_s2 + DP_HALF;
      assign dp_rnd_s2 = dp_rnd_sum_s2[OGC_PW-1:OGC_SH];
      // The dropped fraction bits are consumed by the rounding add only.
      wire dp_unused_fraction = &{1'b0, dp_rnd_sum_s2[OGC_SH-1:0]};
    end else if (OGC_SH == 0) begin : g_exact
      assign dp_rnd_s2 = dp_prod_s2;
    end else begin : g_shift_left
      assign dp_rnd_s2 = {dp_prod_s2, {(-OGC_SH) {1'b0}}};
    end
  endgenerate

  wire dp_in_range_s2 = (&dp_rnd_s2[OGC_RW-1:BOUT-1]) || !(|dp_rnd_s2[OGC_RW-1:BOUT-1]);
  wire [BOUT-1:0] dp_sat_s2 = dp_in_range_s2 ? dp_rnd_s2[BOUT-1:0] :
      (dp_rnd_s2[OGC_RW-1] ? DP_OUT_MIN : DP_OUT_MAX);

  generate
    if (OGC_MW > BOUT) begin : g_sign_ext
      always @(posedge clk) begin
        if (dp_load_s3) begin
          dp_res_s3 <= {{(OGC_MW - BOUT) {dp_sat_s2[BOUT-1]}}, dp_sat_s2};
        end
      end
    end else begin : g_no_ext
      always @(posedge clk) begin
        if (dp_load_s3) begin
          dp_res_s3 <= dp_sat_s2;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (dp_load_s3) begin
      dp_last_s3 <= dp_last_s2;
    end
  end

  // A clamp flags the channel the sample was processed as, at the edge its result loads.
  integer sat_idx;

  always @(*) begin
    dp_sat_set = {NCH{1'b0}};
    for (sat_idx = 0; sat_idx < NCH; sat_idx = sat_idx + 1) begin
      if (dp_load_s3 && !dp_in_range_s2 && dp_chan_s2 == sat_idx[OGC_CHW-1:0]) begin
        dp_sat_set[sat_idx] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Valid bits: control state, reset; they move only on advance.
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid_s1 <= 1'b0;
      dp_valid_s2 <= 1'b0;
      dp_valid_s3 <= 1'b0;
    end else if (dp_advance) begin
      dp_valid_s1 <= frm_admit;
      dp_valid_s2 <= dp_valid_s1;
      dp_valid_s3 <= dp_valid_s2;
    end
  end

endmodule
