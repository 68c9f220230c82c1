// AXI4-Lite register file of the half-band decimator on dsp_axil_slave: STATUS (BUSY, REJECTED,
// sticky SAT), COMMIT, and the shadow bank QOUT and COEFF[0..K-1] of the unique taps. The shadow
// is locked (writes get SLVERR) from the write that starts a commit until the check or the swap
// ends.
module hbd_regs #(
    parameter NT     = 23,  // half-band taps, NT = 4K - 1
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // tap width, signed
    parameter BACC   = 40,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 3    // lanes
) (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    cc_busy,
    cc_rejected,
    fa_res_valid,
    fa_res_sat,
    ctl_advance,
    regs_commit_start,
    regs_shadow_taps,
    regs_shadow_qout
);

  `include "hbd_params.vh"
  `include "hbd_regs.vh"

  input wire clk;
  input wire rst_n;
  // AXI4-Lite slave
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [HBD_AXIL_AW-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [HBD_AXIL_DW-1:0] s_axil_wdata;
  input wire [HBD_AXIL_DW/8-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [HBD_AXIL_AW-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [HBD_AXIL_DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  // commit check status
  input wire cc_busy;
  input wire cc_rejected;
  // a result leaving the round stage (it moves on with advance) and its saturation flag
  input wire fa_res_valid;
  input wire fa_res_sat;
  input wire ctl_advance;
  // commit start and the shadow bank
  output reg regs_commit_start;
  output wire [HBD_KC*BCOEFF-1:0] regs_shadow_taps;
  output reg [HBD_QW-1:0] regs_shadow_qout;

  // ---------------------------------------------------------------------------
  // Address map in words (byte address bits 11:2). The COEFF window is one 1 KiB
  // page of 256 words: its page bits select it and the low word bits are the tap
  // index, so the decode compares with constants only.
  // ---------------------------------------------------------------------------
  localparam REGS_WORD_LSB = 2;  // byte address bits 1:0 are ignored
  localparam REGS_WORD_W = HBD_AXIL_AW - REGS_WORD_LSB;
  localparam REGS_IDX_W = 8;  // tap index bits in the COEFF page
  localparam REGS_PAGE_W = REGS_WORD_W - REGS_IDX_W;
  localparam [REGS_WORD_W-1:0] REGS_WORD_STATUS = HBD_REG_STATUS[HBD_AXIL_AW-1:REGS_WORD_LSB];
  localparam [REGS_WORD_W-1:0] REGS_WORD_COMMIT = HBD_REG_COMMIT[HBD_AXIL_AW-1:REGS_WORD_LSB];
  localparam [REGS_WORD_W-1:0] REGS_WORD_QOUT = HBD_REG_QOUT[HBD_AXIL_AW-1:REGS_WORD_LSB];
  localparam [REGS_PAGE_W-1:0] REGS_COEFF_PAGE =
      HBD_REG_COEFF_BASE[HBD_AXIL_AW-1:REGS_WORD_LSB+REGS_IDX_W];
  localparam [REGS_IDX_W:0] REGS_N_TAPS = HBD_KC[REGS_IDX_W:0];  // one bit wider than the index

  // Write data used by the map: the widest field (a tap, QOUT or the STATUS bits) and its
  // bytes.
  localparam REGS_BYTE_W = 8;
  localparam REGS_STRB_W = HBD_AXIL_DW / REGS_BYTE_W;
  localparam REGS_TAP_BYTES = (BCOEFF + REGS_BYTE_W - 1) / REGS_BYTE_W;
  localparam REGS_CTRL_W = HBD_STATUS_SAT + 1;  // STATUS and COMMIT bits in byte 0
  localparam REGS_FIELD_W = (BCOEFF > HBD_QW) ? BCOEFF : HBD_QW;
  localparam REGS_WD_W = (REGS_FIELD_W > REGS_CTRL_W) ? REGS_FIELD_W : REGS_CTRL_W;
  localparam REGS_WS_W = (REGS_WD_W + REGS_BYTE_W - 1) / REGS_BYTE_W;
  localparam REGS_QOUT_LIMIT = BACC - 1;  // largest legal QOUT field
  localparam [HBD_QW-1:0] REGS_QOUT_MAX = REGS_QOUT_LIMIT[HBD_QW-1:0];

  // One further write and one further read may wait behind the one awaiting its response.
  localparam REGS_OUTSTANDING = 2;

  // ---------------------------------------------------------------------------
  // AXI4-Lite channels: the common slave turns each write and each read into a
  // one-cycle strobe, answered below in the same cycle.
  // ---------------------------------------------------------------------------
  wire                   slv_wr_en;
  wire [REGS_WORD_W-1:0] slv_wr_word;
  wire [HBD_AXIL_DW-1:0] slv_wr_data;
  wire [REGS_STRB_W-1:0] slv_wr_strb;
  wire                   slv_rd_en;
  wire [REGS_WORD_W-1:0] slv_rd_word;
  wire                   regs_wr_err;
  reg  [HBD_AXIL_DW-1:0] regs_rd_data;
  reg                    regs_rd_err;

  dsp_axil_slave #(
      .ADDR_W     (HBD_AXIL_AW),
      .OUTSTANDING(REGS_OUTSTANDING)
  ) u_slave (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .reg_wr_en     (slv_wr_en),
      .reg_wr_addr   (slv_wr_word),
      .reg_wr_data   (slv_wr_data),
      .reg_wr_strb   (slv_wr_strb),
      .reg_wr_err    (regs_wr_err),
      .reg_rd_en     (slv_rd_en),
      .reg_rd_addr   (slv_rd_word),
      .reg_rd_data   (regs_rd_data),
      .reg_rd_err    (regs_rd_err)
  );

  // The data and strobe bits above every field are ignored.
  generate
    if (REGS_WD_W < HBD_AXIL_DW) begin : g_unused_data
      wire unused_wr_data_bits = &{1'b0, slv_wr_data[HBD_AXIL_DW-1:REGS_WD_W]};
    end
    if (REGS_WS_W < REGS_STRB_W) begin : g_unused_strb
      wire unused_wr_strb_bits = &{1'b0, slv_wr_strb[REGS_STRB_W-1:REGS_WS_W]};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Write decode on the strobe's word address, answered in the strobe cycle.
  // ---------------------------------------------------------------------------
  wire [REGS_IDX_W-1:0] regs_wr_idx = slv_wr_word[REGS_IDX_W-1:0];
  wire regs_wr_status = (slv_wr_word == REGS_WORD_STATUS);
  wire regs_wr_commit = (slv_wr_word == REGS_WORD_COMMIT);
  wire regs_wr_qout = (slv_wr_word == REGS_WORD_QOUT);
  wire regs_wr_coeff = (slv_wr_word[REGS_WORD_W-1:REGS_IDX_W] == REGS_COEFF_PAGE) &&
      ({1'b0, regs_wr_idx} < REGS_N_TAPS);

  // The shadow and COMMIT are locked from the commit write (start pulse) until the
  // check or the swap ends; STATUS is never locked.
  wire regs_locked = cc_busy || regs_commit_start;
  wire regs_wr_locked_reg = regs_wr_commit || regs_wr_qout || regs_wr_coeff;

  // QOUT lies in byte 0: the merged field is the new byte 0 or the old field.
  wire [HBD_QW-1:0] regs_qout_merged = slv_wr_strb[0] ? slv_wr_data[HBD_QW-1:0] : regs_shadow_qout;
  wire regs_qout_range_err = ({1'b0, regs_qout_merged} > {1'b0, REGS_QOUT_MAX});

  // Unmapped offsets, a locked register and an illegal QOUT are refused.
  assign regs_wr_err = !(regs_wr_status || regs_wr_locked_reg) ||
      (regs_wr_locked_reg && regs_locked) || (regs_wr_qout && regs_qout_range_err);
  wire regs_wr_ok = slv_wr_en && !regs_wr_err;

  wire regs_qout_we = regs_wr_ok && regs_wr_qout && slv_wr_strb[0];
  wire regs_commit_start_next = regs_wr_ok && regs_wr_commit && slv_wr_strb[0] &&
      slv_wr_data[HBD_COMMIT_START];

  // SAT: set when a saturated result moves into the output buffer, cleared by writing 1
  // to its STATUS bit.
  wire regs_sat_set = fa_res_valid && fa_res_sat && ctl_advance;
  wire regs_sat_clear = regs_wr_ok && regs_wr_status && slv_wr_strb[0] &&
      slv_wr_data[HBD_STATUS_SAT];

  reg regs_sat;

  // The start pulse rises on the edge that ends the strobe, with BVALID.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_commit_start <= 1'b0;
      regs_sat          <= 1'b0;
    end else begin
      regs_commit_start <= regs_commit_start_next;
      // A saturation on the edge of the clearing write wins.
      regs_sat          <= regs_sat_set || (regs_sat && !regs_sat_clear);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow bank. Each byte of each tap has its own load enable (tap selected,
  // write accepted, byte strobed): a partial write keeps the other bytes, which
  // is the old sign-extended image with the strobed bytes replaced, cut to
  // BCOEFF bits.
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_shadow_qout <= HBD_QOUT_RST[HBD_QW-1:0];
    end else if (regs_qout_we) begin
      regs_shadow_qout <= slv_wr_data[HBD_QW-1:0];
    end
  end

  genvar tap_idx;
  genvar byte_idx;
  generate
    for (tap_idx = 0; tap_idx < HBD_KC; tap_idx = tap_idx + 1) begin : g_tap
      wire regs_tap_we = regs_wr_ok && regs_wr_coeff && (regs_wr_idx == tap_idx);
      for (byte_idx = 0; byte_idx < REGS_TAP_BYTES; byte_idx = byte_idx + 1) begin : g_byte
        localparam BYTE_LSB = byte_idx * REGS_BYTE_W;
        localparam BYTE_W = (BCOEFF - BYTE_LSB < REGS_BYTE_W) ? (BCOEFF - BYTE_LSB) : REGS_BYTE_W;
        reg [BYTE_W-1:0] regs_tap_byte;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            regs_tap_byte <= {BYTE_W{1'b0}};
          end else if (regs_tap_we && slv_wr_strb[byte_idx]) begin
            regs_tap_byte <= slv_wr_data[BYTE_LSB+:BYTE_W];
          end
        end
        assign regs_shadow_taps[tap_idx*BCOEFF+BYTE_LSB+:BYTE_W] = regs_tap_byte;
      end
    end
  endgenerate

  // Tap read multiplexer input: the shadow taps as words.
  wire [BCOEFF-1:0] regs_tap_word[0:HBD_KC-1];

  generate
    for (tap_idx = 0; tap_idx < HBD_KC; tap_idx = tap_idx + 1) begin : g_tap_word
      assign regs_tap_word[tap_idx] = regs_shadow_taps[tap_idx*BCOEFF+:BCOEFF];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read decode on the strobe's word address (a register): the answer, data and
  // error flag, feeds RDATA and RRESP, which load at the end of the strobe.
  // ---------------------------------------------------------------------------
  wire [REGS_IDX_W-1:0] regs_rd_idx = slv_rd_word[REGS_IDX_W-1:0];
  wire regs_rd_status = (slv_rd_word == REGS_WORD_STATUS);
  wire regs_rd_commit = (slv_rd_word == REGS_WORD_COMMIT);
  wire regs_rd_qout = (slv_rd_word == REGS_WORD_QOUT);
  wire regs_rd_coeff = (slv_rd_word[REGS_WORD_W-1:REGS_IDX_W] == REGS_COEFF_PAGE) &&
      ({1'b0, regs_rd_idx} < REGS_N_TAPS);
  wire [BCOEFF-1:0] regs_rd_tap = regs_tap_word[regs_rd_idx[HBD_OW-1:0]];

  always @(*) begin
    regs_rd_data = {HBD_AXIL_DW{1'b0}};
    regs_rd_err  = 1'b0;
    if (regs_rd_status) begin
      regs_rd_data[HBD_STATUS_BUSY]     = cc_busy || regs_commit_start;
      regs_rd_data[HBD_STATUS_REJECTED] = cc_rejected;
      regs_rd_data[HBD_STATUS_SAT]      = regs_sat;
    end else if (regs_rd_commit) begin
      regs_rd_data = {HBD_AXIL_DW{1'b0}};  // write-only: reads as 0
    end else if (regs_rd_qout) begin
      regs_rd_data[HBD_QW-1:0] = regs_shadow_qout;
    end else if (regs_rd_coeff) begin
      regs_rd_data = {{(HBD_AXIL_DW - BCOEFF) {regs_rd_tap[BCOEFF-1]}}, regs_rd_tap};
    end else begin
      regs_rd_err = 1'b1;  // unmapped: SLVERR, data 0
    end
  end

  // The read strobe needs no action here: reads have no side effect.
  wire unused_rd_en = slv_rd_en;

endmodule
