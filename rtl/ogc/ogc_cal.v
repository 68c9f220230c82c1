// Offset calibration of the offset and gain correction block: from a frame boundary after
// CAL_START, sums 2^CAL_LOG2 raw admitted samples of every channel and posts each channel's
// exact mean (sum, then arithmetic shift) with CAL_DONE. It watches the admissions only and
// never stalls the stream or changes an output.
module ogc_cal #(
    parameter NCH   = 4,   // interleaved channels
    parameter BIN   = 16,  // input sample width, signed
    parameter BGAIN = 18,  // gain width, signed, two integer bits
    parameter BOUT  = 16   // output sample width, signed
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     regs_cal_start,  // accepted CAL_START write
    input  wire [                              4:0] regs_cal_log2,   // its CAL_LOG2, 0..16
    input  wire                                     frm_swap_ok,     // frame boundary edge
    input  wire                                     frm_admit,       // a sample is admitted
    input  wire [((NCH > 1) ? $clog2(NCH) : 1)-1:0] frm_chan,        // its channel
    input  wire [                          BIN-1:0] inbuf_x,         // the raw sample
    output wire                                     cal_busy,        // armed or summing
    output wire                                     cal_done_set,    // results post now
    output reg  [                      NCH*BIN-1:0] cal_result       // mean per channel
);

  `include "ogc_params.vh"

  localparam [1:0] CAL_IDLE = 2'd0;  // no calibration
  localparam [1:0] CAL_ARMED = 2'd1;  // started, waiting for a frame boundary
  localparam [1:0] CAL_RUN = 2'd2;  // summing admitted samples

  localparam [OGC_CAL_CNT_W-1:0] CAL_CNT_ZERO = {OGC_CAL_CNT_W{1'b0}};
  localparam [OGC_CAL_CNT_W-1:0] CAL_CNT_STEP = 1;
  localparam [OGC_CAL_LOG2_W-1:0] CAL_SHIFT_FULL = OGC_CAL_LOG2_MAX[OGC_CAL_LOG2_W-1:0];

  reg [1:0] cal_state;
  reg [OGC_CAL_CNT_W-1:0] cal_target;  // 2^CAL_LOG2 samples per channel
  reg [OGC_CAL_LOG2_W-1:0] cal_shift;  // 16 - CAL_LOG2: pre-shift of each sample
  reg [NCH*OGC_CAL_CNT_W-1:0] cal_count;  // samples summed per channel
  reg cal_valid_s1;  // a counted sample waits to be added

  assign cal_busy = (cal_state != CAL_IDLE);

  // ---------------------------------------------------------------------------
  // Counting: a sample is taken at its admission if its channel still counts.
  // The count multiplexer's select is the channel counter, a register.
  // ---------------------------------------------------------------------------
  reg [OGC_CAL_CNT_W-1:0] cal_count_sel;
  integer sel_idx;

  always @(*) begin
    cal_count_sel = cal_count[OGC_CAL_CNT_W-1:0];
    for (sel_idx = 1; sel_idx < NCH; sel_idx = sel_idx + 1) begin
      if (frm_chan == sel_idx[OGC_CHW-1:0]) begin
        cal_count_sel = cal_count[sel_idx*OGC_CAL_CNT_W+:OGC_CAL_CNT_W];
      end
    end
  end

  wire cal_take = (cal_state == CAL_RUN) && frm_admit && (cal_count_sel != cal_target);

  reg [NCH-1:0] cal_full;
  genvar chan_idx;
  generate
    for (chan_idx = 0; chan_idx < NCH; chan_idx = chan_idx + 1) begin : g_full
      always @(*) begin
        cal_full[chan_idx] = (cal_count[chan_idx*OGC_CAL_CNT_W+:OGC_CAL_CNT_W] == cal_target);
      end
    end
  endgenerate

  // Every channel complete and the last sample added: post on this edge.
  assign cal_done_set = (cal_state == CAL_RUN) && (&cal_full) && !cal_valid_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_state    <= CAL_IDLE;
      cal_target   <= CAL_CNT_ZERO;
      cal_shift    <= {OGC_CAL_LOG2_W{1'b0}};
      cal_valid_s1 <= 1'b0;
    end else begin
      cal_valid_s1 <= cal_take;
      case (cal_state)
        CAL_IDLE: begin
          if (regs_cal_start) begin
            cal_state  <= CAL_ARMED;
            cal_target <= CAL_CNT_STEP << regs_cal_log2;
            cal_shift  <= CAL_SHIFT_FULL - regs_cal_log2;
          end
        end
        CAL_ARMED: begin
          if (frm_swap_ok) begin
            cal_state <= CAL_RUN;
          end
        end
        default: begin  // CAL_RUN
          if (cal_done_set) begin
            cal_state <= CAL_IDLE;
          end
        end
      endcase
    end
  end

  generate
    for (chan_idx = 0; chan_idx < NCH; chan_idx = chan_idx + 1) begin : g_count
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cal_count[chan_idx*OGC_CAL_CNT_W+:OGC_CAL_CNT_W] <= CAL_CNT_ZERO;
        end else if (regs_cal_start && cal_state == CAL_IDLE) begin
          cal_count[chan_idx*OGC_CAL_CNT_W+:OGC_CAL_CNT_W] <= CAL_CNT_ZERO;
        end else if (cal_take && frm_chan == chan_idx) begin
          cal_count[chan_idx*OGC_CAL_CNT_W+:OGC_CAL_CNT_W] <=
              cal_count[chan_idx*OGC_CAL_CNT_W+:OGC_CAL_CNT_W] + CAL_CNT_STEP;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 1: the counted sample, sign-extended and shifted left by 16-CAL_LOG2,
  // so that the sum of 2^CAL_LOG2 of them is the plain sum times 2^(16-CAL_LOG2)
  // and its top BIN bits are the floor of the mean. One shifter serves every
  // channel.
  // ---------------------------------------------------------------------------
  reg [OGC_CAL_W-1:0] cal_x_s1;
  reg [OGC_CHW-1:0] cal_chan_s1;
  reg cal_first_s1;

  wire [OGC_CAL_W-1:0] cal_x_ext = {{OGC_CAL_LOG2_MAX{inbuf_x[BIN-1]}}, inbuf_x};

  always @(posedge clk) begin
    if (cal_take) begin
      cal_x_s1     <= cal_x_ext << cal_shift;
      cal_chan_s1  <= frm_chan;
      cal_first_s1 <= (cal_count_sel == CAL_CNT_ZERO);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: the channel's accumulator loads the first sample and adds the
  // rest. The sum is at most 2^(BIN+15) in magnitude: it never wraps in BIN+16
  // bits. Datapath registers: no reset, loaded only with a counted sample.
  // ---------------------------------------------------------------------------
  reg [NCH*OGC_CAL_W-1:0] cal_acc_s2;

  generate
    for (chan_idx = 0; chan_idx < NCH; chan_idx = chan_idx + 1) begin : g_acc
      always @(posedge clk) begin
        if (cal_valid_s1 && cal_chan_s1 == chan_idx) begin
          if (cal_first_s1) begin
            cal_acc_s2[chan_idx*OGC_CAL_W+:OGC_CAL_W] <= cal_x_s1;
          end else begin
            cal_acc_s2[chan_idx*OGC_CAL_W+:OGC_CAL_W] <=
                cal_acc_s2[chan_idx*OGC_CAL_W+:OGC_CAL_W] + cal_x_s1;
          end
        end
      end

      // Posting: all channels at once, the top BIN bits of each sum.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cal_result[chan_idx*BIN+:BIN] <= {BIN{1'b0}};
        end else if (cal_done_set) begin
          cal_result[chan_idx*BIN+:BIN] <= cal_acc_s2[chan_idx*OGC_CAL_W+OGC_CAL_LOG2_MAX+:BIN];
        end
      end
    end
  endgenerate

endmodule
