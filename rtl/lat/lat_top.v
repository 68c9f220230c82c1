// Lattice FIR filter: M stages with programmable reflection coefficients, time-shared on E
// stage engines; AXI4-Stream samples in and out, AXI4-Lite coefficients and status.
// Top level: the final ports and parameters, the elaboration checks and the wiring of the
// units; it holds no logic of its own. See doc/lat/spec.rst.
module lat_top #(
    parameter M     = 8,   // lattice stages
    parameter BIN   = 16,  // input sample width, signed
    parameter BK    = 16,  // reflection coefficient width, signed
    parameter GUARD = 3,   // integer headroom bits of the internal word
    parameter BOUT  = 16,  // output sample width, signed
    parameter E     = 1    // stage engines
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

  `include "lat_params.vh"

  // ---------------------------------------------------------------------------
  // Elaboration checks. Verilog-2005 has no elaboration-time $error: an illegal
  // set instantiates a module that does not exist, named after the broken rule,
  // so every tool stops with that name in its message.
  // ---------------------------------------------------------------------------
  generate
    if (M < 1 || M > 32) begin : g_chk_m
      lat_illegal_m_out_of_range u_lat_illegal_m_out_of_range ();
    end
    if (E < 1) begin : g_chk_e
      lat_illegal_e_out_of_range u_lat_illegal_e_out_of_range ();
    end
    if (E > M) begin : g_chk_e_m
      lat_illegal_e_greater_than_m u_lat_illegal_e_greater_than_m ();
    end
    if (BIN < 2 || BIN > 24) begin : g_chk_bin
      lat_illegal_bin_out_of_range u_lat_illegal_bin_out_of_range ();
    end
    if (BK < 2 || BK > 24) begin : g_chk_bk
      lat_illegal_bk_out_of_range u_lat_illegal_bk_out_of_range ();
    end
    if (GUARD < 0 || GUARD > 8) begin : g_chk_guard
      lat_illegal_guard_out_of_range u_lat_illegal_guard_out_of_range ();
    end
    if (BOUT < 2 || BOUT > 32) begin : g_chk_bout
      lat_illegal_bout_out_of_range u_lat_illegal_bout_out_of_range ();
    end
    if (M * LAT_W > LAT_ARRAY_MAX || M * BK > LAT_ARRAY_MAX) begin : g_chk_array
      lat_illegal_state_array_over_4096_bits u_lat_illegal_state_array_over_4096_bits ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Nets between the units, named after the unit that drives them.
  // ---------------------------------------------------------------------------
  wire                        rst_n;  // synchronised reset

  wire                        regs_commit_start;
  wire [            M*BK-1:0] regs_shadow_k;

  wire                        bank_busy;
  wire [       LAT_EU*BK-1:0] bank_k_s0;

  wire                        inbuf_valid;
  wire [             BIN-1:0] inbuf_data;

  wire                        seq_inbuf_pop;
  wire                        seq_advance;
  wire [             BIN-1:0] seq_x_s0;
  wire [          LAT_EU-1:0] seq_valid_s0;
  wire [   LAT_EU*LAT_JW-1:0] seq_stage_s0;
  wire [          LAT_EU-1:0] seq_mul_en_s0;
  wire [          LAT_EU-1:0] seq_add_en_s1;
  wire                        seq_out_en_s2;
  wire                        seq_out_waited_s2;

  wire [(LAT_EU+1)*LAT_W-1:0] eng_f_chain;  // slot 0: the admitted sample; slot e+1: engine e
  wire [(LAT_EU+1)*LAT_W-1:0] eng_g_chain;
  wire [          LAT_EU-1:0] eng_sat_s2;

  wire                        out_push_valid;
  wire [          LAT_MW-1:0] out_push_data;
  wire                        out_sat_s3;

  wire                        outbuf_ready;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  dsp_reset_sync u_reset_sync (
      .clk       (aclk),
      .arst_n    (aresetn),
      .rst_n_sync(rst_n)
  );

  lat_regs #(
      .M    (M),
      .BIN  (BIN),
      .BK   (BK),
      .GUARD(GUARD),
      .BOUT (BOUT),
      .E    (E)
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
      .bank_busy        (bank_busy),
      .eng_sat_s2       (eng_sat_s2),
      .out_sat_s3       (out_sat_s3),
      .regs_commit_start(regs_commit_start),
      .regs_shadow_k    (regs_shadow_k)
  );

  lat_coeff_bank #(
      .M    (M),
      .BIN  (BIN),
      .BK   (BK),
      .GUARD(GUARD),
      .BOUT (BOUT),
      .E    (E)
  ) u_coeff_bank (
      .clk              (aclk),
      .rst_n            (rst_n),
      .regs_commit_start(regs_commit_start),
      .regs_shadow_k    (regs_shadow_k),
      .seq_advance      (seq_advance),
      .seq_stage_s0     (seq_stage_s0),
      .bank_busy        (bank_busy),
      .bank_k_s0        (bank_k_s0)
  );

  // Input buffer: s_axis_tready comes straight from its flops. Pad bits above the
  // sample are not stored.
  dsp_skid_buf #(
      .WIDTH(BIN)
  ) u_in_buf (
      .clk      (aclk),
      .rst_n    (rst_n),
      .in_valid (s_axis_tvalid),
      .in_ready (s_axis_tready),
      .in_data  (s_axis_tdata[BIN-1:0]),
      .out_valid(inbuf_valid),
      .out_ready(seq_inbuf_pop),
      .out_data (inbuf_data)
  );

  lat_seq #(
      .M    (M),
      .BIN  (BIN),
      .BK   (BK),
      .GUARD(GUARD),
      .BOUT (BOUT),
      .E    (E)
  ) u_seq (
      .clk              (aclk),
      .rst_n            (rst_n),
      .inbuf_valid      (inbuf_valid),
      .inbuf_data       (inbuf_data),
      .out_push_valid   (out_push_valid),
      .outbuf_ready     (outbuf_ready),
      .seq_inbuf_pop    (seq_inbuf_pop),
      .seq_advance      (seq_advance),
      .seq_x_s0         (seq_x_s0),
      .seq_valid_s0     (seq_valid_s0),
      .seq_stage_s0     (seq_stage_s0),
      .seq_mul_en_s0    (seq_mul_en_s0),
      .seq_add_en_s1    (seq_add_en_s1),
      .seq_out_en_s2    (seq_out_en_s2),
      .seq_out_waited_s2(seq_out_waited_s2)
  );

  // The admitted sample enters engine 0 as f_0 = g_0 = x, sign-extended by GUARD bits.
  generate
    if (GUARD > 0) begin : g_x_ext
      assign eng_f_chain[0+:LAT_W] = {{GUARD{seq_x_s0[BIN-1]}}, seq_x_s0};
    end else begin : g_x_same
      assign eng_f_chain[0+:LAT_W] = seq_x_s0;
    end
  endgenerate
  assign eng_g_chain[0+:LAT_W] = eng_f_chain[0+:LAT_W];

  // Engines: samples flow from engine to engine through the result registers.
  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < LAT_EU; eng_idx = eng_idx + 1) begin : g_eng
      lat_engine #(
          .M      (M),
          .BIN    (BIN),
          .BK     (BK),
          .GUARD  (GUARD),
          .BOUT   (BOUT),
          .E      (E),
          .ENG_IDX(eng_idx)
      ) u_engine (
          .clk          (aclk),
          .rst_n        (rst_n),
          .seq_mul_en_s0(seq_mul_en_s0[eng_idx]),
          .seq_stage_s0 (seq_stage_s0[eng_idx*LAT_JW+:LAT_JW]),
          .bank_k_s0    (bank_k_s0[eng_idx*BK+:BK]),
          .up_f         (eng_f_chain[eng_idx*LAT_W+:LAT_W]),
          .up_g         (eng_g_chain[eng_idx*LAT_W+:LAT_W]),
          .seq_add_en_s1(seq_add_en_s1[eng_idx]),
          .eng_f_s2     (eng_f_chain[(eng_idx+1)*LAT_W+:LAT_W]),
          .eng_g_s2     (eng_g_chain[(eng_idx+1)*LAT_W+:LAT_W]),
          .eng_sat_s2   (eng_sat_s2[eng_idx])
      );
    end
  endgenerate

  lat_out #(
      .M    (M),
      .BIN  (BIN),
      .BK   (BK),
      .GUARD(GUARD),
      .BOUT (BOUT),
      .E    (E)
  ) u_out (
      .clk              (aclk),
      .rst_n            (rst_n),
      .seq_advance      (seq_advance),
      .seq_out_en_s2    (seq_out_en_s2),
      .seq_out_waited_s2(seq_out_waited_s2),
      .eng_f_s2         (eng_f_chain[LAT_EU*LAT_W+:LAT_W]),
      .out_push_valid   (out_push_valid),
      .out_push_data    (out_push_data),
      .out_sat_s3       (out_sat_s3)
  );

  // Output buffer: m_axis_tvalid and m_axis_tdata come straight from its flops.
  dsp_skid_buf #(
      .WIDTH(LAT_MW)
  ) u_out_buf (
      .clk      (aclk),
      .rst_n    (rst_n),
      .in_valid (out_push_valid),
      .in_ready (outbuf_ready),
      .in_data  (out_push_data),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data (m_axis_tdata)
  );

  // The last engine's g_M has no reader (it is computed for its saturation flag only), and
  // the pad bits above the sample are ignored.
  wire unused_top_nets = &{1'b0, eng_g_chain[LAT_EU*LAT_W+:LAT_W], seq_valid_s0};
  generate
    if (LAT_SW > BIN) begin : g_pad
      wire unused_pad_bits = &{1'b0, s_axis_tdata[LAT_SW-1:BIN]};
    end
  endgenerate

endmodule
