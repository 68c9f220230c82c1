// Polyphase half-band decimator: AXI4-Stream samples in at the input rate, filtered samples out
// at half that rate, AXI4-Lite unique taps. Top level: the final ports and parameters, the
// elaboration checks and the wiring of the units; it holds no logic of its own. See
// doc/hbd/spec.rst.
module hbd_top #(
    parameter NT     = 23,  // half-band taps, NT = 4K - 1
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // tap width, signed
    parameter BACC   = 40,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 3    // lanes
) (
    input  wire                      aclk,
    input  wire                      aresetn,
    // AXI4-Stream sample input, sample in the low BIN bits
    input  wire                      s_axis_tvalid,
    output wire                      s_axis_tready,
    input  wire [ 8*((BIN+7)/8)-1:0] s_axis_tdata,
    // AXI4-Stream decimated output, sign-extended to whole bytes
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

  `include "hbd_params.vh"

  // ---------------------------------------------------------------------------
  // Elaboration checks. Verilog-2005 has no elaboration-time $error: an illegal
  // set instantiates a module that does not exist, named after the broken rule,
  // so every tool stops with that name in its message.
  // ---------------------------------------------------------------------------
  localparam TOP_NT_MOD = 4;  // NT = 4K - 1: NT mod 4 is 3
  localparam TOP_NT_REM = 3;

  generate
    if (NT < 7 || NT > 127) begin : g_chk_nt
      hbd_illegal_nt_out_of_range u_hbd_illegal_nt_out_of_range ();
    end
    if (NT % TOP_NT_MOD != TOP_NT_REM) begin : g_chk_nt_4k
      hbd_illegal_nt_not_4k_minus_1 u_hbd_illegal_nt_not_4k_minus_1 ();
    end
    if (BIN < 2 || BIN > 24) begin : g_chk_bin
      hbd_illegal_bin_out_of_range u_hbd_illegal_bin_out_of_range ();
    end
    if (BCOEFF < 2 || BCOEFF > 24) begin : g_chk_bcoeff
      hbd_illegal_bcoeff_out_of_range u_hbd_illegal_bcoeff_out_of_range ();
    end
    if (BACC < BIN + BCOEFF + 1) begin : g_chk_bacc_min
      hbd_illegal_bacc_below_bin_plus_bcoeff_plus_1 u_hbd_illegal_bacc_below_bin_plus_bcoeff_plus_1 ();
    end
    if (BACC > 56) begin : g_chk_bacc_max
      hbd_illegal_bacc_out_of_range u_hbd_illegal_bacc_out_of_range ();
    end
    if (BOUT < 2 || BOUT > 32) begin : g_chk_bout
      hbd_illegal_bout_out_of_range u_hbd_illegal_bout_out_of_range ();
    end
    if (BOUT > BACC) begin : g_chk_bout_bacc
      hbd_illegal_bout_greater_than_bacc u_hbd_illegal_bout_greater_than_bacc ();
    end
    if (L < 1 || L > 16) begin : g_chk_l
      hbd_illegal_l_out_of_range u_hbd_illegal_l_out_of_range ();
    end
    if (L > (NT + 1) / TOP_NT_MOD) begin : g_chk_l_k
      hbd_illegal_l_greater_than_k u_hbd_illegal_l_greater_than_k ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Nets between the units, named after the unit that drives them.
  // ---------------------------------------------------------------------------
  wire                     rst_n;  // synchronised reset

  wire                     regs_commit_start;
  wire [HBD_KC*BCOEFF-1:0] regs_shadow_taps;
  wire [       HBD_QW-1:0] regs_shadow_qout;

  wire                     cc_busy;
  wire                     cc_rejected;
  wire                     cc_swap;

  wire [     L*BCOEFF-1:0] bank_taps_s1;
  wire [       HBD_QW-1:0] bank_qout;

  wire                     ctl_advance;
  wire                     ctl_swap_ok;
  wire                     ctl_even_wr_en;
  wire [       HBD_EW-1:0] ctl_even_wr_addr;
  wire                     ctl_odd_wr_en;
  wire [       HBD_OW-1:0] ctl_odd_ptr;
  wire [          BIN-1:0] ctl_wr_data;
  wire [     L*HBD_EW-1:0] ctl_rd_addr_a_s1;
  wire [     L*HBD_EW-1:0] ctl_rd_addr_b_s1;
  wire [       HBD_PW-1:0] ctl_pass_idx_s1;
  wire [            L-1:0] ctl_fetch_en_s1;
  wire [            L-1:0] ctl_mult_en_s2;
  wire [            L-1:0] ctl_acc_en_s3;
  wire                     ctl_acc_first_s3;
  wire                     ctl_centre_en_s1;
  wire                     ctl_centre_en_s2;
  wire                     ctl_centre_en_s3;
  wire                     ctl_sum_valid_s4;
  wire [       HBD_QW-1:0] ctl_sum_qout_s4;

  wire [        L*BIN-1:0] sbuf_rd_a_s1;
  wire [        L*BIN-1:0] sbuf_rd_b_s1;
  wire [          BIN-1:0] sbuf_centre_s1;

  wire [       L*BACC-1:0] lane_acc_s4;

  wire                     fa_res_valid;
  wire [       HBD_MW-1:0] fa_res_data;
  wire                     fa_res_sat;

  wire                     outbuf_ready;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  dsp_reset_sync u_reset_sync (
      .clk       (aclk),
      .arst_n    (aresetn),
      .rst_n_sync(rst_n)
  );

  hbd_regs #(
      .NT    (NT),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_regs (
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
      .fa_res_valid     (fa_res_valid),
      .fa_res_sat       (fa_res_sat),
      .ctl_advance      (ctl_advance),
      .regs_commit_start(regs_commit_start),
      .regs_shadow_taps (regs_shadow_taps),
      .regs_shadow_qout (regs_shadow_qout)
  );

  // The dynamic-range rule on the full tap set: each unique tap counts twice (weight
  // 2^1) and the centre tap 1/2 once (the fixed term 2^(BCOEFF-2)).
  dsp_commit_check #(
      .NWORDS     (HBD_KC),
      .WORD_W     (BCOEFF),
      .WEIGHT_LOG2(1),
      .FIXED_EN   (1),
      .FIXED_LOG2 (HBD_CENTRE_LOG2),
      .BOUND_LOG2 (HBD_BOUND_LOG2)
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

  dsp_coeff_bank #(
      .NTAPS   (HBD_KC),
      .BCOEFF  (BCOEFF),
      .QW      (HBD_QW),
      .QOUT_RST(HBD_QOUT_RST),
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

  hbd_stream_ctl #(
      .NT    (NT),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_stream_ctl (
      .clk             (aclk),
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

  hbd_sample_buf #(
      .NT    (NT),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_sample_buf (
      .clk             (aclk),
      .rst_n           (rst_n),
      .ctl_even_wr_en  (ctl_even_wr_en),
      .ctl_even_wr_addr(ctl_even_wr_addr),
      .ctl_odd_wr_en   (ctl_odd_wr_en),
      .ctl_odd_ptr     (ctl_odd_ptr),
      .ctl_wr_data     (ctl_wr_data),
      .ctl_rd_addr_a_s1(ctl_rd_addr_a_s1),
      .ctl_rd_addr_b_s1(ctl_rd_addr_b_s1),
      .sbuf_rd_a_s1    (sbuf_rd_a_s1),
      .sbuf_rd_b_s1    (sbuf_rd_b_s1),
      .sbuf_centre_s1  (sbuf_centre_s1)
  );

  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx = lane_idx + 1) begin : g_lane
      hbd_lane #(
          .NT    (NT),
          .BIN   (BIN),
          .BCOEFF(BCOEFF),
          .BACC  (BACC),
          .BOUT  (BOUT),
          .L     (L)
      ) u_lane (
          .clk             (aclk),
          .ctl_fetch_en_s1 (ctl_fetch_en_s1[lane_idx]),
          .sbuf_rd_a_s1    (sbuf_rd_a_s1[lane_idx*BIN+:BIN]),
          .sbuf_rd_b_s1    (sbuf_rd_b_s1[lane_idx*BIN+:BIN]),
          .bank_tap_s1     (bank_taps_s1[lane_idx*BCOEFF+:BCOEFF]),
          .ctl_mult_en_s2  (ctl_mult_en_s2[lane_idx]),
          .ctl_acc_en_s3   (ctl_acc_en_s3[lane_idx]),
          .ctl_acc_first_s3(ctl_acc_first_s3),
          .lane_acc_s4     (lane_acc_s4[lane_idx*BACC+:BACC])
      );
    end
  endgenerate

  hbd_final_add #(
      .NT    (NT),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_final_add (
      .clk             (aclk),
      .rst_n           (rst_n),
      .ctl_advance     (ctl_advance),
      .ctl_centre_en_s1(ctl_centre_en_s1),
      .sbuf_centre_s1  (sbuf_centre_s1),
      .ctl_centre_en_s2(ctl_centre_en_s2),
      .ctl_centre_en_s3(ctl_centre_en_s3),
      .ctl_sum_valid_s4(ctl_sum_valid_s4),
      .ctl_sum_qout_s4 (ctl_sum_qout_s4),
      .lane_acc_s4     (lane_acc_s4),
      .fa_res_valid    (fa_res_valid),
      .fa_res_data     (fa_res_data),
      .fa_res_sat      (fa_res_sat)
  );

  // Output buffer: m_axis_tvalid and m_axis_tdata come straight from its flops.
  dsp_skid_buf #(
      .WIDTH(HBD_MW)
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
