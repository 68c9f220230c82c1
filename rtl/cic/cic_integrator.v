// One integrator stage of the CIC decimator: one BREG-bit state word per channel. The word of
// the sample's channel is read through a multiplexer on the registered channel index, added to
// the input and written back; the sum is also the stage output. Wraps modulo 2^BREG by design.
module cic_integrator #(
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
    frm_clear,
    in_valid_s0,
    in_chan_s0,
    in_data_s0,
    intg_valid_s1,
    intg_chan_s1,
    intg_data_s1,
    intg_state
);

  `include "cic_params.vh"

  input wire clk;
  input wire rst_n;
  input wire frm_advance;
  input wire frm_clear;
  // stage input: the admitted sample or the previous integrator's output
  input wire in_valid_s0;
  input wire [CIC_CW-1:0] in_chan_s0;
  input wire [CIC_BREG-1:0] in_data_s0;
  // stage output
  output reg intg_valid_s1;
  output reg [CIC_CW-1:0] intg_chan_s1;
  output reg [CIC_BREG-1:0] intg_data_s1;
  // every channel's state word, channel c at [c*BREG +: BREG]
  output wire [NCH*CIC_BREG-1:0] intg_state;

  wire intg_load_s0 = frm_advance && in_valid_s0;
  wire [CIC_BREG-1:0] intg_read_s0;
  wire [CIC_BREG-1:0] intg_sum_s0 = intg_read_s0 + in_data_s0;

  // The channel index comes from a register, so the multiplexer settles at the start of the
  // cycle and the add is the only deep logic on the one-cycle loop.
  generate
    if (NCH == 1) begin : g_one_chan
      wire intg_unused_chan = &{1'b0, in_chan_s0};
      assign intg_read_s0 = intg_state;
    end else begin : g_chans
      assign intg_read_s0 = intg_state[in_chan_s0*CIC_BREG+:CIC_BREG];
    end
  endgenerate

  // State words: only the addressed channel's word loads; all are zeroed by the clear of a
  // start (no sample is in flight then). No reset: the first enable clears them.
  genvar chan_idx;
  generate
    for (chan_idx = 0; chan_idx < NCH; chan_idx = chan_idx + 1) begin : g_word
      localparam [CIC_CW-1:0] WORD_CHAN = chan_idx;
      reg [CIC_BREG-1:0] intg_word;
      always @(posedge clk) begin
        if (frm_clear) begin
          intg_word <= {CIC_BREG{1'b0}};
        end else if (intg_load_s0 && in_chan_s0 == WORD_CHAN) begin
          intg_word <= intg_sum_s0;
        end
      end
      assign intg_state[chan_idx*CIC_BREG+:CIC_BREG] = intg_word;
    end
  endgenerate

  // Stage output: the valid bit is control, reset; the payload loads only with a sample.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intg_valid_s1 <= 1'b0;
    end else if (frm_advance) begin
      intg_valid_s1 <= in_valid_s0;
    end
  end

  always @(posedge clk) begin
    if (intg_load_s0) begin
      intg_chan_s1 <= in_chan_s0;
      intg_data_s1 <= intg_sum_s0;
    end
  end

endmodule
