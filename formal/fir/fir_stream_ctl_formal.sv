// Formal harness of fir_stream_ctl: advance and swap_ok, the pass sequence and its range, the
// input buffer and admission, the write pointer and the per-lane read addresses, the lane
// load enables with the ragged last pass, the output token, and the hold of every stage while
// advance is low. All inputs are free (any s_axis traffic, any fa_res_valid and outbuf_ready,
// any active Qout). A reference pipeline that moves on advance, as in fir_stream_ctl_chk,
// gives the expected values; each assertion mirrors one in that checker.
module fir_stream_ctl_formal #(
    parameter N      = 32,  // taps
    parameter BIN    = 8,   // input sample width, signed
    parameter BCOEFF = 12,  // tap width, signed
    parameter BACC   = 24,  // accumulator width
    parameter BOUT   = 12,  // output sample width, signed
    parameter L      = 4    // MAC lanes
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_axis_tvalid,
    input wire [8*((BIN+7)/8)-1:0] s_axis_tdata,
    input wire                     outbuf_ready,
    input wire                     fa_res_valid,
    input wire [ $clog2(BACC)-1:0] bank_qout
);

  `include "fir_params.vh"

  localparam [FIR_PW-1:0] PASS_FIRST = 0;
  localparam [FIR_PW-1:0] PASS_LAST = FIR_P - 1;
  localparam [FIR_PW-1:0] PASS_SECOND = (FIR_P > 1) ? 1 : 0;
  localparam [FIR_AW-1:0] ADDR_LAST = N - 1;
  localparam [L-1:0] MASK_ALL = {L{1'b1}};
  localparam [L-1:0] MASK_LAST = (1 << FIR_R) - 1;  // lanes 0..R-1
  localparam [1:0] INBUF_DEPTH = 2'd2;

  wire                s_axis_tready;
  wire                ctl_advance;
  wire                ctl_swap_ok;
  wire                ctl_buf_wr_en;
  wire [  FIR_AW-1:0] ctl_buf_wr_addr;
  wire [     BIN-1:0] ctl_buf_wr_data;
  wire [L*FIR_AW-1:0] ctl_buf_rd_addr_s1;
  wire [  FIR_PW-1:0] ctl_pass_idx_s1;
  wire [       L-1:0] ctl_fetch_en_s1;
  wire [       L-1:0] ctl_mult_en_s2;
  wire [       L-1:0] ctl_acc_en_s3;
  wire                ctl_acc_first_s3;
  wire                ctl_sum_valid_s4;
  wire [  FIR_QW-1:0] ctl_sum_qout_s4;

  fir_stream_ctl #(
      .N     (N),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .outbuf_ready      (outbuf_ready),
      .fa_res_valid      (fa_res_valid),
      .bank_qout         (bank_qout),
      .ctl_advance       (ctl_advance),
      .ctl_swap_ok       (ctl_swap_ok),
      .ctl_buf_wr_en     (ctl_buf_wr_en),
      .ctl_buf_wr_addr   (ctl_buf_wr_addr),
      .ctl_buf_wr_data   (ctl_buf_wr_data),
      .ctl_buf_rd_addr_s1(ctl_buf_rd_addr_s1),
      .ctl_pass_idx_s1   (ctl_pass_idx_s1),
      .ctl_fetch_en_s1   (ctl_fetch_en_s1),
      .ctl_mult_en_s2    (ctl_mult_en_s2),
      .ctl_acc_en_s3     (ctl_acc_en_s3),
      .ctl_acc_first_s3  (ctl_acc_first_s3),
      .ctl_sum_valid_s4  (ctl_sum_valid_s4),
      .ctl_sum_qout_s4   (ctl_sum_qout_s4)
  );

  // Sequencer state, read from the unit (the checker is bound to the same registers).
  wire [FIR_PW-1:0] ctl_next_pass_s0 = dut.ctl_next_pass_s0;
  wire ctl_valid_s1 = dut.ctl_valid_s1;

  // Reset is asserted in the first cycle; afterwards it is free.
  reg f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference input buffer (two entries, oldest in slot 0) and write pointer.
  // ---------------------------------------------------------------------------
  wire in_push = s_axis_tvalid && s_axis_tready;
  wire in_pop = ctl_buf_wr_en;

  reg [1:0] f_in_count;
  reg [BIN-1:0] f_in_entry0;
  reg [BIN-1:0] f_in_entry1;
  reg [FIR_AW-1:0] f_wptr;
  reg [FIR_AW-1:0] f_slot_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_in_count <= 2'd0;
      f_wptr     <= {FIR_AW{1'b0}};
    end else begin
      f_in_count <= f_in_count + {1'b0, in_push} - {1'b0, in_pop};
      if (in_pop) begin
        f_wptr <= (f_wptr == ADDR_LAST) ? {FIR_AW{1'b0}} : f_wptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_pop) begin
      f_in_entry0 <= f_in_entry1;
      f_slot_s1   <= f_wptr;
    end
    if (in_push) begin
      if (f_in_count == 2'd0 || (f_in_count == 2'd1 && in_pop)) begin
        f_in_entry0 <= s_axis_tdata[BIN-1:0];
      end else begin
        f_in_entry1 <= s_axis_tdata[BIN-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected read slot of every lane: (w - p*L - j) mod N, with p*L + j < 2N, so at most
  // two wraps; and whether lane j works in pass p (p*L + j < N).
  // ---------------------------------------------------------------------------
  reg [L*FIR_AW-1:0] f_rd_slot;
  reg [L-1:0] f_lane_used;
  integer lane;
  integer f_back;
  integer f_pass;

  always @(*) begin
    f_rd_slot   = {L * FIR_AW{1'b0}};
    f_lane_used = {L{1'b0}};
    for (lane = 0; lane < L; lane = lane + 1) begin
      f_pass = ctl_pass_idx_s1;
      f_back = f_slot_s1;
      f_back = f_back - f_pass * L - lane;
      if (f_back < 0) begin
        f_back = f_back + N;
      end
      if (f_back < 0) begin
        f_back = f_back + N;
      end
      f_rd_slot[lane*FIR_AW+:FIR_AW] = f_back;
      f_lane_used[lane] = (f_pass * L + lane < N);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference lane-enable and token pipeline: the fetch mask from the issued pass, then the
  // same mask one and two advancing edges later.
  // ---------------------------------------------------------------------------
  wire [FIR_PW-1:0] next_pass_step = (ctl_next_pass_s0 == PASS_LAST) ? PASS_FIRST :
      ctl_next_pass_s0 + 1'b1;
  wire at_boundary = (ctl_next_pass_s0 == PASS_FIRST);
  wire [L-1:0] fetch_mask = !ctl_valid_s1 ? {L{1'b0}} :
      (ctl_pass_idx_s1 == PASS_LAST) ? MASK_LAST : MASK_ALL;
  wire fetch = ctl_advance && ctl_valid_s1;
  wire fetch_first = fetch && (ctl_pass_idx_s1 == PASS_FIRST);
  wire fetch_last = fetch && (ctl_pass_idx_s1 == PASS_LAST);

  reg [L-1:0] f_mask_s2;
  reg [L-1:0] f_mask_s3;
  reg f_first_s2;
  reg f_first_s3;
  reg f_last_s2;
  reg f_last_s3;
  reg f_sum_valid_s4;
  reg [FIR_QW-1:0] f_qout_s2;
  reg [FIR_QW-1:0] f_qout_s3;
  reg [FIR_QW-1:0] f_qout_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_mask_s2      <= {L{1'b0}};
      f_mask_s3      <= {L{1'b0}};
      f_first_s2     <= 1'b0;
      f_first_s3     <= 1'b0;
      f_last_s2      <= 1'b0;
      f_last_s3      <= 1'b0;
      f_sum_valid_s4 <= 1'b0;
    end else if (ctl_advance) begin
      f_mask_s2      <= fetch_mask;
      f_mask_s3      <= f_mask_s2;
      f_first_s2     <= fetch_first;
      f_first_s3     <= f_first_s2;
      f_last_s2      <= fetch_last;
      f_last_s3      <= f_last_s2;
      f_sum_valid_s4 <= f_last_s3;
    end
  end

  always @(posedge clk) begin
    if (ctl_advance) begin
      f_qout_s2 <= bank_qout;
      f_qout_s3 <= f_qout_s2;
      if (f_last_s3) begin
        f_qout_s4 <= f_qout_s3;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past.
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg f_prev_advance;
  reg f_prev_at_boundary;
  reg f_prev_wr_en;
  reg [FIR_PW-1:0] f_prev_next_pass;
  reg [FIR_PW-1:0] f_prev_next_step;
  reg f_prev_valid_s1;
  reg [FIR_PW-1:0] f_prev_pass_idx;
  reg [L*FIR_AW-1:0] f_prev_rd_addr;
  reg f_prev_sum_valid;
  reg [FIR_QW-1:0] f_prev_sum_qout;

  always @(posedge clk) begin
    f_prev_rst_n       <= rst_n;
    f_prev_advance     <= ctl_advance;
    f_prev_at_boundary <= at_boundary;
    f_prev_wr_en       <= ctl_buf_wr_en;
    f_prev_next_pass   <= ctl_next_pass_s0;
    f_prev_next_step   <= next_pass_step;
    f_prev_valid_s1    <= ctl_valid_s1;
    f_prev_pass_idx    <= ctl_pass_idx_s1;
    f_prev_rd_addr     <= ctl_buf_rd_addr_s1;
    f_prev_sum_valid   <= ctl_sum_valid_s4;
    f_prev_sum_qout    <= ctl_sum_qout_s4;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;
  wire f_prev_issue_mid = f_prev_advance && !f_prev_at_boundary;
  wire f_prev_issue_first = f_prev_advance && f_prev_at_boundary && f_prev_wr_en;
  wire f_prev_no_issue = f_prev_advance && f_prev_at_boundary && !f_prev_wr_en;

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      // Advance, swap point and the pass range.
      f_advance : assert (ctl_advance == !(fa_res_valid && !outbuf_ready));
      f_swap_ok : assert (ctl_swap_ok == (ctl_advance && at_boundary));
      f_next_pass_range : assert (ctl_next_pass_s0 <= PASS_LAST);
      f_pass_idx_range : assert (ctl_pass_idx_s1 <= PASS_LAST);
      // Input buffer and admission.
      f_in_count_range : assert (f_in_count <= INBUF_DEPTH);
      f_tready_not_full : assert (!s_axis_tready || f_in_count < INBUF_DEPTH);
      f_admit_needs_sample : assert (!ctl_buf_wr_en || f_in_count != 2'd0);
      f_admit_at_boundary : assert (!ctl_buf_wr_en || (ctl_advance && at_boundary));
      f_admit_no_idle :
      assert (!(ctl_advance && at_boundary && f_in_count != 2'd0) || ctl_buf_wr_en);
      f_admit_data : assert (!ctl_buf_wr_en || ctl_buf_wr_data == f_in_entry0);
      f_wr_addr : assert (!ctl_buf_wr_en || ctl_buf_wr_addr == f_wptr);
      f_wr_addr_range : assert (ctl_buf_wr_addr <= ADDR_LAST);
      // Lane enables: the mask of the issued pass (lanes 0..R-1 in the last, all otherwise),
      // carried one and two advancing edges on, each gated by advance.
      f_fetch_en : assert (ctl_fetch_en_s1 == (ctl_advance ? fetch_mask : {L{1'b0}}));
      f_mult_en : assert (ctl_mult_en_s2 == (ctl_advance ? f_mask_s2 : {L{1'b0}}));
      f_acc_en : assert (ctl_acc_en_s3 == (ctl_advance ? f_mask_s3 : {L{1'b0}}));
      f_enables_need_advance :
      assert (ctl_advance || (ctl_fetch_en_s1 == 0 && ctl_mult_en_s2 == 0 && ctl_acc_en_s3 == 0));
      f_acc_first : assert (ctl_acc_en_s3 == 0 || ctl_acc_first_s3 == f_first_s3);
      f_sum_valid : assert (ctl_sum_valid_s4 == f_sum_valid_s4);
      f_sum_qout : assert (!ctl_sum_valid_s4 || ctl_sum_qout_s4 == f_qout_s4);
    end
    if (f_live2) begin
      f_tready : assert (s_axis_tready == (f_in_count < INBUF_DEPTH));
      if (f_prev_issue_mid) begin
        f_issue_next :
        assert (ctl_valid_s1 && ctl_pass_idx_s1 == f_prev_next_pass &&
            ctl_next_pass_s0 == f_prev_next_step);
      end
      if (f_prev_issue_first) begin
        f_issue_first :
        assert (ctl_valid_s1 && ctl_pass_idx_s1 == PASS_FIRST && ctl_next_pass_s0 == PASS_SECOND);
      end
      if (f_prev_no_issue) begin
        f_issue_idle : assert (!ctl_valid_s1 && ctl_next_pass_s0 == PASS_FIRST);
        f_idle_holds :
        assert (ctl_pass_idx_s1 == f_prev_pass_idx && ctl_buf_rd_addr_s1 == f_prev_rd_addr);
      end
      if (!f_prev_advance) begin
        f_stall_holds :
        assert (ctl_next_pass_s0 == f_prev_next_pass &&
            ctl_valid_s1 == f_prev_valid_s1 && ctl_pass_idx_s1 == f_prev_pass_idx &&
            ctl_buf_rd_addr_s1 == f_prev_rd_addr && ctl_sum_valid_s4 == f_prev_sum_valid &&
            ctl_sum_qout_s4 == f_prev_sum_qout);
      end
    end
    if (f_release) begin
      f_idle_at_release :
      assert (!s_axis_tready && !ctl_valid_s1 && at_boundary && !ctl_sum_valid_s4);
    end
  end

  // Read addresses: lane j of pass p reads slot (w - p*L - j) mod N, and never beyond N-1.
  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx = lane_idx + 1) begin : g_lane
      always @(*) begin
        if (f_live) begin
          if (ctl_valid_s1 && f_lane_used[lane_idx]) begin
            f_rd_addr :
            assert (ctl_buf_rd_addr_s1[lane_idx*FIR_AW+:FIR_AW] ==
                f_rd_slot[lane_idx*FIR_AW+:FIR_AW]);
          end
          f_rd_addr_range : assert (ctl_buf_rd_addr_s1[lane_idx*FIR_AW+:FIR_AW] <= ADDR_LAST);
        end
      end
    end
  endgenerate

  // Reachability of the proved behaviour (cover task): a stall at the last pass, the
  // ragged last-pass mask in use, and back-to-back outputs.
  reg f_prev_fetch_last;

  always @(posedge clk) begin
    f_prev_fetch_last <= fetch_last;
  end

  always @(*) begin
    if (f_live) begin
      c_stall_last : cover (!ctl_advance && ctl_valid_s1 && ctl_pass_idx_s1 == PASS_LAST);
      c_fetch_last : cover (fetch_last && ctl_fetch_en_s1 == MASK_LAST);
      c_back_to_back :
      cover (f_live2 && f_prev_fetch_last && ctl_valid_s1 && ctl_pass_idx_s1 == PASS_FIRST);
      c_sum_valid : cover (ctl_sum_valid_s4);
    end
  end

endmodule
