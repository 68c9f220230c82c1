// Stream control of the folded FIR core: the s_axis input buffer, admission of a sample
// into the sample buffer, the pass sequencer with the write pointer and the per-lane read
// addresses, the lane load enables, the per-output token (valid, Qout) down to the lane
// sums, the pipeline advance and the output boundary for the bank swap.
module fir_stream_ctl #(
    parameter N      = 32,  // taps
    parameter BIN    = 8,   // input sample width, signed
    parameter BCOEFF = 12,  // tap width, signed
    parameter BACC   = 24,  // accumulator width
    parameter BOUT   = 12,  // output sample width, signed
    parameter L      = 4    // MAC lanes
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    // s_axis sample input (width FIR_SW), sample in the low BIN bits
    input  wire                                                 s_axis_tvalid,
    output wire                                                 s_axis_tready,
    input  wire [                            8*((BIN+7)/8)-1:0] s_axis_tdata,
    // flow control and the active Qout
    input  wire                                                 outbuf_ready,
    input  wire                                                 fa_res_valid,
    input  wire [                             $clog2(BACC)-1:0] bank_qout,
    output wire                                                 ctl_advance,
    output wire                                                 ctl_swap_ok,
    // sample-buffer write (width FIR_AW) and read addresses
    output wire                                                 ctl_buf_wr_en,
    output wire [                                $clog2(N)-1:0] ctl_buf_wr_addr,
    output wire [                                      BIN-1:0] ctl_buf_wr_data,
    output wire [                              L*$clog2(N)-1:0] ctl_buf_rd_addr_s1,
    // issued pass (width FIR_PW)
    output reg  [(((N+L-1)/L) > 1 ? $clog2((N+L-1)/L) : 1)-1:0] ctl_pass_idx_s1,
    // lane load enables and the output token
    output wire [                                        L-1:0] ctl_fetch_en_s1,
    output wire [                                        L-1:0] ctl_mult_en_s2,
    output wire [                                        L-1:0] ctl_acc_en_s3,
    output reg                                                  ctl_acc_first_s3,
    output reg                                                  ctl_sum_valid_s4,
    output reg  [                             $clog2(BACC)-1:0] ctl_sum_qout_s4
);

  `include "fir_params.vh"

  // Sequencer state, also the testbench's observation points for stalls by pass index.
  reg [FIR_PW-1:0] ctl_next_pass_s0;  // pass to issue next; 0 between outputs
  reg ctl_valid_s1;  // a pass has issued and waits for its fetch

  localparam [FIR_PW-1:0] CTL_PASS_FIRST = 0;
  localparam [FIR_PW-1:0] CTL_PASS_LAST = FIR_P[FIR_PW-1:0] - 1'b1;
  localparam [FIR_AW-1:0] CTL_SLOT_FIRST = 0;
  localparam [FIR_AW-1:0] CTL_SLOT_LAST = N[FIR_AW-1:0] - 1'b1;  // N - 1, also for N = 2^AW
  localparam [FIR_AW:0] CTL_DEPTH = N[FIR_AW:0];  // buffer depth, one bit wider for the borrow
  localparam [FIR_AW:0] CTL_STRIDE = L[FIR_AW:0];  // read-address step between passes
  localparam [L-1:0] CTL_MASK_ALL = -1;  // all L lanes; no replication, so L = 0 reaches the elaboration check
  localparam [L-1:0] CTL_MASK_LAST = CTL_MASK_ALL >> (L - FIR_R);  // lanes 0..R-1
  localparam [FIR_QW-1:0] CTL_QOUT_RST = FIR_QOUT_RST[FIR_QW-1:0];

  // ---------------------------------------------------------------------------
  // Input buffer: s_axis_tready comes from its flops; its head feeds the write port.
  // ---------------------------------------------------------------------------
  wire ctl_in_valid;  // a sample waits for admission
  wire ctl_admit;  // pass 0 issues: the waiting sample enters the history

  dsp_skid_buf #(
      .WIDTH(BIN)
  ) u_in_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axis_tvalid),
      .in_ready (s_axis_tready),
      .in_data  (s_axis_tdata[BIN-1:0]),
      .out_valid(ctl_in_valid),
      .out_ready(ctl_admit),
      .out_data (ctl_buf_wr_data)
  );

  // Pad bits above the sample are ignored.
  generate
    if (FIR_SW > BIN) begin : g_pad
      wire [FIR_SW-BIN-1:0] unused_pad_bits;
      assign unused_pad_bits = s_axis_tdata[FIR_SW-1:BIN];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Advance and issue, from registered state only.
  // ---------------------------------------------------------------------------
  wire ctl_mid_output;  // the next pass to issue belongs to an output already admitted
  wire ctl_issue;  // a pass issues on this edge
  wire ctl_issue_first;  // ... and it is pass 0
  wire ctl_issue_last;  // ... and it is pass P-1

  assign ctl_advance     = !(fa_res_valid && !outbuf_ready);
  assign ctl_mid_output  = (ctl_next_pass_s0 != CTL_PASS_FIRST);
  assign ctl_issue       = ctl_advance && (ctl_mid_output || ctl_in_valid);
  assign ctl_issue_first = !ctl_mid_output;
  assign ctl_issue_last  = (ctl_next_pass_s0 == CTL_PASS_LAST);
  assign ctl_admit       = ctl_advance && !ctl_mid_output && ctl_in_valid;
  assign ctl_swap_ok     = ctl_advance && !ctl_mid_output;

  // ---------------------------------------------------------------------------
  // Pass counter and write pointer.
  // ---------------------------------------------------------------------------
  reg [FIR_AW-1:0] ctl_wr_ptr;  // slot that the next admitted sample takes

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_next_pass_s0 <= CTL_PASS_FIRST;
    end else if (ctl_issue) begin
      if (ctl_issue_last) begin
        ctl_next_pass_s0 <= CTL_PASS_FIRST;
      end else begin
        ctl_next_pass_s0 <= ctl_next_pass_s0 + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_wr_ptr <= CTL_SLOT_FIRST;
    end else if (ctl_admit) begin
      if (ctl_wr_ptr == CTL_SLOT_LAST) begin
        ctl_wr_ptr <= CTL_SLOT_FIRST;
      end else begin
        ctl_wr_ptr <= ctl_wr_ptr + 1'b1;
      end
    end
  end

  assign ctl_buf_wr_en   = ctl_admit;
  assign ctl_buf_wr_addr = ctl_wr_ptr;

  // ---------------------------------------------------------------------------
  // Read addresses, one register per lane. In pass 0 lane j reads (w - j) mod N, where w
  // is the slot being written on the same edge; each later pass steps down by L modulo N.
  // The modular arithmetic ends here, in registers, ahead of the read multiplexers.
  // ---------------------------------------------------------------------------
  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx = lane_idx + 1) begin : g_rd_addr
      localparam [FIR_AW:0] CTL_LANE_OFS = lane_idx;

      reg  [FIR_AW-1:0] ctl_rd_addr_s1;
      wire [  FIR_AW:0] ctl_first_diff;  // w - j, borrow in the top bit
      wire [FIR_AW-1:0] ctl_first_wrap;  // w - j + N
      wire [FIR_AW-1:0] ctl_first_addr;
      wire [  FIR_AW:0] ctl_step_diff;  // address - L, borrow in the top bit
      wire [FIR_AW-1:0] ctl_step_wrap;  // address - L + N
      wire [FIR_AW-1:0] ctl_step_addr;

      assign ctl_first_diff = {1'b0, ctl_wr_ptr} - CTL_LANE_OFS;
      assign ctl_first_wrap = ctl_first_diff[FIR_AW-1:0] + CTL_DEPTH[FIR_AW-1:0];
      assign ctl_first_addr = ctl_first_diff[FIR_AW] ? ctl_first_wrap : ctl_first_diff[FIR_AW-1:0];
      assign ctl_step_diff  = {1'b0, ctl_rd_addr_s1} - CTL_STRIDE;
      assign ctl_step_wrap  = ctl_step_diff[FIR_AW-1:0] + CTL_DEPTH[FIR_AW-1:0];
      assign ctl_step_addr  = ctl_step_diff[FIR_AW] ? ctl_step_wrap : ctl_step_diff[FIR_AW-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctl_rd_addr_s1 <= CTL_SLOT_FIRST;
        end else if (ctl_issue) begin
          if (ctl_issue_first) begin
            ctl_rd_addr_s1 <= ctl_first_addr;
          end else begin
            ctl_rd_addr_s1 <= ctl_step_addr;
          end
        end
      end

      assign ctl_buf_rd_addr_s1[lane_idx*FIR_AW+:FIR_AW] = ctl_rd_addr_s1;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Issued pass (_s1) and the control pipeline of the lanes (_s2, _s3). The valid bits
  // load on advance; the flags load only with a valid pass behind them. The lane mask
  // is all ones except in the last pass, where only lanes 0..R-1 work.
  // ---------------------------------------------------------------------------
  reg          ctl_first_s1;
  reg          ctl_last_s1;
  reg          ctl_valid_s2;
  reg          ctl_first_s2;
  reg          ctl_last_s2;
  reg          ctl_valid_s3;
  reg          ctl_last_s3;
  wire [L-1:0] ctl_lane_mask_s1;
  wire [L-1:0] ctl_lane_mask_s2;
  wire [L-1:0] ctl_lane_mask_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_valid_s1 <= 1'b0;
    end else if (ctl_advance) begin
      ctl_valid_s1 <= ctl_issue;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_pass_idx_s1 <= CTL_PASS_FIRST;
      ctl_first_s1    <= 1'b0;
      ctl_last_s1     <= 1'b0;
    end else if (ctl_issue) begin
      ctl_pass_idx_s1 <= ctl_next_pass_s0;
      ctl_first_s1    <= ctl_issue_first;
      ctl_last_s1     <= ctl_issue_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_valid_s2 <= 1'b0;
      ctl_valid_s3 <= 1'b0;
    end else if (ctl_advance) begin
      ctl_valid_s2 <= ctl_valid_s1;
      ctl_valid_s3 <= ctl_valid_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_first_s2 <= 1'b0;
      ctl_last_s2  <= 1'b0;
    end else if (ctl_advance && ctl_valid_s1) begin
      ctl_first_s2 <= ctl_first_s1;
      ctl_last_s2  <= ctl_last_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_acc_first_s3 <= 1'b0;
      ctl_last_s3      <= 1'b0;
    end else if (ctl_advance && ctl_valid_s2) begin
      ctl_acc_first_s3 <= ctl_first_s2;
      ctl_last_s3      <= ctl_last_s2;
    end
  end

  assign ctl_lane_mask_s1 = ctl_last_s1 ? CTL_MASK_LAST : CTL_MASK_ALL;
  assign ctl_lane_mask_s2 = ctl_last_s2 ? CTL_MASK_LAST : CTL_MASK_ALL;
  assign ctl_lane_mask_s3 = ctl_last_s3 ? CTL_MASK_LAST : CTL_MASK_ALL;

  // Lane load enables: advance, the stage's valid bit and the lane mask.
  assign ctl_fetch_en_s1  = {L{ctl_advance && ctl_valid_s1}} & ctl_lane_mask_s1;
  assign ctl_mult_en_s2   = {L{ctl_advance && ctl_valid_s2}} & ctl_lane_mask_s2;
  assign ctl_acc_en_s3    = {L{ctl_advance && ctl_valid_s3}} & ctl_lane_mask_s3;

  // ---------------------------------------------------------------------------
  // Output token. The lane sums hold a complete output after the accumulate of its last
  // pass. Its Qout is taken from the active bank when the last pass is fetched, with the
  // taps: a swap can only happen between two outputs, so every fetch of one output sees
  // the same set. The Qout registers load only with the last pass of an output.
  // ---------------------------------------------------------------------------
  reg [FIR_QW-1:0] ctl_qout_s2;
  reg [FIR_QW-1:0] ctl_qout_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_sum_valid_s4 <= 1'b0;
    end else if (ctl_advance) begin
      ctl_sum_valid_s4 <= ctl_valid_s3 && ctl_last_s3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_qout_s2 <= CTL_QOUT_RST;
    end else if (ctl_advance && ctl_valid_s1 && ctl_last_s1) begin
      ctl_qout_s2 <= bank_qout;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_qout_s3 <= CTL_QOUT_RST;
    end else if (ctl_advance && ctl_valid_s2 && ctl_last_s2) begin
      ctl_qout_s3 <= ctl_qout_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_sum_qout_s4 <= CTL_QOUT_RST;
    end else if (ctl_advance && ctl_valid_s3 && ctl_last_s3) begin
      ctl_sum_qout_s4 <= ctl_qout_s3;
    end
  end

endmodule
