// Stream control of the half-band decimator: the s_axis input buffer, the phase split (an even
// sample enters the even buffer and issues pass 0 of its output, an odd sample enters the odd
// line), the pass sequencer with both write pointers and two read addresses per lane, the lane
// and centre load enables, the per-output token (valid, Qout) down to the lane sums, the
// pipeline advance and the output boundary for the bank swap.
module hbd_stream_ctl #(
    parameter NT     = 23,  // half-band taps, NT = 4K - 1
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // tap width, signed
    parameter BACC   = 40,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 3    // lanes
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    outbuf_ready,
    fa_res_valid,
    bank_qout,
    ctl_advance,
    ctl_swap_ok,
    ctl_even_wr_en,
    ctl_even_wr_addr,
    ctl_odd_wr_en,
    ctl_odd_ptr,
    ctl_wr_data,
    ctl_rd_addr_a_s1,
    ctl_rd_addr_b_s1,
    ctl_pass_idx_s1,
    ctl_fetch_en_s1,
    ctl_mult_en_s2,
    ctl_acc_en_s3,
    ctl_acc_first_s3,
    ctl_centre_en_s1,
    ctl_centre_en_s2,
    ctl_centre_en_s3,
    ctl_sum_valid_s4,
    ctl_sum_qout_s4
);

  `include "hbd_params.vh"

  input wire clk;
  input wire rst_n;
  // s_axis sample input, sample in the low BIN bits
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [HBD_SW-1:0] s_axis_tdata;
  // flow control and the active Qout
  input wire outbuf_ready;
  input wire fa_res_valid;
  input wire [HBD_QW-1:0] bank_qout;
  output wire ctl_advance;
  output wire ctl_swap_ok;
  // admission: the even-buffer write, the odd-line write (its pointer is also the centre
  // read address) and the admitted sample
  output wire ctl_even_wr_en;
  output wire [HBD_EW-1:0] ctl_even_wr_addr;
  output wire ctl_odd_wr_en;
  output reg [HBD_OW-1:0] ctl_odd_ptr;
  output wire [BIN-1:0] ctl_wr_data;
  // read addresses of the issued pass, lane j at [j*EW +: EW]: a the newer, b the older sample
  output wire [L*HBD_EW-1:0] ctl_rd_addr_a_s1;
  output wire [L*HBD_EW-1:0] ctl_rd_addr_b_s1;
  // issued pass
  output reg [HBD_PW-1:0] ctl_pass_idx_s1;
  // lane and centre load enables and the output token
  output wire [L-1:0] ctl_fetch_en_s1;
  output wire [L-1:0] ctl_mult_en_s2;
  output wire [L-1:0] ctl_acc_en_s3;
  output reg ctl_acc_first_s3;
  output wire ctl_centre_en_s1;
  output wire ctl_centre_en_s2;
  output wire ctl_centre_en_s3;
  output reg ctl_sum_valid_s4;
  output reg [HBD_QW-1:0] ctl_sum_qout_s4;

  // Sequencer state, also the testbench's observation points for stalls by pass and phase.
  reg ctl_phase;  // 0: the next sample to admit is even, 1: odd
  reg [HBD_PW-1:0] ctl_next_pass_s0;  // pass to issue next; 0 between outputs
  reg ctl_valid_s1;  // a pass has issued and waits for its fetch

  localparam [HBD_PW-1:0] CTL_PASS_FIRST = 0;
  localparam [HBD_PW-1:0] CTL_PASS_LAST = HBD_P[HBD_PW-1:0] - 1'b1;
  localparam [HBD_EW-1:0] CTL_EVEN_FIRST = 0;
  // 2K - 1, also for 2K = 2^EW
  localparam [HBD_EW-1:0] CTL_EVEN_LAST = HBD_EVEN_N[HBD_EW-1:0] - 1'b1;
  localparam [HBD_OW-1:0] CTL_ODD_FIRST = 0;
  localparam [HBD_OW-1:0] CTL_ODD_LAST = HBD_KC[HBD_OW-1:0] - 1'b1;  // K - 1, also for K = 2^OW
  // Even-buffer depth and the read-address step between passes, one bit wider than an
  // address for the borrow and the carry.
  localparam [HBD_EW:0] CTL_DEPTH = HBD_EVEN_N[HBD_EW:0];
  localparam [HBD_EW:0] CTL_STRIDE = L[HBD_EW:0];
  // All L lanes; no replication, so L = 0 reaches the elaboration check.
  localparam [L-1:0] CTL_MASK_ALL = -1;
  localparam [L-1:0] CTL_MASK_NONE = 0;
  localparam [L-1:0] CTL_MASK_LAST = CTL_MASK_ALL >> (L - HBD_R);  // lanes 0..R-1
  localparam [HBD_QW-1:0] CTL_QOUT_RST = HBD_QOUT_RST[HBD_QW-1:0];

  // ---------------------------------------------------------------------------
  // Input buffer: s_axis_tready comes from its flops; its head is the sample that
  // either write port takes.
  // ---------------------------------------------------------------------------
  wire ctl_in_valid;  // a sample waits for admission
  wire ctl_admit;  // the waiting sample is admitted, to either phase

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
      .out_data (ctl_wr_data)
  );

  // Pad bits above the sample are ignored.
  generate
    if (HBD_SW > BIN) begin : g_pad
      wire [HBD_SW-BIN-1:0] unused_pad_bits;
      assign unused_pad_bits = s_axis_tdata[HBD_SW-1:BIN];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Advance, admission and issue, from registered state only. An even sample waits
  // for the sequencer to be between outputs and issues pass 0; an odd sample needs
  // only its phase, so it goes in alongside the passes of the output before it.
  // ---------------------------------------------------------------------------
  wire ctl_mid_output;  // the next pass to issue belongs to an output already admitted
  wire ctl_even_admit;  // an even sample enters the even buffer, pass 0 issues
  wire ctl_odd_admit;  // an odd sample enters the odd line
  wire ctl_issue;  // a pass issues on this edge
  wire ctl_issue_first;  // ... and it is pass 0
  wire ctl_issue_last;  // ... and it is pass P-1

  assign ctl_advance     = !(fa_res_valid && !outbuf_ready);
  assign ctl_mid_output  = (ctl_next_pass_s0 != CTL_PASS_FIRST);
  assign ctl_even_admit  = ctl_advance && ctl_in_valid && !ctl_phase && !ctl_mid_output;
  assign ctl_odd_admit   = ctl_advance && ctl_in_valid && ctl_phase;
  assign ctl_admit       = ctl_even_admit || ctl_odd_admit;
  assign ctl_issue       = ctl_even_admit || (ctl_advance && ctl_mid_output);
  assign ctl_issue_first = !ctl_mid_output;
  assign ctl_issue_last  = (ctl_next_pass_s0 == CTL_PASS_LAST);
  assign ctl_swap_ok     = ctl_advance && !ctl_mid_output;

  assign ctl_even_wr_en  = ctl_even_admit;
  assign ctl_odd_wr_en   = ctl_odd_admit;

  // ---------------------------------------------------------------------------
  // Phase, pass counter and the two write pointers. The phase changes on an
  // admission and on nothing else, so it survives every stall and every gap.
  // ---------------------------------------------------------------------------
  reg [HBD_EW-1:0] ctl_even_ptr;  // slot that the next even sample takes

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_phase <= 1'b0;
    end else if (ctl_admit) begin
      ctl_phase <= !ctl_phase;
    end
  end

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
      ctl_even_ptr <= CTL_EVEN_FIRST;
    end else if (ctl_even_admit) begin
      if (ctl_even_ptr == CTL_EVEN_LAST) begin
        ctl_even_ptr <= CTL_EVEN_FIRST;
      end else begin
        ctl_even_ptr <= ctl_even_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_odd_ptr <= CTL_ODD_FIRST;
    end else if (ctl_odd_admit) begin
      if (ctl_odd_ptr == CTL_ODD_LAST) begin
        ctl_odd_ptr <= CTL_ODD_FIRST;
      end else begin
        ctl_odd_ptr <= ctl_odd_ptr + 1'b1;
      end
    end
  end

  assign ctl_even_wr_addr = ctl_even_ptr;

  // ---------------------------------------------------------------------------
  // Read addresses, two registers per lane. In pass 0 lane j reads a = (w - j) and
  // b = (w + 1 + j) modulo 2K, where w is the slot written on the same edge; each
  // later pass steps a down and b up by L modulo 2K. One correction by 2K always
  // suffices (L <= K < 2K). The modular arithmetic ends here, in registers, ahead
  // of the read multiplexers.
  // ---------------------------------------------------------------------------
  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx = lane_idx + 1) begin : g_rd_addr
      localparam [HBD_EW:0] CTL_OFS_A = lane_idx;
      localparam [HBD_EW:0] CTL_OFS_B = lane_idx + 1;

      reg  [HBD_EW-1:0] ctl_rd_a_s1;
      reg  [HBD_EW-1:0] ctl_rd_b_s1;
      wire [  HBD_EW:0] ctl_a_first_diff;  // w - j, borrow in the top bit
      wire [HBD_EW-1:0] ctl_a_first_addr;
      wire [  HBD_EW:0] ctl_a_step_diff;  // a - L, borrow in the top bit
      wire [HBD_EW-1:0] ctl_a_step_addr;
      wire [  HBD_EW:0] ctl_b_first_sum;  // w + 1 + j, below 4K
      wire [HBD_EW-1:0] ctl_b_first_addr;
      wire [  HBD_EW:0] ctl_b_step_sum;  // b + L, below 3K
      wire [HBD_EW-1:0] ctl_b_step_addr;

      // A borrow adds 2K back; a sum at or past 2K takes 2K off. Both corrections are
      // modulo 2^EW, which also covers 2K = 2^EW.
      assign ctl_a_first_diff = {1'b0, ctl_even_ptr} - CTL_OFS_A;
      assign ctl_a_first_addr = ctl_a_first_diff[HBD_EW] ?
          ctl_a_first_diff[HBD_EW-1:0] + CTL_DEPTH[HBD_EW-1:0] : ctl_a_first_diff[HBD_EW-1:0];
      assign ctl_a_step_diff = {1'b0, ctl_rd_a_s1} - CTL_STRIDE;
      assign ctl_a_step_addr = ctl_a_step_diff[HBD_EW] ?
          ctl_a_step_diff[HBD_EW-1:0] + CTL_DEPTH[HBD_EW-1:0] : ctl_a_step_diff[HBD_EW-1:0];
      assign ctl_b_first_sum = {1'b0, ctl_even_ptr} + CTL_OFS_B;
      assign ctl_b_first_addr = (ctl_b_first_sum >= CTL_DEPTH) ?
          ctl_b_first_sum[HBD_EW-1:0] - CTL_DEPTH[HBD_EW-1:0] : ctl_b_first_sum[HBD_EW-1:0];
      assign ctl_b_step_sum = {1'b0, ctl_rd_b_s1} + CTL_STRIDE;
      assign ctl_b_step_addr = (ctl_b_step_sum >= CTL_DEPTH) ?
          ctl_b_step_sum[HBD_EW-1:0] - CTL_DEPTH[HBD_EW-1:0] : ctl_b_step_sum[HBD_EW-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctl_rd_a_s1 <= CTL_EVEN_FIRST;
          ctl_rd_b_s1 <= CTL_EVEN_FIRST;
        end else if (ctl_issue) begin
          if (ctl_issue_first) begin
            ctl_rd_a_s1 <= ctl_a_first_addr;
            ctl_rd_b_s1 <= ctl_b_first_addr;
          end else begin
            ctl_rd_a_s1 <= ctl_a_step_addr;
            ctl_rd_b_s1 <= ctl_b_step_addr;
          end
        end
      end

      assign ctl_rd_addr_a_s1[lane_idx*HBD_EW+:HBD_EW] = ctl_rd_a_s1;
      assign ctl_rd_addr_b_s1[lane_idx*HBD_EW+:HBD_EW] = ctl_rd_b_s1;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Issued pass (_s1) and the control pipeline of the lanes and the centre (_s2,
  // _s3). The valid bits load on advance; the flags load only with a valid pass
  // behind them. The lane mask is all ones except in the last pass, where only
  // lanes 0..R-1 work; the centre moves with pass 0.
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
  assign ctl_fetch_en_s1  = (ctl_advance && ctl_valid_s1) ? ctl_lane_mask_s1 : CTL_MASK_NONE;
  assign ctl_mult_en_s2   = (ctl_advance && ctl_valid_s2) ? ctl_lane_mask_s2 : CTL_MASK_NONE;
  assign ctl_acc_en_s3    = (ctl_advance && ctl_valid_s3) ? ctl_lane_mask_s3 : CTL_MASK_NONE;

  // Centre load enables: the fetch, multiply and accumulate stages of pass 0. The
  // fetch reads the odd slot before the edge that may write o(m) into it.
  assign ctl_centre_en_s1 = ctl_advance && ctl_valid_s1 && ctl_first_s1;
  assign ctl_centre_en_s2 = ctl_advance && ctl_valid_s2 && ctl_first_s2;
  assign ctl_centre_en_s3 = ctl_advance && ctl_valid_s3 && ctl_acc_first_s3;

  // ---------------------------------------------------------------------------
  // Output token. The lane sums and the centre hold a complete output after the
  // accumulate of its last pass. Its Qout is taken from the active bank when the
  // last pass is fetched, with the taps: a swap can only happen between two outputs,
  // so every fetch of one output sees the same set. The Qout registers load only
  // with the last pass of an output.
  // ---------------------------------------------------------------------------
  reg [HBD_QW-1:0] ctl_qout_s2;
  reg [HBD_QW-1:0] ctl_qout_s3;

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
