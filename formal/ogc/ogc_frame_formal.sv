// Formal harness of ogc_frame, the channel counter, TLAST check and frame boundary of the offset
// and gain correction block: the counter stays below NCH and moves after every admitted beat as
// the framing table of the specification gives, holds without an admission (and so whenever the
// pipeline does not advance), FRAME_ERR marks exactly the beats that break the framing, and the
// frame boundary follows its definition and leaves no frame open. The input buffer's head and
// the pipeline's advance are free. Each assertion mirrors one in ogc_frame_chk.
module ogc_frame_formal #(
    parameter NCH   = 4,   // interleaved channels
    parameter BIN   = 16,  // input sample width, signed
    parameter BGAIN = 18,  // gain width, signed, two integer bits
    parameter BOUT  = 16   // output sample width, signed
) (
    input wire clk,
    input wire rst_n,
    input wire inbuf_valid,
    input wire inbuf_last,
    input wire dp_advance
);

  `include "ogc_params.vh"

  localparam [OGC_CHW-1:0] CHAN_FIRST = {OGC_CHW{1'b0}};
  localparam CHAN_LAST_INT = NCH - 1;
  localparam [OGC_CHW-1:0] CHAN_LAST = CHAN_LAST_INT[OGC_CHW-1:0];
  localparam [OGC_CHW-1:0] CHAN_STEP = 1;
  localparam [OGC_CHW:0] NCH_W = NCH;

  wire               frm_admit;
  wire [OGC_CHW-1:0] frm_chan;
  wire               frm_last;
  wire               frm_swap_ok;
  wire               frm_err_set;

  ogc_frame #(
      .NCH  (NCH),
      .BIN  (BIN),
      .BGAIN(BGAIN),
      .BOUT (BOUT)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .inbuf_valid(inbuf_valid),
      .inbuf_last (inbuf_last),
      .dp_advance (dp_advance),
      .frm_admit  (frm_admit),
      .frm_chan   (frm_chan),
      .frm_last   (frm_last),
      .frm_swap_ok(frm_swap_ok),
      .frm_err_set(frm_err_set)
  );

  // The open-frame flag, an observation point of the specification.
  wire frm_open = dut.frm_open;

  // Reset is asserted in the first cycle; afterwards it is free.
  reg  f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past.
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg f_prev_admit;
  reg f_prev_tlast;
  reg f_prev_last;
  reg f_prev_advance;
  reg f_prev_swap_ok;
  reg [OGC_CHW-1:0] f_prev_chan;
  reg f_prev_open;

  always @(posedge clk) begin
    f_prev_rst_n   <= rst_n;
    f_prev_admit   <= frm_admit;
    f_prev_tlast   <= inbuf_last;
    f_prev_last    <= frm_last;
    f_prev_advance <= dp_advance;
    f_prev_swap_ok <= frm_swap_ok;
    f_prev_chan    <= frm_chan;
    f_prev_open    <= frm_open;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      f_chan_range : assert ({1'b0, frm_chan} < NCH_W);
      f_admit : assert (frm_admit == (inbuf_valid && dp_advance));
      f_last : assert (frm_last == (frm_chan == CHAN_LAST));
      f_frame_err : assert (frm_err_set == (frm_admit && (inbuf_last != (frm_chan == CHAN_LAST))));
      f_swap_ok : assert (frm_swap_ok == (frm_admit ? inbuf_last : !frm_open));
      f_open_is_off_chan0 : assert (NCH == 1 || frm_open == (frm_chan != CHAN_FIRST));
      // The edge admitting the first beat of a frame is not a boundary, unless that beat
      // carries TLAST and so ends its frame at once.
      f_first_beat_not_boundary : assert (!(frm_admit && !frm_open && !inbuf_last) || !frm_swap_ok);
    end
    if (f_live2) begin
      if (f_prev_admit && f_prev_tlast) begin
        f_restart_after_tlast : assert (frm_chan == CHAN_FIRST && !frm_open);
      end
      if (f_prev_admit && !f_prev_tlast && !f_prev_last) begin
        f_step : assert (frm_chan == f_prev_chan + CHAN_STEP);
      end
      if (f_prev_admit && !f_prev_tlast && f_prev_last) begin
        f_hold_missing_tlast : assert (frm_chan == CHAN_LAST && frm_open);
      end
      if (!f_prev_admit) begin
        f_hold_idle : assert (frm_chan == f_prev_chan && frm_open == f_prev_open);
      end
      if (!f_prev_advance) begin
        f_stall_holds : assert (frm_chan == f_prev_chan && frm_open == f_prev_open);
      end
      if (f_prev_swap_ok) begin
        f_boundary_closes : assert (!frm_open && frm_chan == CHAN_FIRST);
      end
    end
    if (f_release) begin
      f_idle_at_release : assert (frm_chan == CHAN_FIRST && !frm_open);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the proved behaviour (cover task): every row of the framing table, both
  // kinds of boundary, a stalled head and a frame left open while idle.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      c_missing_tlast : cover (frm_admit && !inbuf_last && frm_last);
      c_boundary_admit : cover (frm_admit && inbuf_last && frm_last);
      c_boundary_idle : cover (!frm_admit && frm_swap_ok);
      c_stalled_head : cover (inbuf_valid && !dp_advance && frm_open);
      c_open_idle : cover (!frm_admit && frm_open);
      c_held_at_last : cover (f_live2 && f_prev_admit && !f_prev_tlast && f_prev_last && frm_admit);
    end
  end

  // An early TLAST needs a channel below NCH-1.
  generate
    if (NCH > 1) begin : g_cover_early
      always @(*) begin
        if (f_live) begin
          c_early_tlast : cover (frm_admit && inbuf_last && !frm_last);
        end
      end
    end
  endgenerate

endmodule
