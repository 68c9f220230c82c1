// Biquad IIR cascade: SECTIONS second-order sections in direct form I, time-shared on L MAC
// engines; AXI4-Stream samples in and out, AXI4-Lite coefficients. Top level: the ports and
// parameters, the elaboration checks and the wiring of the units; no logic of its own.
// See doc/bq/spec.rst.
module bq_top #(
    parameter NSEC   = 4,   // sections built
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // coefficient width, signed, two integer bits
    parameter BDATA  = 24,  // section data width
    parameter BACC   = 48,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 1    // MAC engines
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

  `include "bq_params.vh"

  // ---------------------------------------------------------------------------
  // Elaboration checks. Verilog-2005 has no elaboration-time $error: an illegal
  // set instantiates a module that does not exist, named after the broken rule,
  // so every tool stops with that name in its message.
  // ---------------------------------------------------------------------------
  generate
    if (NSEC < 1 || NSEC > 8) begin : g_chk_nsec
      bq_illegal_nsec_out_of_range u_bq_illegal_nsec_out_of_range ();
    end
    if (L < 1) begin : g_chk_l
      bq_illegal_l_out_of_range u_bq_illegal_l_out_of_range ();
    end
    if (L > NSEC) begin : g_chk_l_nsec
      bq_illegal_l_greater_than_nsec u_bq_illegal_l_greater_than_nsec ();
    end
    if (BDATA < 8 || BDATA > 32) begin : g_chk_bdata
      bq_illegal_bdata_out_of_range u_bq_illegal_bdata_out_of_range ();
    end
    if (BIN < 2 || BIN > BDATA) begin : g_chk_bin
      bq_illegal_bin_out_of_range u_bq_illegal_bin_out_of_range ();
    end
    if (BCOEFF < 4 || BCOEFF > 24) begin : g_chk_bcoeff
      bq_illegal_bcoeff_out_of_range u_bq_illegal_bcoeff_out_of_range ();
    end
    if (BACC < BDATA + BCOEFF + 2) begin : g_chk_bacc_min
      bq_illegal_bacc_below_bdata_plus_bcoeff_plus_2
          u_bq_illegal_bacc_below_bdata_plus_bcoeff_plus_2 ();
    end
    if (BACC > 64) begin : g_chk_bacc_max
      bq_illegal_bacc_out_of_range u_bq_illegal_bacc_out_of_range ();
    end
    if (BOUT < 2 || BOUT > BDATA) begin : g_chk_bout
      bq_illegal_bout_out_of_range u_bq_illegal_bout_out_of_range ();
    end
    if (BQ_SHADOW_BITS > BQ_ARRAY_MAX || BQ_ACTIVE_BITS > BQ_ARRAY_MAX ||
        BQ_HIST_BITS > BQ_ARRAY_MAX) begin : g_chk_array
      bq_illegal_state_array_over_4096_bits u_bq_illegal_state_array_over_4096_bits ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Nets between the units, named after the unit that drives them.
  // ---------------------------------------------------------------------------
  wire                            rst_n;  // synchronised reset

  wire                            inbuf_valid;
  wire [                 BIN-1:0] inbuf_data;
  wire                            outbuf_ready;

  wire                            regs_commit_start;
  wire [NSEC*BQ_NCOEF*BCOEFF-1:0] regs_shadow_coeff;
  wire [         NSEC*BQ_SHW-1:0] regs_shadow_shift;
  wire [                     3:0] regs_shadow_sections;

  wire                            cc_busy;
  wire                            cc_rejected;
  wire                            cc_pending;
  wire                            cc_swap;
  wire [                     3:0] cc_group;

  wire [            L*BCOEFF-1:0] bank_coeff_s1;
  wire [            L*BQ_SHW-1:0] bank_shift_s1;
  wire                            bank_g1;
  wire [                   L-1:0] bank_eng_used;
  wire [             L*BQ_GW-1:0] bank_eng_last_sec;
  wire [                   L-1:0] bank_eng_final;
  wire                            bank_hist_clear;

  wire                            seq_admit;
  wire                            seq_advance;
  wire                            seq_swap_ok;
  wire [               BDATA-1:0] seq_x_s1;
  wire [                   L-1:0] seq_valid_s1;
  wire [             L*BQ_GW-1:0] seq_sec_s1;
  wire [         L*BQ_SLOT_W-1:0] seq_slot_s1;
  wire [                   L-1:0] seq_final_s1;

  wire [             L*BDATA-1:0] eng_y_s6;
  wire [                   L-1:0] eng_final_s6;
  wire [                   L-1:0] eng_sat;

  wire                            out_res_valid_s7;
  wire [               BQ_MW-1:0] out_res_data_s7;
  wire                            out_sat;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  dsp_reset_sync u_reset_sync (
      .clk       (aclk),
      .arst_n    (aresetn),
      .rst_n_sync(rst_n)
  );

  // Input buffer: s_axis_tready comes straight from its flops; pad bits above the sample are
  // not taken.
  dsp_skid_buf #(
      .WIDTH(BIN)
  ) u_in_buf (
      .clk      (aclk),
      .rst_n    (rst_n),
      .in_valid (s_axis_tvalid),
      .in_ready (s_axis_tready),
      .in_data  (s_axis_tdata[BIN-1:0]),
      .out_valid(inbuf_valid),
      .out_ready(seq_admit),
      .out_data (inbuf_data)
  );

  generate
    if (BQ_SW > BIN) begin : g_pad
      wire [BQ_SW-BIN-1:0] unused_pad_bits;
      assign unused_pad_bits = s_axis_tdata[BQ_SW-1:BIN];
    end
  endgenerate

  bq_regs #(
      .NSEC  (NSEC),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BDATA (BDATA),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_regs (
      .clk                 (aclk),
      .rst_n               (rst_n),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awprot       (s_axil_awprot),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arprot       (s_axil_arprot),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .cc_busy             (cc_busy),
      .cc_rejected         (cc_rejected),
      .eng_sat             (eng_sat),
      .out_sat             (out_sat),
      .regs_commit_start   (regs_commit_start),
      .regs_shadow_coeff   (regs_shadow_coeff),
      .regs_shadow_shift   (regs_shadow_shift),
      .regs_shadow_sections(regs_shadow_sections)
  );

  bq_commit_check #(
      .NSEC  (NSEC),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BDATA (BDATA),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_commit_check (
      .clk                 (aclk),
      .rst_n               (rst_n),
      .regs_commit_start   (regs_commit_start),
      .regs_shadow_coeff   (regs_shadow_coeff),
      .regs_shadow_shift   (regs_shadow_shift),
      .regs_shadow_sections(regs_shadow_sections),
      .seq_swap_ok         (seq_swap_ok),
      .cc_busy             (cc_busy),
      .cc_rejected         (cc_rejected),
      .cc_pending          (cc_pending),
      .cc_swap             (cc_swap),
      .cc_group            (cc_group)
  );

  bq_coeff_bank #(
      .NSEC  (NSEC),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BDATA (BDATA),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_coeff_bank (
      .clk                 (aclk),
      .rst_n               (rst_n),
      .regs_shadow_coeff   (regs_shadow_coeff),
      .regs_shadow_shift   (regs_shadow_shift),
      .regs_shadow_sections(regs_shadow_sections),
      .cc_group            (cc_group),
      .cc_swap             (cc_swap),
      .seq_sec_s1          (seq_sec_s1),
      .seq_slot_s1         (seq_slot_s1),
      .bank_coeff_s1       (bank_coeff_s1),
      .bank_shift_s1       (bank_shift_s1),
      .bank_g1             (bank_g1),
      .bank_eng_used       (bank_eng_used),
      .bank_eng_last_sec   (bank_eng_last_sec),
      .bank_eng_final      (bank_eng_final),
      .bank_hist_clear     (bank_hist_clear)
  );

  bq_seq #(
      .NSEC  (NSEC),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BDATA (BDATA),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_seq (
      .clk              (aclk),
      .rst_n            (rst_n),
      .inbuf_valid      (inbuf_valid),
      .inbuf_data       (inbuf_data),
      .seq_admit        (seq_admit),
      .out_res_valid_s7 (out_res_valid_s7),
      .outbuf_ready     (outbuf_ready),
      .seq_advance      (seq_advance),
      .cc_pending       (cc_pending),
      .seq_swap_ok      (seq_swap_ok),
      .bank_eng_used    (bank_eng_used),
      .bank_eng_last_sec(bank_eng_last_sec),
      .bank_eng_final   (bank_eng_final),
      .seq_x_s1         (seq_x_s1),
      .seq_valid_s1     (seq_valid_s1),
      .seq_sec_s1       (seq_sec_s1),
      .seq_slot_s1      (seq_slot_s1),
      .seq_final_s1     (seq_final_s1)
  );

  // Engines: engine 0 takes the admitted sample, engine e the section output of engine e-1.
  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin : g_engine
      wire [BDATA-1:0] chain_x;
      if (eng_idx == 0) begin : g_first
        assign chain_x = seq_x_s1;
      end else begin : g_chain
        assign chain_x = eng_y_s6[(eng_idx-1)*BDATA+:BDATA];
      end
      bq_engine #(
          .NSEC  (NSEC),
          .BIN   (BIN),
          .BCOEFF(BCOEFF),
          .BDATA (BDATA),
          .BACC  (BACC),
          .BOUT  (BOUT),
          .L     (L)
      ) u_engine (
          .clk            (aclk),
          .rst_n          (rst_n),
          .seq_advance    (seq_advance),
          .seq_valid_s1   (seq_valid_s1[eng_idx]),
          .seq_sec_s1     (seq_sec_s1[eng_idx*BQ_GW+:BQ_GW]),
          .seq_slot_s1    (seq_slot_s1[eng_idx*BQ_SLOT_W+:BQ_SLOT_W]),
          .seq_final_s1   (seq_final_s1[eng_idx]),
          .bank_coeff_s1  (bank_coeff_s1[eng_idx*BCOEFF+:BCOEFF]),
          .bank_shift_s1  (bank_shift_s1[eng_idx*BQ_SHW+:BQ_SHW]),
          .bank_g1        (bank_g1),
          .bank_hist_clear(bank_hist_clear),
          .chain_x        (chain_x),
          .eng_y_s6       (eng_y_s6[eng_idx*BDATA+:BDATA]),
          .eng_final_s6   (eng_final_s6[eng_idx]),
          .eng_sat        (eng_sat[eng_idx])
      );
    end
  endgenerate

  bq_out #(
      .NSEC  (NSEC),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BDATA (BDATA),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) u_out (
      .clk             (aclk),
      .rst_n           (rst_n),
      .seq_advance     (seq_advance),
      .eng_final_s6    (eng_final_s6),
      .eng_y_s6        (eng_y_s6),
      .out_res_valid_s7(out_res_valid_s7),
      .out_res_data_s7 (out_res_data_s7),
      .out_sat         (out_sat)
  );

  // Output buffer: m_axis_tvalid and m_axis_tdata come straight from its flops.
  dsp_skid_buf #(
      .WIDTH(BQ_MW)
  ) u_out_buf (
      .clk      (aclk),
      .rst_n    (rst_n),
      .in_valid (out_res_valid_s7),
      .in_ready (outbuf_ready),
      .in_data  (out_res_data_s7),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data (m_axis_tdata)
  );

endmodule
