// Decimation point of the CIC decimator: at the end of every decimating frame the state of the
// last integrator, all NCH channels, is copied into a snapshot in one cycle, and read out to the
// combs one word a cycle, channel 0 first. Loads only on a decimated frame.
module cic_decim #(
    parameter ORDER = 5,   // integrator and comb stages
    parameter D     = 1,   // differential delay of the combs
    parameter RMAX  = 64,  // largest decimation ratio
    parameter BIN   = 4,   // input width; 1 = one-bit modulator stream
    parameter BOUT  = 24,  // output width
    parameter NCH   = 1    // time-interleaved channels
) (
    clk,
    rst_n,
    frm_advance,
    frm_snap_en,
    intg_state,
    dec_valid_d1,
    dec_chan_d1,
    dec_data_d1
);

  `include "cic_params.vh"

  input wire clk;
  input wire rst_n;
  input wire frm_advance;
  input wire frm_snap_en;
  input wire [NCH*CIC_BREG-1:0] intg_state;
  output reg dec_valid_d1;
  output reg [CIC_CW-1:0] dec_chan_d1;
  output reg [CIC_BREG-1:0] dec_data_d1;

  localparam [CIC_CW-1:0] DEC_IDX_FIRST = {CIC_CW{1'b0}};
  localparam [CIC_CW-1:0] DEC_IDX_LAST = CIC_CHAN_LAST[CIC_CW-1:0];
  localparam [CIC_CW-1:0] DEC_IDX_ONE = 1;

  reg [NCH*CIC_BREG-1:0] dec_snap;
  reg dec_busy;  // a word of the snapshot waits at dec_idx
  reg [CIC_CW-1:0] dec_idx;

  wire dec_out_en = frm_advance && dec_busy;
  wire dec_idx_last = (dec_idx == DEC_IDX_LAST);
  wire [CIC_BREG-1:0] dec_word;

  generate
    if (NCH == 1) begin : g_one_chan
      assign dec_word = dec_snap;
    end else begin : g_chans
      assign dec_word = dec_snap[dec_idx*CIC_BREG+:CIC_BREG];
    end
  endgenerate

  // Snapshot: no reset, loaded before any readout.
  always @(posedge clk) begin
    if (frm_snap_en) begin
      dec_snap <= intg_state;
    end
  end

  // Readout sequence. A snapshot may load on the edge that reads out the last word of the
  // previous one: that word is taken from the old snapshot and the new readout starts at 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_busy     <= 1'b0;
      dec_idx      <= DEC_IDX_FIRST;
      dec_valid_d1 <= 1'b0;
    end else begin
      if (frm_snap_en) begin
        dec_busy <= 1'b1;
        dec_idx  <= DEC_IDX_FIRST;
      end else if (dec_out_en) begin
        dec_busy <= !dec_idx_last;
        dec_idx  <= dec_idx_last ? DEC_IDX_FIRST : dec_idx + DEC_IDX_ONE;
      end
      if (frm_advance) begin
        dec_valid_d1 <= dec_busy;
      end
    end
  end

  always @(posedge clk) begin
    if (dec_out_en) begin
      dec_chan_d1 <= dec_idx;
      dec_data_d1 <= dec_word;
    end
  end

endmodule
