// Output stage of the biquad cascade: takes the final section output from whichever engine holds
// the cascade's last section, rounds it half up from BDATA to BOUT bits, saturates, and registers
// it sign-extended to the m_axis width. A saturation is reported as a one-cycle event.
module bq_out #(
    parameter NSEC   = 4,   // sections built
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // coefficient width, signed, two integer bits
    parameter BDATA  = 24,  // section data width
    parameter BACC   = 48,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 1    // MAC engines
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      seq_advance,
    input  wire [             L-1:0] eng_final_s6,
    input  wire [       L*BDATA-1:0] eng_y_s6,
    output reg                       out_res_valid_s7,
    output reg  [8*((BOUT+7)/8)-1:0] out_res_data_s7,
    output wire                      out_sat
);

  `include "bq_params.vh"

  localparam OUT_W = BDATA + 1 - BQ_ODROP;  // rounded value, one bit above BOUT
  localparam [BOUT-1:0] OUT_MAX = {1'b0, {(BOUT - 1) {1'b1}}};
  localparam [BOUT-1:0] OUT_MIN = {1'b1, {(BOUT - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Select: exactly one engine flags the final output in a cycle (AND-OR).
  // ---------------------------------------------------------------------------
  reg [BDATA-1:0] out_y_sel;
  integer eng_idx;

  always @(*) begin
    out_y_sel = {BDATA{1'b0}};
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin
      out_y_sel = out_y_sel | (eng_y_s6[eng_idx*BDATA+:BDATA] & {BDATA{eng_final_s6[eng_idx]}});
    end
  end

  wire out_any = |eng_final_s6;

  // ---------------------------------------------------------------------------
  // Round half up by adding half an output LSB one bit wider, drop BDATA-BOUT
  // bits, then saturate: the value fits when bits BOUT-1 and up agree.
  // ---------------------------------------------------------------------------
  wire [OUT_W-1:0] out_rounded;

  generate
    if (BQ_ODROP > 0) begin : g_round
      localparam [BDATA:0] OUT_HALF = {{BDATA{1'b0}}, 1'b1} << (BQ_ODROP - 1);
      wire [BDATA:0] out_sum = {out_y_sel[BDATA-1], out_y_sel} + OUT_HALF;
      assign out_rounded = out_sum[BDATA:BQ_ODROP];
      wire [BQ_ODROP-1:0] out_unused_dropped = out_sum[BQ_ODROP-1:0];  // below the output LSB
    end else begin : g_keep
      assign out_rounded = {out_y_sel[BDATA-1], out_y_sel};
    end
  endgenerate

  wire [OUT_W-BOUT:0] out_top = out_rounded[OUT_W-1:BOUT-1];
  wire out_fits = (&out_top) || !(|out_top);
  wire [BOUT-1:0] out_value = out_fits ? out_rounded[BOUT-1:0] :
      (out_rounded[OUT_W-1] ? OUT_MIN : OUT_MAX);

  reg out_sat_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_res_valid_s7 <= 1'b0;
      out_sat_s7       <= 1'b0;
    end else if (seq_advance) begin
      out_res_valid_s7 <= out_any;
      out_sat_s7       <= out_any && !out_fits;
    end
  end

  // Datapath register: qualified by out_res_valid_s7, so no reset.
  always @(posedge clk) begin
    if (seq_advance && out_any) begin
      out_res_data_s7 <= {{(BQ_MW - BOUT) {out_value[BOUT-1]}}, out_value};
    end
  end

  // One event per saturating result, in the cycle it moves into the output buffer.
  assign out_sat = out_sat_s7 && seq_advance;

endmodule
