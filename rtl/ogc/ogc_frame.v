// Frame control of the offset and gain correction block: the channel counter that tags each
// admitted sample, the TLAST check that raises FRAME_ERR, and the frame boundary at which the
// coefficient swap, BYPASS and the calibration start may take effect.
module ogc_frame #(
    parameter NCH   = 4,   // interleaved channels
    parameter BIN   = 16,  // input sample width, signed
    parameter BGAIN = 18,  // gain width, signed, two integer bits
    parameter BOUT  = 16   // output sample width, signed
) (
    input wire clk,
    input wire rst_n,
    input wire inbuf_valid,  // input buffer holds a sample
    input wire inbuf_last,  // TLAST of that sample
    input wire dp_advance,  // the pipeline moves on this edge
    output wire frm_admit,  // the head sample enters the pipeline
    output reg [((NCH > 1) ? $clog2(NCH) : 1)-1:0] frm_chan,  // channel of the next admission
    output wire frm_last,  // frm_chan is the last channel, NCH-1
    output wire frm_swap_ok,  // this edge is a frame boundary
    output wire frm_err_set  // the admitted beat breaks the framing
);

  `include "ogc_params.vh"

  localparam [OGC_CHW-1:0] FRM_CHAN_FIRST = {OGC_CHW{1'b0}};
  localparam FRM_LAST_INT = NCH - 1;
  localparam [OGC_CHW-1:0] FRM_CHAN_LAST = FRM_LAST_INT[OGC_CHW-1:0];
  localparam [OGC_CHW-1:0] FRM_CHAN_STEP = 1;

  // A sample is admitted whenever one waits and the pipeline advances; the input buffer pops on
  // the same condition.
  assign frm_admit = inbuf_valid && dp_advance;
  assign frm_last = (frm_chan == FRM_CHAN_LAST);

  // TLAST is expected exactly on channel NCH-1.
  assign frm_err_set = frm_admit && (inbuf_last != frm_last);

  // A frame is open from its first admitted beat until its TLAST beat. With NCH > 1 this is the
  // counter being off channel 0; with NCH = 1 it marks a frame whose TLAST is missing.
  reg frm_open;

  // After the edge, the next admitted sample starts a frame and nothing of the current frame
  // follows: either this edge admits a TLAST beat, or nothing is admitted while no frame is open.
  // An edge that admits the first beat of a frame is not a boundary: that beat read the old set.
  assign frm_swap_ok = frm_admit ? inbuf_last : !frm_open;

  // The TLAST beat ends the frame; without TLAST the counter steps, and it holds at NCH-1 when
  // the TLAST of channel NCH-1 is missing, until a TLAST comes.
  reg [OGC_CHW-1:0] frm_chan_nxt;

  always @(*) begin
    frm_chan_nxt = frm_chan;
    if (frm_admit) begin
      if (inbuf_last) begin
        frm_chan_nxt = FRM_CHAN_FIRST;
      end else if (!frm_last) begin
        frm_chan_nxt = frm_chan + FRM_CHAN_STEP;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_chan <= FRM_CHAN_FIRST;
      frm_open <= 1'b0;
    end else begin
      frm_chan <= frm_chan_nxt;
      if (frm_admit) begin
        frm_open <= !inbuf_last;
      end
    end
  end

endmodule
