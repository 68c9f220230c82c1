// One comb stage of the CIC decimator: y = x - x delayed by D decimated samples, per channel.
// The delay line holds D words per channel; only the addressed channel's words move, and only
// with a word of a decimated frame. Wraps modulo 2^BREG, undoing the integrators' wrap.
module cic_comb #(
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
    comb_valid_s1,
    comb_chan_s1,
    comb_data_s1
);

  `include "cic_params.vh"

  input wire clk;
  input wire rst_n;
  input wire frm_advance;
  input wire frm_clear;
  // stage input: the decimator readout or the previous comb's output
  input wire in_valid_s0;
  input wire [CIC_CW-1:0] in_chan_s0;
  input wire [CIC_BREG-1:0] in_data_s0;
  // stage output
  output reg comb_valid_s1;
  output reg [CIC_CW-1:0] comb_chan_s1;
  output reg [CIC_BREG-1:0] comb_data_s1;

  wire comb_load_s0 = frm_advance && in_valid_s0;
  // Delay taps of every channel, channel c at [c*BREG +: BREG]: z^-1 and, for D = 2, z^-2.
  wire [NCH*CIC_BREG-1:0] comb_dly1_all;
  wire [NCH*CIC_BREG-1:0] comb_dly2_all;
  wire [NCH*CIC_BREG-1:0] comb_oldest_all;
  wire [CIC_BREG-1:0] comb_old_s0;
  wire [CIC_BREG-1:0] comb_diff_s0 = in_data_s0 - comb_old_s0;

  generate
    if (D == 2) begin : g_d2
      // Each channel's z^-2 word loads from its own z^-1 word; the flat z^-1 view is unused.
      wire comb_unused_dly1 = &{1'b0, comb_dly1_all};
      assign comb_oldest_all = comb_dly2_all;
    end else begin : g_d1
      wire comb_unused_dly2 = &{1'b0, comb_dly2_all};
      assign comb_oldest_all = comb_dly1_all;
    end
    if (NCH == 1) begin : g_one_chan
      wire comb_unused_chan = &{1'b0, in_chan_s0};
      assign comb_old_s0 = comb_oldest_all;
    end else begin : g_chans
      assign comb_old_s0 = comb_oldest_all[in_chan_s0*CIC_BREG+:CIC_BREG];
    end
  endgenerate

  genvar chan_idx;
  generate
    for (chan_idx = 0; chan_idx < NCH; chan_idx = chan_idx + 1) begin : g_chan
      localparam [CIC_CW-1:0] WORD_CHAN = chan_idx;
      wire comb_word_load = comb_load_s0 && in_chan_s0 == WORD_CHAN;
      reg [CIC_BREG-1:0] comb_dly1;
      always @(posedge clk) begin
        if (frm_clear) begin
          comb_dly1 <= {CIC_BREG{1'b0}};
        end else if (comb_word_load) begin
          comb_dly1 <= in_data_s0;
        end
      end
      assign comb_dly1_all[chan_idx*CIC_BREG+:CIC_BREG] = comb_dly1;
      if (D == 2) begin : g_dly2
        reg [CIC_BREG-1:0] comb_dly2;
        always @(posedge clk) begin
          if (frm_clear) begin
            comb_dly2 <= {CIC_BREG{1'b0}};
          end else if (comb_word_load) begin
            comb_dly2 <= comb_dly1;
          end
        end
        assign comb_dly2_all[chan_idx*CIC_BREG+:CIC_BREG] = comb_dly2;
      end else begin : g_no_dly2
        assign comb_dly2_all[chan_idx*CIC_BREG+:CIC_BREG] = {CIC_BREG{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comb_valid_s1 <= 1'b0;
    end else if (frm_advance) begin
      comb_valid_s1 <= in_valid_s0;
    end
  end

  always @(posedge clk) begin
    if (comb_load_s0) begin
      comb_chan_s1 <= in_chan_s0;
      comb_data_s1 <= comb_diff_s0;
    end
  end

endmodule
