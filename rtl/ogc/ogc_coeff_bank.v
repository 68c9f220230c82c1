// Active coefficient bank of the offset and gain correction block: the OFFSET and GAIN of every
// channel in use, swapped in together from the shadow bank at the first frame boundary after a
// commit, the active BYPASS taken at every frame boundary, and the per-channel read multiplexer.
module ogc_coeff_bank #(
    parameter NCH   = 4,   // interleaved channels
    parameter BIN   = 16,  // input sample width, signed
    parameter BGAIN = 18,  // gain width, signed, two integer bits
    parameter BOUT  = 16   // output sample width, signed
) (
    input wire clk,
    input wire rst_n,
    input wire [NCH*(BIN+1)-1:0] regs_shadow_offset,
    input wire [NCH*BGAIN-1:0] regs_shadow_gain,
    input wire regs_commit,  // COMMIT.START executes
    input wire regs_bypass,  // CTRL.BYPASS as written
    input wire frm_swap_ok,  // frame boundary edge
    input wire [((NCH > 1) ? $clog2(NCH) : 1)-1:0] frm_chan,  // channel of the next admission
    output reg bank_busy,  // commit pending
    output reg [BIN+1-1:0] bank_offset,  // active OFFSET of frm_chan
    output reg [BGAIN-1:0] bank_gain,  // active GAIN of frm_chan
    output reg bank_bypass  // active BYPASS
);

  `include "ogc_params.vh"

  localparam [BGAIN-1:0] BANK_GAIN_RST = OGC_UNITY[BGAIN-1:0];

  // The register file refuses a COMMIT while one is pending, so a commit and a swap never fall
  // in one cycle; the set wins anyway.
  wire bank_swap = bank_busy && frm_swap_ok;  // this edge swaps

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy   <= 1'b0;
      bank_bypass <= 1'b0;
    end else begin
      if (regs_commit) begin
        bank_busy <= 1'b1;
      end else if (bank_swap) begin
        bank_busy <= 1'b0;
      end
      if (frm_swap_ok) begin
        bank_bypass <= regs_bypass;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active set: every channel's OFFSET and GAIN load together, only on a swap.
  // ---------------------------------------------------------------------------
  reg [NCH*OGC_OW-1:0] bank_active_offset;
  reg [ NCH*BGAIN-1:0] bank_active_gain;

  genvar chan_idx;
  generate
    for (chan_idx = 0; chan_idx < NCH; chan_idx = chan_idx + 1) begin : g_chan
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_active_offset[chan_idx*OGC_OW+:OGC_OW] <= {OGC_OW{1'b0}};
          bank_active_gain[chan_idx*BGAIN+:BGAIN]     <= BANK_GAIN_RST;
        end else if (bank_swap) begin
          bank_active_offset[chan_idx*OGC_OW+:OGC_OW] <=
              regs_shadow_offset[chan_idx*OGC_OW+:OGC_OW];
          bank_active_gain[chan_idx*BGAIN+:BGAIN] <= regs_shadow_gain[chan_idx*BGAIN+:BGAIN];
        end
      end
    end
  endgenerate

  // Read multiplexer: the select is the channel counter, a register.
  integer sel_idx;

  always @(*) begin
    bank_offset = bank_active_offset[OGC_OW-1:0];
    bank_gain   = bank_active_gain[BGAIN-1:0];
    for (sel_idx = 1; sel_idx < NCH; sel_idx = sel_idx + 1) begin
      if (frm_chan == sel_idx[OGC_CHW-1:0]) begin
        bank_offset = bank_active_offset[sel_idx*OGC_OW+:OGC_OW];
        bank_gain   = bank_active_gain[sel_idx*BGAIN+:BGAIN];
      end
    end
  end

endmodule
