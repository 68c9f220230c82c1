// Multi-channel Hogenauer CIC decimator: AXI4-Stream samples in, decimated frames out, run-time
// ratio, shift and enable behind AXI4-Lite. Top level: the ports and parameters, the
// elaboration checks and the wiring of the units; it holds no logic. See doc/cic/spec.rst.
module cic_top #(
    parameter ORDER = 5,   // integrator and comb stages, 1..6
    parameter D     = 1,   // differential delay of the combs, 1..2
    parameter RMAX  = 64,  // largest decimation ratio, 2..4096
    parameter BIN   = 4,   // input width, signed, 1..16; 1 = one-bit modulator stream
    parameter BOUT  = 24,  // output width, signed, 2..32 and at most BREG
    parameter NCH   = 1    // time-interleaved channels, 1..8
) (
    input  wire                      aclk,
    input  wire                      aresetn,
    // AXI4-Stream sample input, sample in the low BIN bits, TLAST on channel NCH-1
    input  wire                      s_axis_tvalid,
    output wire                      s_axis_tready,
    input  wire [ 8*((BIN+7)/8)-1:0] s_axis_tdata,
    input  wire                      s_axis_tlast,
    // AXI4-Stream decimated output, sign-extended to whole bytes, TLAST on channel NCH-1
    output wire                      m_axis_tvalid,
    input  wire                      m_axis_tready,
    output wire [8*((BOUT+7)/8)-1:0] m_axis_tdata,
    output wire                      m_axis_tlast,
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

  `include "cic_params.vh"

  // ---------------------------------------------------------------------------
  // Elaboration checks. Verilog-2005 has no elaboration-time $error: an illegal
  // set instantiates a module that does not exist, named after the broken rule,
  // so every tool stops with that name in its message.
  // ---------------------------------------------------------------------------
  generate
    if (ORDER < 1 || ORDER > 6) begin : g_chk_order
      cic_illegal_order_out_of_range u_cic_illegal_order_out_of_range ();
    end
    if (D < 1 || D > 2) begin : g_chk_d
      cic_illegal_d_out_of_range u_cic_illegal_d_out_of_range ();
    end
    if (RMAX < 2 || RMAX > 4096) begin : g_chk_rmax
      cic_illegal_rmax_out_of_range u_cic_illegal_rmax_out_of_range ();
    end
    if (BIN < 1 || BIN > 16) begin : g_chk_bin
      cic_illegal_bin_out_of_range u_cic_illegal_bin_out_of_range ();
    end
    if (BOUT < 2 || BOUT > 32) begin : g_chk_bout
      cic_illegal_bout_out_of_range u_cic_illegal_bout_out_of_range ();
    end
    if (BOUT > CIC_BREG) begin : g_chk_bout_breg
      cic_illegal_bout_greater_than_breg u_cic_illegal_bout_greater_than_breg ();
    end
    if (NCH < 1 || NCH > 8) begin : g_chk_nch
      cic_illegal_nch_out_of_range u_cic_illegal_nch_out_of_range ();
    end
    if (CIC_ARRAY_BITS > CIC_ARRAY_MAX) begin : g_chk_array
      cic_illegal_state_array_over_4096_bits u_cic_illegal_state_array_over_4096_bits ();
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Nets between the units, named after the unit that drives them. The chain
  // vectors hold stage k at element k; element 0 is the chain's source.
  // ---------------------------------------------------------------------------
  wire                          rst_n;  // synchronised reset

  wire                          regs_enable;
  wire                          regs_enable_nxt;
  wire [            CIC_RW-1:0] regs_rate;
  wire [           CIC_SHW-1:0] regs_shift;

  wire                          frm_advance;
  wire                          frm_clear;
  wire                          frm_enabled;
  wire                          frm_frame_err;
  wire                          frm_valid_s1;
  wire [            CIC_CW-1:0] frm_chan_s1;
  wire [          CIC_BREG-1:0] frm_data_s1;
  wire                          frm_snap_en;

  wire [               ORDER:0] intg_chain_valid;
  wire [  (ORDER+1)*CIC_CW-1:0] intg_chain_chan;
  wire [(ORDER+1)*CIC_BREG-1:0] intg_chain_data;
  wire [ORDER*NCH*CIC_BREG-1:0] intg_chain_state;

  wire                          dec_valid_d1;
  wire [            CIC_CW-1:0] dec_chan_d1;
  wire [          CIC_BREG-1:0] dec_data_d1;

  wire [               ORDER:0] comb_chain_valid;
  wire [  (ORDER+1)*CIC_CW-1:0] comb_chain_chan;
  wire [(ORDER+1)*CIC_BREG-1:0] comb_chain_data;

  wire                          rnd_valid_r2;
  wire                          rnd_last_r2;
  wire [            CIC_MW-1:0] rnd_data_r2;
  wire                          rnd_sat;

  wire                          outbuf_ready;

  assign intg_chain_valid[0] = frm_valid_s1;
  assign intg_chain_chan[0+:CIC_CW] = frm_chan_s1;
  assign intg_chain_data[0+:CIC_BREG] = frm_data_s1;
  assign comb_chain_valid[0] = dec_valid_d1;
  assign comb_chain_chan[0+:CIC_CW] = dec_chan_d1;
  assign comb_chain_data[0+:CIC_BREG] = dec_data_d1;

  // Only the last integrator's state feeds the decimator, and the last integrator's output
  // feeds nothing: the snapshot strobe follows it in cic_frame.
  wire top_unused_intg = &{
    1'b0,
    intg_chain_valid[ORDER],
    intg_chain_chan[ORDER*CIC_CW+:CIC_CW],
    intg_chain_data[ORDER*CIC_BREG+:CIC_BREG]
  };

  generate
    if (ORDER > 1) begin : g_unused_state
      wire top_unused_state = &{1'b0, intg_chain_state[(ORDER-1)*NCH*CIC_BREG-1:0]};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  dsp_reset_sync u_reset_sync (
      .clk       (aclk),
      .arst_n    (aresetn),
      .rst_n_sync(rst_n)
  );

  cic_regs #(
      .ORDER(ORDER),
      .D    (D),
      .RMAX (RMAX),
      .BIN  (BIN),
      .BOUT (BOUT),
      .NCH  (NCH)
  ) u_regs (
      .clk            (aclk),
      .rst_n          (rst_n),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .frm_enabled    (frm_enabled),
      .frm_frame_err  (frm_frame_err),
      .rnd_sat        (rnd_sat),
      .regs_enable    (regs_enable),
      .regs_enable_nxt(regs_enable_nxt),
      .regs_rate      (regs_rate),
      .regs_shift     (regs_shift)
  );

  cic_frame #(
      .ORDER(ORDER),
      .D    (D),
      .RMAX (RMAX),
      .BIN  (BIN),
      .BOUT (BOUT),
      .NCH  (NCH)
  ) u_frame (
      .clk            (aclk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast),
      .regs_enable    (regs_enable),
      .regs_enable_nxt(regs_enable_nxt),
      .regs_rate      (regs_rate),
      .rnd_valid_r2   (rnd_valid_r2),
      .outbuf_ready   (outbuf_ready),
      .frm_advance    (frm_advance),
      .frm_clear      (frm_clear),
      .frm_enabled    (frm_enabled),
      .frm_frame_err  (frm_frame_err),
      .frm_valid_s1   (frm_valid_s1),
      .frm_chan_s1    (frm_chan_s1),
      .frm_data_s1    (frm_data_s1),
      .frm_snap_en    (frm_snap_en)
  );

  genvar stage_idx;
  generate
    for (stage_idx = 0; stage_idx < ORDER; stage_idx = stage_idx + 1) begin : g_intg
      cic_integrator #(
          .ORDER(ORDER),
          .D    (D),
          .RMAX (RMAX),
          .BIN  (BIN),
          .BOUT (BOUT),
          .NCH  (NCH)
      ) u_integrator (
          .clk          (aclk),
          .rst_n        (rst_n),
          .frm_advance  (frm_advance),
          .frm_clear    (frm_clear),
          .in_valid_s0  (intg_chain_valid[stage_idx]),
          .in_chan_s0   (intg_chain_chan[stage_idx*CIC_CW+:CIC_CW]),
          .in_data_s0   (intg_chain_data[stage_idx*CIC_BREG+:CIC_BREG]),
          .intg_valid_s1(intg_chain_valid[stage_idx+1]),
          .intg_chan_s1 (intg_chain_chan[(stage_idx+1)*CIC_CW+:CIC_CW]),
          .intg_data_s1 (intg_chain_data[(stage_idx+1)*CIC_BREG+:CIC_BREG]),
          .intg_state   (intg_chain_state[stage_idx*NCH*CIC_BREG+:NCH*CIC_BREG])
      );
    end
  endgenerate

  cic_decim #(
      .ORDER(ORDER),
      .D    (D),
      .RMAX (RMAX),
      .BIN  (BIN),
      .BOUT (BOUT),
      .NCH  (NCH)
  ) u_decim (
      .clk         (aclk),
      .rst_n       (rst_n),
      .frm_advance (frm_advance),
      .frm_snap_en (frm_snap_en),
      .intg_state  (intg_chain_state[(ORDER-1)*NCH*CIC_BREG+:NCH*CIC_BREG]),
      .dec_valid_d1(dec_valid_d1),
      .dec_chan_d1 (dec_chan_d1),
      .dec_data_d1 (dec_data_d1)
  );

  generate
    for (stage_idx = 0; stage_idx < ORDER; stage_idx = stage_idx + 1) begin : g_comb
      cic_comb #(
          .ORDER(ORDER),
          .D    (D),
          .RMAX (RMAX),
          .BIN  (BIN),
          .BOUT (BOUT),
          .NCH  (NCH)
      ) u_comb (
          .clk          (aclk),
          .rst_n        (rst_n),
          .frm_advance  (frm_advance),
          .frm_clear    (frm_clear),
          .in_valid_s0  (comb_chain_valid[stage_idx]),
          .in_chan_s0   (comb_chain_chan[stage_idx*CIC_CW+:CIC_CW]),
          .in_data_s0   (comb_chain_data[stage_idx*CIC_BREG+:CIC_BREG]),
          .comb_valid_s1(comb_chain_valid[stage_idx+1]),
          .comb_chan_s1 (comb_chain_chan[(stage_idx+1)*CIC_CW+:CIC_CW]),
          .comb_data_s1 (comb_chain_data[(stage_idx+1)*CIC_BREG+:CIC_BREG])
      );
    end
  endgenerate

  cic_round #(
      .ORDER(ORDER),
      .D    (D),
      .RMAX (RMAX),
      .BIN  (BIN),
      .BOUT (BOUT),
      .NCH  (NCH)
  ) u_round (
      .clk         (aclk),
      .rst_n       (rst_n),
      .frm_advance (frm_advance),
      .regs_shift  (regs_shift),
      .in_valid_s0 (comb_chain_valid[ORDER]),
      .in_chan_s0  (comb_chain_chan[ORDER*CIC_CW+:CIC_CW]),
      .in_data_s0  (comb_chain_data[ORDER*CIC_BREG+:CIC_BREG]),
      .rnd_valid_r2(rnd_valid_r2),
      .rnd_last_r2 (rnd_last_r2),
      .rnd_data_r2 (rnd_data_r2),
      .rnd_sat     (rnd_sat)
  );

  // Output buffer: m_axis_tvalid, m_axis_tdata and m_axis_tlast come straight from its flops.
  dsp_skid_buf #(
      .WIDTH(CIC_MW + 1)
  ) u_out_buf (
      .clk      (aclk),
      .rst_n    (rst_n),
      .in_valid (rnd_valid_r2),
      .in_ready (outbuf_ready),
      .in_data  ({rnd_last_r2, rnd_data_r2}),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data ({m_axis_tlast, m_axis_tdata})
  );

endmodule
