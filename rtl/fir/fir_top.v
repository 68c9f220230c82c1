// Folded fixed-point FIR filter core: AXI4-Stream samples in and out, AXI4-Lite taps.
// Top level: the final ports and parameters, the elaboration checks and the wiring of the
// units; it holds no logic of its own. See doc/fir/spec.rst.
module fir_top #(
    parameter N      = 32,  // taps
    parameter BIN    = 8,   // input sample width, signed
    parameter BCOEFF = 12,  // tap width, signed
    parameter BACC   = 24,  // accumulator width
    parameter BOUT   = 12,  // output sample width, signed
    parameter L      = 4    // MAC lanes
) (
    input  wire                      aclk,
    input  wire                      aresetn,
    // AXI4-Stream sample input, sample in the low BIN bits
    input  wire                      s_axis_tvalid,
    output wire                      s_axis_tready,
    input  wire [ 8*((BIN+7)/8)-1:0] s_axis_tdata,
    // AXI4-Stream filtered output, sign-extended to whole bytes
    output wire                      m_axis_tvalid,
    input  wire                      m_axis_tready,
    output wire [8*((BOUT+7)/8)-1:0] m_axis_tdata,
    // AXI4-Lite register slave
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [              11:0] s_axil_awaddr,
    input  wire [               2:0] s_axil_awprot,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    input  wire [              31:0] s_axil_wdata,
    input  wire [               3:0] s_axil_wstrb,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    output wire [               1:0] s_axil_bresp,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    input  wire [              11:0] s_axil_araddr,
    input  wire [               2:0] s_axil_arprot,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,
    output wire [              31:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp
);

  `include "fir_params.vh"

  // ---------------------------------------------------------------------------
  // Elaboration checks. Verilog-2005 has no elaboration-time $error: an illegal
  // set instantiates a module that does not exist, named after the broken rule,
  // so every tool stops with that name in its message.
  // ---------------------------------------------------------------------------
  generate
    if (N < 2 || N > 256) begin : g_chk_n
      fir_illegal_n_out_of_range u_fir_illegal_n_out_of_range ();
    end
    if (L < 1 || L > 16) begin : g_chk_l
      fir_illegal_l_out_of_range u_fir_illegal_l_out_of_range ();
    end
    if (L > N) begin : g_chk_l_n
      fir_illegal_l_greater_than_n u_fir_illegal_l_greater_than_n ();
    end
    if (BIN < 2 || BIN > 16) begin : g_chk_bin
      fir_illegal_bin_out_of_range u_fir_illegal_bin_out_of_range ();
    end
    if (BCOEFF < 2 || BCOEFF > 16) begin : g_chk_bcoeff
      fir_illegal_bcoeff_out_of_range u_fir_illegal_bcoeff_out_of_range ();
    end
    if (BACC < BIN + BCOEFF) begin : g_chk_bacc_min
      fir_illegal_bacc_below_bin_plus_bcoeff u_fir_illegal_bacc_below_bin_plus_bcoeff ();
    end
    if (BACC > 40) begin : g_chk_bacc_max
      fir_illegal_bacc_out_of_range u_fir_illegal_bacc_out_of_range ();
    end
    if (BOUT < 2 || BOUT > 32) begin : g_chk_bout
      fir_illegal_bout_out_of_range u_fir_illegal_bout_out_of_range ();
    end
    if (BOUT > BACC) begin : g_chk_bout_bacc
      fir_illegal_bout_greater_than_bacc u_fir_illegal_bout_greater_than_bacc ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Nets between the units, named after the unit that drives them.
  // ---------------------------------------------------------------------------
  wire                rst_n;  // synchronised reset

  wire                regs_commit_start;
  wire [N*BCOEFF-1:0] regs_shadow_taps;
  wire [  FIR_QW-1:0] regs_shadow_qout;

  wire                cc_busy;
  wire                cc_rejected;
  wire                cc_swap;

  wire [L*BCOEFF-1:0] bank_taps_s1;
  wire [  FIR_QW-1:0] bank_qout;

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

  wire [   L*BIN-1:0] sbuf_rd_data_s1;

  wire [  L*BACC-1:0] lane_acc_s4;

  wire                fa_res_valid;
  wire [  FIR_MW-1:0] fa_res_data;
  // The core has no saturation flag (no STATUS.SAT): the final adder's clamp flag is not read.
  wire                unused_fa_res_sat;

  wire                outbuf_ready;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  dsp_reset_sync u_reset_sync (
      .clk       (aclk),
      .arst_n    (aresetn),
      .rst_n_sync(rst_n)
  );

  fir_axil_regs #(
      .N     (N),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_axil_regs (
      .clk              (aclk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .cc_busy          (cc_busy),
      .cc_rejected      (cc_rejected),
      .regs_commit_start(regs_commit_start),
      .regs_shadow_taps (regs_shadow_taps),
      .regs_shadow_qout (regs_shadow_qout)
  );

  // Commit check: S = sum |b_i| over the N shadow taps, accepted if S < 2^(BACC-BIN).
  dsp_commit_check #(
      .NWORDS     (N),
      .WORD_W     (BCOEFF),
      .WEIGHT_LOG2(0),
      .FIXED_EN   (0),
      .FIXED_LOG2 (0),
      .BOUND_LOG2 (BACC - BIN)
  ) u_commit_check (
      .clk         (aclk),
      .rst_n       (rst_n),
      .commit_start(regs_commit_start),
      .shadow_words(regs_shadow_taps),
      .swap_ok     (ctl_swap_ok),
      .busy        (cc_busy),
      .rejected    (cc_rejected),
      .swap        (cc_swap)
  );

  // Active bank: N taps read by the L lanes, pass by pass.
  dsp_coeff_bank #(
      .NTAPS   (N),
      .BCOEFF  (BCOEFF),
      .QW      (FIR_QW),
      .QOUT_RST(FIR_QOUT_RST),
      .L       (L)
  ) u_coeff_bank (
      .clk        (aclk),
      .rst_n      (rst_n),
      .shadow_taps(regs_shadow_taps),
      .shadow_qout(regs_shadow_qout),
      .swap       (cc_swap),
      .pass_idx_s1(ctl_pass_idx_s1),
      .taps_s1    (bank_taps_s1),
      .qout       (bank_qout)
  );

  fir_stream_ctl #(
      .N     (N),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_stream_ctl (
      .clk               (aclk),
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

  fir_sample_buf #(
      .N     (N),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_sample_buf (
      .clk               (aclk),
      .rst_n             (rst_n),
      .ctl_buf_wr_en     (ctl_buf_wr_en),
      .ctl_buf_wr_addr   (ctl_buf_wr_addr),
      .ctl_buf_wr_data   (ctl_buf_wr_data),
      .ctl_buf_rd_addr_s1(ctl_buf_rd_addr_s1),
      .sbuf_rd_data_s1   (sbuf_rd_data_s1)
  );

  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx = lane_idx + 1) begin : g_lane
      fir_lane #(
          .N     (N),
          .BIN   (BIN),
          .BCOEFF(BCOEFF),
          .BACC  (BACC),
          .BOUT  (BOUT),
          .L     (L)
      ) u_lane (
          .clk             (aclk),
          .ctl_fetch_en_s1 (ctl_fetch_en_s1[lane_idx]),
          .sbuf_rd_data_s1 (sbuf_rd_data_s1[lane_idx*BIN+:BIN]),
          .bank_tap_s1     (bank_taps_s1[lane_idx*BCOEFF+:BCOEFF]),
          .ctl_mult_en_s2  (ctl_mult_en_s2[lane_idx]),
          .ctl_acc_en_s3   (ctl_acc_en_s3[lane_idx]),
          .ctl_acc_first_s3(ctl_acc_first_s3),
          .lane_acc_s4     (lane_acc_s4[lane_idx*BACC+:BACC])
      );
    end
  endgenerate

  // Final adder: the tree over the L lane sums, round and saturate.
  dsp_final_add #(
      .NIN (L),
      .BACC(BACC),
      .BOUT(BOUT)
  ) u_final_add (
      .clk      (aclk),
      .rst_n    (rst_n),
      .advance  (ctl_advance),
      .sum_valid(ctl_sum_valid_s4),
      .sum_qout (ctl_sum_qout_s4),
      .sums     (lane_acc_s4),
      .res_valid(fa_res_valid),
      .res_data (fa_res_data),
      .res_sat  (unused_fa_res_sat)
  );

  // Output buffer: m_axis_tvalid and m_axis_tdata come straight from its flops.
  dsp_skid_buf #(
      .WIDTH(FIR_MW)
  ) u_out_buf (
      .clk      (aclk),
      .rst_n    (rst_n),
      .in_valid (fa_res_valid),
      .in_ready (outbuf_ready),
      .in_data  (fa_res_data),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data (m_axis_tdata)
  );

endmodule
