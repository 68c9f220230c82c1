// Formal harness of hbd_stream_ctl: advance and swap_ok, the swap only between outputs, the
// pass sequence and its range, the input buffer, the phase and the admission rules of both
// phases, the even and odd write pointers, both read addresses of every lane, the centre slot,
// the lane and centre load enables stage by stage, the output token, and the hold of every
// stage, the phase and both pointers while advance is low. All inputs are free (any s_axis
// traffic, any fa_res_valid and outbuf_ready, any active Qout). A reference pipeline that
// moves on advance, as in hbd_stream_ctl_chk, gives the expected values; each assertion
// mirrors one in that checker.
module hbd_stream_ctl_formal #(
    parameter NT     = 23,  // half-band taps, NT = 4K - 1
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // tap width, signed
    parameter BACC   = 40,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 3    // lanes
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_axis_tvalid,
    input wire [8*((BIN+7)/8)-1:0] s_axis_tdata,
    input wire                     outbuf_ready,
    input wire                     fa_res_valid,
    input wire [ $clog2(BACC)-1:0] bank_qout
);

  `include "hbd_params.vh"

  localparam [HBD_PW-1:0] PASS_FIRST = 0;
  localparam [HBD_PW-1:0] PASS_LAST = HBD_P - 1;
  localparam [HBD_PW-1:0] PASS_SECOND = (HBD_P > 1) ? 1 : 0;
  localparam [HBD_EW-1:0] EVEN_LAST = HBD_EVEN_N - 1;
  localparam [HBD_OW-1:0] ODD_LAST = HBD_KC - 1;
  localparam [L-1:0] MASK_ALL = {L{1'b1}};
  localparam [L-1:0] MASK_LAST = (1 << HBD_R) - 1;  // lanes 0..R-1
  localparam [1:0] INBUF_DEPTH = 2'd2;

  wire                s_axis_tready;
  wire                ctl_advance;
  wire                ctl_swap_ok;
  wire                ctl_even_wr_en;
  wire [  HBD_EW-1:0] ctl_even_wr_addr;
  wire                ctl_odd_wr_en;
  wire [  HBD_OW-1:0] ctl_odd_ptr;
  wire [     BIN-1:0] ctl_wr_data;
  wire [L*HBD_EW-1:0] ctl_rd_addr_a_s1;
  wire [L*HBD_EW-1:0] ctl_rd_addr_b_s1;
  wire [  HBD_PW-1:0] ctl_pass_idx_s1;
  wire [       L-1:0] ctl_fetch_en_s1;
  wire [       L-1:0] ctl_mult_en_s2;
  wire [       L-1:0] ctl_acc_en_s3;
  wire                ctl_acc_first_s3;
  wire                ctl_centre_en_s1;
  wire                ctl_centre_en_s2;
  wire                ctl_centre_en_s3;
  wire                ctl_sum_valid_s4;
  wire [  HBD_QW-1:0] ctl_sum_qout_s4;

  hbd_stream_ctl #(
      .NT    (NT),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tdata    (s_axis_tdata),
      .outbuf_ready    (outbuf_ready),
      .fa_res_valid    (fa_res_valid),
      .bank_qout       (bank_qout),
      .ctl_advance     (ctl_advance),
      .ctl_swap_ok     (ctl_swap_ok),
      .ctl_even_wr_en  (ctl_even_wr_en),
      .ctl_even_wr_addr(ctl_even_wr_addr),
      .ctl_odd_wr_en   (ctl_odd_wr_en),
      .ctl_odd_ptr     (ctl_odd_ptr),
      .ctl_wr_data     (ctl_wr_data),
      .ctl_rd_addr_a_s1(ctl_rd_addr_a_s1),
      .ctl_rd_addr_b_s1(ctl_rd_addr_b_s1),
      .ctl_pass_idx_s1 (ctl_pass_idx_s1),
      .ctl_fetch_en_s1 (ctl_fetch_en_s1),
      .ctl_mult_en_s2  (ctl_mult_en_s2),
      .ctl_acc_en_s3   (ctl_acc_en_s3),
      .ctl_acc_first_s3(ctl_acc_first_s3),
      .ctl_centre_en_s1(ctl_centre_en_s1),
      .ctl_centre_en_s2(ctl_centre_en_s2),
      .ctl_centre_en_s3(ctl_centre_en_s3),
      .ctl_sum_valid_s4(ctl_sum_valid_s4),
      .ctl_sum_qout_s4 (ctl_sum_qout_s4)
  );

  // Sequencer state, read from the unit (the checker is bound to the same registers).
  wire ctl_phase = dut.ctl_phase;
  wire [HBD_PW-1:0] ctl_next_pass_s0 = dut.ctl_next_pass_s0;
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
  // Reference input buffer (two entries, oldest in slot 0), phase, both write pointers and,
  // per issued output, its even slot and its index modulo K.
  // ---------------------------------------------------------------------------
  wire in_push = s_axis_tvalid && s_axis_tready;
  wire in_pop = ctl_even_wr_en || ctl_odd_wr_en;

  reg [1:0] f_in_count;
  reg [BIN-1:0] f_in_entry0;
  reg [BIN-1:0] f_in_entry1;
  reg f_exp_phase;
  reg [HBD_EW-1:0] f_even_ptr;
  reg [HBD_OW-1:0] f_exp_odd_ptr;
  reg [HBD_OW-1:0] f_out_mod;  // outputs admitted so far, modulo K
  reg [HBD_EW-1:0] f_slot_s1;  // even slot of the output in the issue stage
  reg [HBD_OW-1:0] f_out_mod_s1;  // its index modulo K

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_in_count <= 2'd0;
      f_exp_phase    <= 1'b0;
      f_even_ptr <= {HBD_EW{1'b0}};
      f_exp_odd_ptr  <= {HBD_OW{1'b0}};
      f_out_mod  <= {HBD_OW{1'b0}};
    end else begin
      f_in_count <= f_in_count + {1'b0, in_push} - {1'b0, in_pop};
      if (in_pop) begin
        f_exp_phase <= !f_exp_phase;
      end
      if (ctl_even_wr_en) begin
        f_even_ptr <= (f_even_ptr == EVEN_LAST) ? {HBD_EW{1'b0}} : f_even_ptr + 1'b1;
        f_out_mod  <= (f_out_mod == ODD_LAST) ? {HBD_OW{1'b0}} : f_out_mod + 1'b1;
      end
      if (ctl_odd_wr_en) begin
        f_exp_odd_ptr <= (f_exp_odd_ptr == ODD_LAST) ? {HBD_OW{1'b0}} : f_exp_odd_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_pop) begin
      f_in_entry0 <= f_in_entry1;
    end
    if (ctl_even_wr_en) begin
      f_slot_s1    <= f_even_ptr;
      f_out_mod_s1 <= f_out_mod;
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
  // Expected read slots of every lane: lane j of pass p serves k = p*L + j and reads
  // (w - k) and (w + 1 + k) modulo 2K; k < P*L < 2K, so one correction by 2K suffices
  // (a second one is kept for safety). Lane j works in pass p when k < K.
  // ---------------------------------------------------------------------------
  reg [L*HBD_EW-1:0] f_rd_a;
  reg [L*HBD_EW-1:0] f_rd_b;
  reg [L-1:0] f_lane_used;
  integer lane;
  integer f_tap;
  integer f_slot_a;
  integer f_slot_b;

  always @(*) begin
    f_rd_a      = {L * HBD_EW{1'b0}};
    f_rd_b      = {L * HBD_EW{1'b0}};
    f_lane_used = {L{1'b0}};
    for (lane = 0; lane < L; lane = lane + 1) begin
      f_tap    = ctl_pass_idx_s1;
      f_tap    = f_tap * L + lane;
      f_slot_a = f_slot_s1;
      f_slot_a = f_slot_a - f_tap;
      f_slot_b = f_slot_s1;
      f_slot_b = f_slot_b + 1 + f_tap;
      if (f_slot_a < 0) begin
        f_slot_a = f_slot_a + HBD_EVEN_N;
      end
      if (f_slot_a < 0) begin
        f_slot_a = f_slot_a + HBD_EVEN_N;
      end
      if (f_slot_b >= HBD_EVEN_N) begin
        f_slot_b = f_slot_b - HBD_EVEN_N;
      end
      if (f_slot_b >= HBD_EVEN_N) begin
        f_slot_b = f_slot_b - HBD_EVEN_N;
      end
      f_rd_a[lane*HBD_EW+:HBD_EW] = f_slot_a;
      f_rd_b[lane*HBD_EW+:HBD_EW] = f_slot_b;
      f_lane_used[lane] = (f_tap < HBD_K);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference lane-enable, centre and token pipeline: the fetch mask from the issued pass,
  // then the same mask one and two advancing edges later; pass 0 marks the centre.
  // ---------------------------------------------------------------------------
  wire [HBD_PW-1:0] next_pass_step = (ctl_next_pass_s0 == PASS_LAST) ? PASS_FIRST :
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
  reg [HBD_QW-1:0] f_qout_s2;
  reg [HBD_QW-1:0] f_qout_s3;
  reg [HBD_QW-1:0] f_qout_s4;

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
  reg f_prev_even_wr_en;
  reg [HBD_PW-1:0] f_prev_next_pass;
  reg [HBD_PW-1:0] f_prev_next_step;
  reg f_prev_valid_s1;
  reg [HBD_PW-1:0] f_prev_pass_idx;
  reg [L*HBD_EW-1:0] f_prev_rd_a;
  reg [L*HBD_EW-1:0] f_prev_rd_b;
  reg f_prev_phase;
  reg [HBD_EW-1:0] f_prev_even_addr;
  reg [HBD_OW-1:0] f_prev_odd_ptr;
  reg f_prev_sum_valid;
  reg [HBD_QW-1:0] f_prev_sum_qout;

  always @(posedge clk) begin
    f_prev_rst_n       <= rst_n;
    f_prev_advance     <= ctl_advance;
    f_prev_at_boundary <= at_boundary;
    f_prev_even_wr_en  <= ctl_even_wr_en;
    f_prev_next_pass   <= ctl_next_pass_s0;
    f_prev_next_step   <= next_pass_step;
    f_prev_valid_s1    <= ctl_valid_s1;
    f_prev_pass_idx    <= ctl_pass_idx_s1;
    f_prev_rd_a        <= ctl_rd_addr_a_s1;
    f_prev_rd_b        <= ctl_rd_addr_b_s1;
    f_prev_phase       <= ctl_phase;
    f_prev_even_addr   <= ctl_even_wr_addr;
    f_prev_odd_ptr     <= ctl_odd_ptr;
    f_prev_sum_valid   <= ctl_sum_valid_s4;
    f_prev_sum_qout    <= ctl_sum_qout_s4;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;
  wire f_prev_issue_mid = f_prev_advance && !f_prev_at_boundary;
  wire f_prev_issue_first = f_prev_advance && f_prev_at_boundary && f_prev_even_wr_en;
  wire f_prev_no_issue = f_prev_advance && f_prev_at_boundary && !f_prev_even_wr_en;

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      // Advance, the swap point and the pass range.
      f_advance : assert (ctl_advance == !(fa_res_valid && !outbuf_ready));
      f_swap_ok : assert (ctl_swap_ok == (ctl_advance && at_boundary));
      if (ctl_swap_ok && ctl_valid_s1) begin
        f_swap_between_outputs : assert (ctl_pass_idx_s1 == PASS_LAST);
      end
      f_next_pass_range : assert (ctl_next_pass_s0 <= PASS_LAST);
      f_pass_idx_range : assert (ctl_pass_idx_s1 <= PASS_LAST);
      // Input buffer, phase and admission.
      f_in_count_range : assert (f_in_count <= INBUF_DEPTH);
      f_phase : assert (ctl_phase == f_exp_phase);
      if (ctl_even_wr_en) begin
        f_even_admit_rule : assert (ctl_advance && !ctl_phase && at_boundary && f_in_count != 2'd0);
      end
      if (ctl_odd_wr_en) begin
        f_odd_admit_rule : assert (ctl_advance && ctl_phase && f_in_count != 2'd0);
      end
      if (ctl_advance && f_in_count != 2'd0 && (ctl_phase || at_boundary)) begin
        f_admit_no_idle : assert (in_pop);
      end
      if (in_pop) begin
        f_admit_data : assert (ctl_wr_data == f_in_entry0);
      end
      // Write pointers: 0 after reset, +1 modulo 2K and K; the centre slot m mod K.
      if (ctl_even_wr_en) begin
        f_even_wr_addr : assert (ctl_even_wr_addr == f_even_ptr);
      end
      f_even_addr_range : assert (ctl_even_wr_addr <= EVEN_LAST);
      f_odd_ptr : assert (ctl_odd_ptr == f_exp_odd_ptr);
      f_odd_ptr_range : assert (ctl_odd_ptr <= ODD_LAST);
      if (ctl_centre_en_s1) begin
        f_centre_slot : assert (ctl_odd_ptr == f_out_mod_s1);
      end
      // Lane enables: the mask of the issued pass (lanes 0..R-1 in the last, all otherwise),
      // carried one and two advancing edges on; the centre enables with pass 0; all gated
      // by advance.
      f_fetch_en : assert (ctl_fetch_en_s1 == (ctl_advance ? fetch_mask : {L{1'b0}}));
      f_mult_en : assert (ctl_mult_en_s2 == (ctl_advance ? f_mask_s2 : {L{1'b0}}));
      f_acc_en : assert (ctl_acc_en_s3 == (ctl_advance ? f_mask_s3 : {L{1'b0}}));
      if (ctl_acc_en_s3 != {L{1'b0}}) begin
        f_acc_first : assert (ctl_acc_first_s3 == f_first_s3);
      end
      f_centre_en_s1 : assert (ctl_centre_en_s1 == fetch_first);
      f_centre_en_s2 : assert (ctl_centre_en_s2 == (ctl_advance && f_first_s2));
      f_centre_en_s3 : assert (ctl_centre_en_s3 == (ctl_advance && f_first_s3));
      if (ctl_fetch_en_s1 != {L{1'b0}} || ctl_mult_en_s2 != {L{1'b0}} ||
          ctl_acc_en_s3 != {L{1'b0}} || ctl_centre_en_s1 || ctl_centre_en_s2 ||
          ctl_centre_en_s3) begin
        f_enables_need_advance : assert (ctl_advance);
      end
      f_sum_valid : assert (ctl_sum_valid_s4 == f_sum_valid_s4);
      if (ctl_sum_valid_s4) begin
        f_sum_qout : assert (ctl_sum_qout_s4 == f_qout_s4);
      end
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
        assert (ctl_pass_idx_s1 == f_prev_pass_idx && ctl_rd_addr_a_s1 == f_prev_rd_a &&
            ctl_rd_addr_b_s1 == f_prev_rd_b);
      end
      if (!f_prev_advance) begin
        f_stall_holds :
        assert (ctl_next_pass_s0 == f_prev_next_pass && ctl_valid_s1 == f_prev_valid_s1 &&
            ctl_pass_idx_s1 == f_prev_pass_idx && ctl_rd_addr_a_s1 == f_prev_rd_a &&
            ctl_rd_addr_b_s1 == f_prev_rd_b && ctl_phase == f_prev_phase &&
            ctl_even_wr_addr == f_prev_even_addr && ctl_odd_ptr == f_prev_odd_ptr &&
            ctl_sum_valid_s4 == f_prev_sum_valid && ctl_sum_qout_s4 == f_prev_sum_qout);
      end
    end
    if (f_release) begin
      f_idle_at_release :
      assert (!s_axis_tready && !ctl_valid_s1 && at_boundary && !ctl_phase && !ctl_sum_valid_s4);
    end
  end

  // Read addresses: lane j of pass p reads (w - k) and (w + 1 + k) mod 2K, k = p*L + j, on
  // every lane that works in the pass, and never beyond 2K-1 on any lane.
  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx = lane_idx + 1) begin : g_lane
      always @(*) begin
        if (f_live) begin
          if (ctl_valid_s1 && f_lane_used[lane_idx]) begin
            f_rd_addr_a :
            assert (ctl_rd_addr_a_s1[lane_idx*HBD_EW+:HBD_EW] == f_rd_a[lane_idx*HBD_EW+:HBD_EW]);
            f_rd_addr_b :
            assert (ctl_rd_addr_b_s1[lane_idx*HBD_EW+:HBD_EW] == f_rd_b[lane_idx*HBD_EW+:HBD_EW]);
          end
          f_rd_addr_range :
          assert (ctl_rd_addr_a_s1[lane_idx*HBD_EW+:HBD_EW] <= EVEN_LAST &&
              ctl_rd_addr_b_s1[lane_idx*HBD_EW+:HBD_EW] <= EVEN_LAST);
        end
      end
    end
  endgenerate

  // Reachability of the proved behaviour (cover task): a stall at the last pass with an odd
  // sample due, an odd admission in the middle of an output, an even sample waiting for the
  // boundary, the ragged last-pass mask, back-to-back outputs, a swap point with the last
  // pass waiting for its fetch, both pointers wrapping and a complete output token.
  reg f_prev_fetch_last;

  always @(posedge clk) begin
    f_prev_fetch_last <= fetch_last;
  end

  always @(*) begin
    if (f_live) begin
      c_stall_last :
      cover (!ctl_advance && ctl_valid_s1 && ctl_pass_idx_s1 == PASS_LAST && ctl_phase);
      c_odd_mid_output : cover (ctl_odd_wr_en && !at_boundary);
      c_even_waits : cover (ctl_advance && !ctl_phase && !at_boundary && f_in_count != 2'd0);
      c_fetch_last : cover (fetch_last && ctl_fetch_en_s1 == MASK_LAST);
      c_back_to_back :
      cover (f_live2 && f_prev_fetch_last && ctl_valid_s1 && ctl_pass_idx_s1 == PASS_FIRST);
      c_swap_last_waiting : cover (ctl_swap_ok && ctl_valid_s1);
      c_even_ptr_wrap : cover (ctl_even_wr_en && f_even_ptr == EVEN_LAST);
      c_odd_ptr_wrap : cover (ctl_odd_wr_en && f_exp_odd_ptr == ODD_LAST);
      c_sum_valid : cover (ctl_sum_valid_s4);
    end
  end

endmodule
