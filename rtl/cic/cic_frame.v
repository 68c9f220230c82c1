// Stream control of the CIC decimator: the s_axis input buffer, admission under the pipeline's
// advance, the channel and decimation counters with the TLAST check, the snapshot strobe at the
// end of every decimating frame, and the IDLE / CLEAR / RUN sequence of enable, drain and clear.
// s_axis_tready is one flop, loaded with the buffer room, RUN and ENABLE of the next cycle.
module cic_frame #(
    parameter ORDER = 5,   // integrator and comb stages
    parameter D     = 1,   // differential delay of the combs
    parameter RMAX  = 64,  // largest decimation ratio
    parameter BIN   = 4,   // input width; 1 = one-bit modulator stream
    parameter BOUT  = 24,  // output width
    parameter NCH   = 1    // time-interleaved channels
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    regs_enable,
    regs_enable_nxt,
    regs_rate,
    rnd_valid_r2,
    outbuf_ready,
    frm_advance,
    frm_clear,
    frm_enabled,
    frm_frame_err,
    frm_valid_s1,
    frm_chan_s1,
    frm_data_s1,
    frm_snap_en
);

  `include "cic_params.vh"

  input wire clk;
  input wire rst_n;
  // AXI4-Stream sample input
  input wire s_axis_tvalid;
  output reg s_axis_tready;
  input wire [CIC_SW-1:0] s_axis_tdata;
  input wire s_axis_tlast;
  // register file: ENABLE, and the value it takes on the next edge
  input wire regs_enable;
  input wire regs_enable_nxt;
  input wire [CIC_RW-1:0] regs_rate;
  // output side: result held in the round stage, room in the output buffer
  input wire rnd_valid_r2;
  input wire outbuf_ready;
  // pipeline control
  output wire frm_advance;
  output wire frm_clear;
  output wire frm_enabled;
  output reg frm_frame_err;
  // admitted sample into the first integrator
  output reg frm_valid_s1;
  output reg [CIC_CW-1:0] frm_chan_s1;
  output wire [CIC_BREG-1:0] frm_data_s1;
  // copy of the last integrator's state: a decimating frame has left it
  output wire frm_snap_en;

  // Sequence, encoded so that CLEAR and RUN are state bits.
  localparam [1:0] FRM_IDLE = 2'b00;  // not accepting; earlier samples may still drain
  localparam [1:0] FRM_CLEAR = 2'b01;  // one cycle: state words, counters cleared, RATE latched
  localparam [1:0] FRM_RUN = 2'b10;  // accepting samples
  localparam [CIC_CW-1:0] FRM_CHAN_FIRST = {CIC_CW{1'b0}};
  localparam [CIC_CW-1:0] FRM_CHAN_LAST = CIC_CHAN_LAST[CIC_CW-1:0];
  localparam [CIC_CW-1:0] FRM_CHAN_ONE = 1;
  localparam [CIC_RW-1:0] FRM_DEC_ZERO = {CIC_RW{1'b0}};
  localparam [CIC_RW-1:0] FRM_DEC_ONE = 1;
  localparam [CIC_RW-1:0] FRM_RATE_M1_RST = CIC_RATE_LAST[CIC_RW-1:0];
  localparam [CIC_HOLD_W-1:0] FRM_HOLD_ZERO = {CIC_HOLD_W{1'b0}};
  localparam [CIC_HOLD_W-1:0] FRM_HOLD_ONE = 1;
  // The decimator reads one word a cycle: the next decimating frame may end NCH cycles later.
  localparam [CIC_HOLD_W-1:0] FRM_HOLD_LOAD = CIC_CHAN_LAST[CIC_HOLD_W-1:0];
  localparam [CIC_DRAIN_W-1:0] FRM_DRAIN_ZERO = {CIC_DRAIN_W{1'b0}};
  localparam [CIC_DRAIN_W-1:0] FRM_DRAIN_ONE = 1;
  localparam [CIC_DRAIN_W-1:0] FRM_DRAIN_LOAD = CIC_DRAIN[CIC_DRAIN_W-1:0];
  localparam FRM_BUF_W = BIN + 1;  // buffer entry: {TLAST, sample}
  // One-bit stream: bit 0 = 1 is +1 (01), bit 0 = 0 is -1 (11).
  localparam [1:0] FRM_ONE_BIT_PLUS = 2'b01;
  localparam [1:0] FRM_ONE_BIT_MINUS = 2'b11;

  reg [1:0] frm_state;
  reg [CIC_CW-1:0] frm_chan_cnt;
  reg [CIC_RW-1:0] frm_dec_cnt;
  reg [CIC_RW-1:0] frm_rate_m1;
  reg [CIC_HOLD_W-1:0] frm_holdoff;
  reg [CIC_DRAIN_W-1:0] frm_drain;
  reg [ORDER:0] frm_snap_pipe;  // bit k: a decimating frame ends at stage s(k+1)
  reg [CIC_BINP-1:0] frm_word_s1;

  wire frm_inbuf_ready;
  wire frm_head_valid;
  wire [FRM_BUF_W-1:0] frm_head_data;

  // The pad bits above BIN are ignored.
  generate
    if (CIC_SW > BIN) begin : g_pad
      wire frm_unused_pad = &{1'b0, s_axis_tdata[CIC_SW-1:BIN]};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Input buffer. It takes samples only on an s_axis handshake; s_axis_tready
  // is a flop of its own (below), high exactly when the buffer has room and the
  // unit is enabled.
  // ---------------------------------------------------------------------------
  assign frm_enabled = frm_state[1] && regs_enable;
  assign frm_clear   = frm_state[0];
  wire frm_push = s_axis_tvalid && s_axis_tready;

  // Every stage moves unless the round stage holds a result the output buffer cannot take.
  assign frm_advance = !(rnd_valid_r2 && !outbuf_ready);

  wire frm_head_last = frm_head_data[BIN];
  wire [BIN-1:0] frm_head_word = frm_head_data[BIN-1:0];
  wire frm_chan_is_last = (frm_chan_cnt == FRM_CHAN_LAST);
  wire frm_head_ends = frm_head_last || frm_chan_is_last;  // the frame ends with this sample
  wire frm_head_decim = (frm_dec_cnt == frm_rate_m1);  // this frame is a decimating frame
  wire frm_head_snap = frm_head_ends && frm_head_decim;
  wire frm_hold = frm_head_snap && (frm_holdoff != FRM_HOLD_ZERO);
  wire frm_admit = frm_head_valid && frm_advance && !frm_hold;

  dsp_skid_buf #(
      .WIDTH(FRM_BUF_W)
  ) u_in_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (frm_push),
      .in_ready (frm_inbuf_ready),
      .in_data  ({s_axis_tlast, s_axis_tdata[BIN-1:0]}),
      .out_valid(frm_head_valid),
      .out_ready(frm_admit),
      .out_data (frm_head_data)
  );

  // ---------------------------------------------------------------------------
  // Sequence. A start waits in IDLE until the input buffer is empty and the
  // last admitted sample has left the pipeline.
  // ---------------------------------------------------------------------------
  wire frm_drained = !frm_head_valid && (frm_drain == FRM_DRAIN_ZERO);
  reg [1:0] frm_state_nxt;

  always @(*) begin
    frm_state_nxt = frm_state;
    case (frm_state)
      FRM_IDLE: begin
        if (regs_enable && frm_drained) begin
          frm_state_nxt = FRM_CLEAR;
        end
      end
      FRM_CLEAR: frm_state_nxt = regs_enable ? FRM_RUN : FRM_IDLE;
      default: begin  // FRM_RUN
        if (!regs_enable) begin
          frm_state_nxt = FRM_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_state <= FRM_IDLE;
    end else begin
      frm_state <= frm_state_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // s_axis_tready from one flop: the room in the input buffer after this edge
  // (dsp_skid_buf: in_ready is fewer than two entries; the buffer is full after
  // the edge if it holds two and none leaves, or one, one arrives and none
  // leaves), RUN after this edge and ENABLE after this edge. It therefore
  // equals, in every cycle, the buffer's in_ready AND ENABLED.
  // ---------------------------------------------------------------------------
  wire frm_inbuf_ready_nxt = !(frm_head_valid && !frm_admit && (!frm_inbuf_ready || frm_push));
  wire frm_tready_nxt = frm_inbuf_ready_nxt && regs_enable_nxt && (frm_state_nxt == FRM_RUN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tready <= 1'b0;
    end else begin
      s_axis_tready <= frm_tready_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters. The channel counter returns to 0 after TLAST or channel NCH-1;
  // the decimation counter counts the frames so ended, 0..R-1.
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_chan_cnt  <= FRM_CHAN_FIRST;
      frm_dec_cnt   <= FRM_DEC_ZERO;
      frm_rate_m1   <= FRM_RATE_M1_RST;
      frm_holdoff   <= FRM_HOLD_ZERO;
      frm_drain     <= FRM_DRAIN_ZERO;
      frm_frame_err <= 1'b0;
    end else begin
      frm_frame_err <= frm_admit && (frm_head_last != frm_chan_is_last);
      if (frm_clear) begin
        frm_chan_cnt <= FRM_CHAN_FIRST;
        frm_dec_cnt  <= FRM_DEC_ZERO;
        frm_rate_m1  <= regs_rate - FRM_DEC_ONE;
      end else if (frm_admit) begin
        if (frm_head_ends) begin
          frm_chan_cnt <= FRM_CHAN_FIRST;
          frm_dec_cnt  <= frm_head_decim ? FRM_DEC_ZERO : frm_dec_cnt + FRM_DEC_ONE;
        end else begin
          frm_chan_cnt <= frm_chan_cnt + FRM_CHAN_ONE;
        end
      end
      // Hold-off: cycles until another decimating frame may end (the readout of one word a
      // cycle must finish before the next snapshot).
      if (frm_clear) begin
        frm_holdoff <= FRM_HOLD_ZERO;
      end else if (frm_admit && frm_head_snap) begin
        frm_holdoff <= FRM_HOLD_LOAD;
      end else if (frm_advance && frm_holdoff != FRM_HOLD_ZERO) begin
        frm_holdoff <= frm_holdoff - FRM_HOLD_ONE;
      end
      if (frm_admit) begin
        frm_drain <= FRM_DRAIN_LOAD;
      end else if (frm_advance && frm_drain != FRM_DRAIN_ZERO) begin
        frm_drain <= frm_drain - FRM_DRAIN_ONE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Admitted sample (_s1) and the snapshot strobe, which travels ORDER stages
  // behind it to the output of the last integrator.
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frm_valid_s1  <= 1'b0;
      frm_chan_s1   <= FRM_CHAN_FIRST;
      frm_snap_pipe <= {(ORDER + 1) {1'b0}};
    end else if (frm_advance) begin
      frm_valid_s1  <= frm_admit;
      frm_snap_pipe <= {frm_snap_pipe[ORDER-1:0], frm_admit && frm_head_snap};
      if (frm_admit) begin
        frm_chan_s1 <= frm_chan_cnt;
      end
    end
  end

  generate
    if (BIN == 1) begin : g_one_bit
      always @(posedge clk) begin
        if (frm_admit) begin
          frm_word_s1 <= frm_head_word[0] ? FRM_ONE_BIT_PLUS : FRM_ONE_BIT_MINUS;
        end
      end
    end else begin : g_multi_bit
      always @(posedge clk) begin
        if (frm_admit) begin
          frm_word_s1 <= frm_head_word;
        end
      end
    end
  endgenerate

  assign frm_data_s1 = {{(CIC_BREG - CIC_BINP) {frm_word_s1[CIC_BINP-1]}}, frm_word_s1};
  assign frm_snap_en = frm_snap_pipe[ORDER] && frm_advance;

endmodule
