// Output stage of the lattice FIR: f_M from the last engine shifted (BOUT >= BIN) or rounded
// half up (BOUT < BIN) to the output alignment and saturated to BOUT bits, then one
// equalizing register for samples admitted without waiting, so that every output leaves at
// the same latency. Drives the output buffer's push; the data is sign-extended to MW bits.
module lat_out (
    clk,
    rst_n,
    seq_advance,
    seq_out_en_s2,
    seq_out_waited_s2,
    eng_f_s2,
    out_push_valid,
    out_push_data,
    out_sat_s3
);

  parameter M = 8;  // lattice stages
  parameter BIN = 16;  // input sample width, signed
  parameter BK = 16;  // reflection coefficient width, signed
  parameter GUARD = 3;  // integer headroom bits of the internal word
  parameter BOUT = 16;  // output sample width, signed
  parameter E = 1;  // stage engines

  `include "lat_params.vh"

  input wire clk;
  input wire rst_n;
  input wire seq_advance;
  input wire seq_out_en_s2;  // advance and f_M in the last engine's result registers
  input wire seq_out_waited_s2;  // its sample waited one cycle for admission
  input wire [LAT_W-1:0] eng_f_s2;
  output wire out_push_valid;
  output wire [LAT_MW-1:0] out_push_data;
  output reg out_sat_s3;

  // ---------------------------------------------------------------------------
  // Alignment. BOUT >= BIN: shift left, BOUT + GUARD bits. BOUT < BIN: add half
  // an output LSB in W+1 bits (cannot wrap), then shift right arithmetically,
  // BOUT + GUARD + 1 bits. Either way the word is at least BOUT bits wide.
  // ---------------------------------------------------------------------------
  localparam OUT_UP = (BOUT >= BIN);
  localparam OUT_SHIFT = OUT_UP ? (BOUT - BIN) : (BIN - BOUT);
  localparam OUT_AW = OUT_UP ? (BOUT + GUARD) : (BOUT + GUARD + 1);  // aligned word width

  wire [OUT_AW-1:0] out_aligned_s2;

  generate
    if (OUT_UP && OUT_SHIFT > 0) begin : g_shift_up
      assign out_aligned_s2 = {eng_f_s2, {OUT_SHIFT{1'b0}}};
    end else if (OUT_UP) begin : g_same
      assign out_aligned_s2 = eng_f_s2;
    end else begin : g_round_down
      localparam [LAT_W:0] OUT_HALF = 1 << (OUT_SHIFT - 1);
      wire [LAT_W:0] out_biased_s2 = {eng_f_s2[LAT_W-1], eng_f_s2} + OUT_HALF;
      assign out_aligned_s2 = out_biased_s2[LAT_W:OUT_SHIFT];
      // The bits below the output LSB only decide the rounding.
      wire unused_out_fraction = &{1'b0, out_biased_s2[OUT_SHIFT-1:0]};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Saturation to BOUT: the bits above the output sign must all equal it.
  // ---------------------------------------------------------------------------
  wire [BOUT-1:0] out_y_s2;
  wire out_ovf_s2;

  generate
    if (OUT_AW > BOUT) begin : g_sat
      localparam [BOUT-1:0] OUT_MAX = {1'b0, {(BOUT - 1) {1'b1}}};
      localparam [BOUT-1:0] OUT_MIN = {1'b1, {(BOUT - 1) {1'b0}}};
      wire [OUT_AW-BOUT:0] out_top_s2 = out_aligned_s2[OUT_AW-1:BOUT-1];
      assign out_ovf_s2 = !((&out_top_s2) || !(|out_top_s2));
      assign out_y_s2 = out_ovf_s2 ? (out_aligned_s2[OUT_AW-1] ? OUT_MIN : OUT_MAX) :
          out_aligned_s2[BOUT-1:0];
    end else begin : g_no_sat
      assign out_ovf_s2 = 1'b0;
      assign out_y_s2   = out_aligned_s2[BOUT-1:0];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output registers. _s3 takes every final result; a result whose sample did
  // not wait moves on to _s4 and is pushed from there, one that waited is
  // pushed from _s3. A sample that waited was admitted at least two cycles
  // after the one ahead of it, so _s3 and _s4 never push in the same cycle.
  // ---------------------------------------------------------------------------
  reg [BOUT-1:0] out_y_s3;
  reg out_valid_s3;
  reg out_waited_s3;
  reg [BOUT-1:0] out_y_s4;
  reg out_valid_s4;

  wire out_move_s3 = seq_advance && out_valid_s3 && !out_waited_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_s3 <= 1'b0;
      out_valid_s4 <= 1'b0;
    end else if (seq_advance) begin
      out_valid_s3 <= seq_out_en_s2;
      out_valid_s4 <= out_valid_s3 && !out_waited_s3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_waited_s3 <= 1'b0;
    end else if (seq_out_en_s2) begin
      out_waited_s3 <= seq_out_waited_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sat_s3 <= 1'b0;
    end else begin
      out_sat_s3 <= seq_out_en_s2 && out_ovf_s2;
    end
  end

  // Datapath: qualified by the valid bits, so no reset.
  always @(posedge clk) begin
    if (seq_out_en_s2) begin
      out_y_s3 <= out_y_s2;
    end
    if (out_move_s3) begin
      out_y_s4 <= out_y_s3;
    end
  end

  assign out_push_valid = out_valid_s4 || (out_valid_s3 && out_waited_s3);

  wire [BOUT-1:0] out_push_y = out_valid_s4 ? out_y_s4 : out_y_s3;

  generate
    if (LAT_MW > BOUT) begin : g_sign_ext
      assign out_push_data = {{(LAT_MW - BOUT) {out_push_y[BOUT-1]}}, out_push_y};
    end else begin : g_full
      assign out_push_data = out_push_y;
    end
  endgenerate

endmodule
