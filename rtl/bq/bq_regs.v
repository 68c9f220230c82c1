// AXI4-Lite register file of the biquad cascade on dsp_axil_slave: STATUS (BUSY, REJECTED, sticky
// SAT), COMMIT, and the shadow bank SECTIONS, SHIFT[s], COEFF[s][c]. The shadow is locked (writes
// get SLVERR) from the write that starts a commit until the check or the swap ends.
module bq_regs #(
    parameter NSEC   = 4,   // sections built
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // coefficient width, signed, two integer bits
    parameter BDATA  = 24,  // section data width
    parameter BACC   = 48,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 1    // MAC engines
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // AXI4-Lite slave
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [                 11:0] s_axil_awaddr,
    input  wire [                  2:0] s_axil_awprot,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    input  wire [                 31:0] s_axil_wdata,
    input  wire [                  3:0] s_axil_wstrb,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    output wire [                  1:0] s_axil_bresp,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    input  wire [                 11:0] s_axil_araddr,
    input  wire [                  2:0] s_axil_arprot,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,
    output wire [                 31:0] s_axil_rdata,
    output wire [                  1:0] s_axil_rresp,
    // commit check status and saturation events
    input  wire                         cc_busy,
    input  wire                         cc_rejected,
    input  wire [                L-1:0] eng_sat,
    input  wire                         out_sat,
    // commit start and the shadow bank
    output reg                          regs_commit_start,
    output wire [    NSEC*5*BCOEFF-1:0] regs_shadow_coeff,
    output wire [NSEC*$clog2(BACC)-1:0] regs_shadow_shift,
    output reg  [                  3:0] regs_shadow_sections
);

  `include "bq_params.vh"
  `include "bq_regs.vh"

  // ---------------------------------------------------------------------------
  // Address map in words (byte address bits 11:2). SHIFT is one page of eight
  // words, COEFF a page of eight sections of eight words; page bits select the
  // window and the low bits index it, so the decode compares with constants.
  // ---------------------------------------------------------------------------
  localparam REGS_WORD_W = BQ_AXIL_AW - 2;
  localparam REGS_SEC_IDX_W = 3;  // eight sections at most
  localparam REGS_COEF_IDX_W = 3;  // eight words per section, five mapped
  localparam [REGS_WORD_W-1:0] REGS_WORD_STATUS = BQ_REG_STATUS[BQ_AXIL_AW-1:2];
  localparam [REGS_WORD_W-1:0] REGS_WORD_COMMIT = BQ_REG_COMMIT[BQ_AXIL_AW-1:2];
  localparam [REGS_WORD_W-1:0] REGS_WORD_SECTIONS = BQ_REG_SECTIONS[BQ_AXIL_AW-1:2];
  localparam [REGS_WORD_W-REGS_SEC_IDX_W-1:0] REGS_SHIFT_PAGE =
      BQ_REG_SHIFT_BASE[BQ_AXIL_AW-1:2+REGS_SEC_IDX_W];
  localparam [REGS_WORD_W-REGS_SEC_IDX_W-REGS_COEF_IDX_W-1:0] REGS_COEFF_PAGE =
      BQ_REG_COEFF_BASE[BQ_AXIL_AW-1:2+REGS_SEC_IDX_W+REGS_COEF_IDX_W];
  localparam [REGS_SEC_IDX_W:0] REGS_NSEC = NSEC[REGS_SEC_IDX_W:0];  // one bit wider: NSEC = 8 fits
  localparam [REGS_COEF_IDX_W-1:0] REGS_NCOEF = BQ_NCOEF;
  localparam [BQ_SECTIONS_W-1:0] REGS_SECTIONS_MAX = NSEC[BQ_SECTIONS_W-1:0];
  localparam [BQ_SECTIONS_W-1:0] REGS_SECTIONS_ZERO = 0;
  localparam REGS_SHIFT_LIMIT = BACC - 1;  // largest legal SHIFT field
  // One bit wider than the field.
  localparam [BQ_SHW:0] REGS_SHIFT_MAX = REGS_SHIFT_LIMIT[BQ_SHW:0];

  localparam REGS_BYTE_W = 8;
  localparam REGS_COEF_BYTES = (BCOEFF + REGS_BYTE_W - 1) / REGS_BYTE_W;
  // Write data bits and strobes that any field uses: a coefficient, or byte 0.
  localparam REGS_WD_W = (BCOEFF > REGS_BYTE_W) ? BCOEFF : REGS_BYTE_W;
  localparam REGS_WS_W = (REGS_WD_W + REGS_BYTE_W - 1) / REGS_BYTE_W;

  // ---------------------------------------------------------------------------
  // AXI4-Lite channels: the common slave, answered through its register port.
  // ---------------------------------------------------------------------------
  wire                   regs_wr_en;
  wire [REGS_WORD_W-1:0] regs_wr_word;
  wire [ BQ_AXIL_DW-1:0] regs_wr_data;
  wire [            3:0] regs_wr_strb;
  wire                   regs_wr_err;
  wire                   regs_rd_en;
  wire [REGS_WORD_W-1:0] regs_rd_word;
  reg  [ BQ_AXIL_DW-1:0] regs_rd_data;
  reg                    regs_rd_err;

  dsp_axil_slave #(
      .ADDR_W(BQ_AXIL_AW)
  ) u_axil_slave (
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
      .reg_wr_en     (regs_wr_en),
      .reg_wr_addr   (regs_wr_word),
      .reg_wr_data   (regs_wr_data),
      .reg_wr_strb   (regs_wr_strb),
      .reg_wr_err    (regs_wr_err),
      .reg_rd_en     (regs_rd_en),
      .reg_rd_addr   (regs_rd_word),
      .reg_rd_data   (regs_rd_data),
      .reg_rd_err    (regs_rd_err)
  );

  // Data bits and strobes above every field are ignored.
  wire regs_unused_inputs = &{
    1'b0,
    regs_wr_data[BQ_AXIL_DW-1:REGS_WD_W],
    regs_wr_strb[3:REGS_WS_W]
  };

  // ---------------------------------------------------------------------------
  // Write decode on the strobe's word address.
  // ---------------------------------------------------------------------------
  localparam REGS_SEC_MSB = REGS_SEC_IDX_W + REGS_COEF_IDX_W - 1;
  wire [REGS_SEC_IDX_W-1:0] regs_wr_sec = regs_wr_word[REGS_SEC_MSB:REGS_COEF_IDX_W];
  wire [REGS_COEF_IDX_W-1:0] regs_wr_coef = regs_wr_word[REGS_COEF_IDX_W-1:0];
  wire [REGS_SEC_IDX_W-1:0] regs_wr_shift_idx = regs_wr_word[REGS_SEC_IDX_W-1:0];

  wire regs_wr_status = (regs_wr_word == REGS_WORD_STATUS);
  wire regs_wr_commit = (regs_wr_word == REGS_WORD_COMMIT);
  wire regs_wr_sections = (regs_wr_word == REGS_WORD_SECTIONS);
  wire regs_wr_shift = (regs_wr_word[REGS_WORD_W-1:REGS_SEC_IDX_W] == REGS_SHIFT_PAGE) &&
      ({1'b0, regs_wr_shift_idx} < REGS_NSEC);
  wire regs_wr_coeff =
      (regs_wr_word[REGS_WORD_W-1:REGS_SEC_IDX_W+REGS_COEF_IDX_W] == REGS_COEFF_PAGE) &&
      ({1'b0, regs_wr_sec} < REGS_NSEC) && (regs_wr_coef < REGS_NCOEF);

  // The shadow and COMMIT are locked from the commit write (start pulse) until the check ends.
  wire regs_locked = cc_busy || regs_commit_start;
  wire regs_wr_locked_reg = regs_wr_commit || regs_wr_sections || regs_wr_shift || regs_wr_coeff;

  // SECTIONS and SHIFT lie in byte 0: the merged field is the new byte or the old field.
  wire [BQ_SHW-1:0] regs_shift_word[0:NSEC-1];
  wire [BQ_SHW-1:0] regs_shift_old = regs_shift_word[regs_wr_shift_idx[BQ_SECIDX_W-1:0]];
  wire [BQ_SHW-1:0] regs_shift_merged = regs_wr_strb[0] ? regs_wr_data[BQ_SHW-1:0] : regs_shift_old;
  wire regs_shift_range_err = ({1'b0, regs_shift_merged} > REGS_SHIFT_MAX);
  wire [BQ_SECTIONS_W-1:0] regs_sections_merged =
      regs_wr_strb[0] ? regs_wr_data[BQ_SECTIONS_W-1:0] : regs_shadow_sections;
  wire regs_sections_range_err = (regs_sections_merged == REGS_SECTIONS_ZERO) ||
      (regs_sections_merged > REGS_SECTIONS_MAX);

  // Unmapped offsets, a locked register and an illegal field are refused.
  assign regs_wr_err = !(regs_wr_status || regs_wr_locked_reg) ||
      (regs_wr_locked_reg && regs_locked) ||
      (regs_wr_sections && regs_sections_range_err) ||
      (regs_wr_shift && regs_shift_range_err);
  wire regs_wr_ok = regs_wr_en && !regs_wr_err;

  wire regs_commit_start_next = regs_wr_ok && regs_wr_commit && regs_wr_strb[0] &&
      regs_wr_data[BQ_COMMIT_START];
  wire regs_sat_clear = regs_wr_ok && regs_wr_status && regs_wr_strb[0] &&
      regs_wr_data[BQ_STATUS_SAT];
  wire regs_sat_set = (|eng_sat) || out_sat;

  reg regs_sat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_commit_start <= 1'b0;
      regs_sat          <= 1'b0;
    end else begin
      regs_commit_start <= regs_commit_start_next;
      // A saturation in the cycle of the clearing write wins.
      regs_sat          <= regs_sat_set || (regs_sat && !regs_sat_clear);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow bank. SECTIONS and each SHIFT are one byte-0 field; each coefficient
  // byte has its own load enable (selected, accepted, strobed), so a partial
  // write keeps the other bytes of the old sign-extended image.
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_shadow_sections <= REGS_SECTIONS_MAX;
    end else if (regs_wr_ok && regs_wr_sections && regs_wr_strb[0]) begin
      regs_shadow_sections <= regs_wr_data[BQ_SECTIONS_W-1:0];
    end
  end

  genvar sec_idx;
  genvar coef_idx;
  genvar byte_idx;
  generate
    for (sec_idx = 0; sec_idx < NSEC; sec_idx = sec_idx + 1) begin : g_sec
      reg [BQ_SHW-1:0] regs_shift;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          regs_shift <= BQ_SHIFT_RST[BQ_SHW-1:0];
        end else if (regs_wr_ok && regs_wr_shift && regs_wr_strb[0] &&
                     (regs_wr_shift_idx == sec_idx)) begin
          regs_shift <= regs_wr_data[BQ_SHW-1:0];
        end
      end
      assign regs_shift_word[sec_idx] = regs_shift;
      assign regs_shadow_shift[sec_idx*BQ_SHW+:BQ_SHW] = regs_shift;

      for (coef_idx = 0; coef_idx < BQ_NCOEF; coef_idx = coef_idx + 1) begin : g_coef
        localparam COEF_LSB = (sec_idx * BQ_NCOEF + coef_idx) * BCOEFF;
        wire regs_coef_we = regs_wr_ok && regs_wr_coeff && (regs_wr_sec == sec_idx) &&
            (regs_wr_coef == coef_idx);
        for (byte_idx = 0; byte_idx < REGS_COEF_BYTES; byte_idx = byte_idx + 1) begin : g_byte
          localparam BYTE_LSB = byte_idx * REGS_BYTE_W;
          localparam BYTE_W = (BCOEFF - BYTE_LSB < REGS_BYTE_W) ? (BCOEFF - BYTE_LSB) : REGS_BYTE_W;
          reg [BYTE_W-1:0] regs_coef_byte;
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              regs_coef_byte <= {BYTE_W{1'b0}};
            end else if (regs_coef_we && regs_wr_strb[byte_idx]) begin
              regs_coef_byte <= regs_wr_data[BYTE_LSB+:BYTE_W];
            end
          end
          assign regs_shadow_coeff[COEF_LSB+BYTE_LSB+:BYTE_W] = regs_coef_byte;
        end
      end
    end
  endgenerate

  // Coefficient read multiplexer input: the shadow coefficients as words, section-major.
  wire [BCOEFF-1:0] regs_coef_word[0:NSEC*BQ_NCOEF-1];

  generate
    for (sec_idx = 0; sec_idx < NSEC * BQ_NCOEF; sec_idx = sec_idx + 1) begin : g_coef_word
      assign regs_coef_word[sec_idx] = regs_shadow_coeff[sec_idx*BCOEFF+:BCOEFF];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read decode on the strobe's word address; the answer goes back in the same
  // cycle and the slave registers it.
  // ---------------------------------------------------------------------------
  wire [REGS_SEC_IDX_W-1:0] regs_rd_sec = regs_rd_word[REGS_SEC_MSB:REGS_COEF_IDX_W];
  wire [REGS_COEF_IDX_W-1:0] regs_rd_coef = regs_rd_word[REGS_COEF_IDX_W-1:0];
  wire [REGS_SEC_IDX_W-1:0] regs_rd_shift_idx = regs_rd_word[REGS_SEC_IDX_W-1:0];

  wire regs_rd_status = (regs_rd_word == REGS_WORD_STATUS);
  wire regs_rd_commit = (regs_rd_word == REGS_WORD_COMMIT);
  wire regs_rd_sections = (regs_rd_word == REGS_WORD_SECTIONS);
  wire regs_rd_shift = (regs_rd_word[REGS_WORD_W-1:REGS_SEC_IDX_W] == REGS_SHIFT_PAGE) &&
      ({1'b0, regs_rd_shift_idx} < REGS_NSEC);
  wire regs_rd_coeff =
      (regs_rd_word[REGS_WORD_W-1:REGS_SEC_IDX_W+REGS_COEF_IDX_W] == REGS_COEFF_PAGE) &&
      ({1'b0, regs_rd_sec} < REGS_NSEC) && (regs_rd_coef < REGS_NCOEF);

  // Flat coefficient index 5*s + c, computed in a width that holds 5*7 + 4.
  localparam REGS_FLAT_W = $clog2(NSEC * BQ_NCOEF);  // at least 3
  localparam [REGS_FLAT_W-1:0] REGS_FLAT_STRIDE = BQ_NCOEF;
  wire [REGS_FLAT_W-1:0] regs_rd_flat =
      {{(REGS_FLAT_W - 3) {1'b0}}, regs_rd_sec} * REGS_FLAT_STRIDE +
      {{(REGS_FLAT_W - 3) {1'b0}}, regs_rd_coef};
  wire [BCOEFF-1:0] regs_rd_coef_word = regs_coef_word[regs_rd_flat];
  wire [BQ_SHW-1:0] regs_rd_shift_word = regs_shift_word[regs_rd_shift_idx[BQ_SECIDX_W-1:0]];

  always @(*) begin
    regs_rd_data = {BQ_AXIL_DW{1'b0}};
    regs_rd_err  = 1'b0;
    if (regs_rd_status) begin
      regs_rd_data[BQ_STATUS_BUSY]     = cc_busy || regs_commit_start;
      regs_rd_data[BQ_STATUS_REJECTED] = cc_rejected;
      regs_rd_data[BQ_STATUS_SAT]      = regs_sat;
    end else if (regs_rd_commit) begin
      regs_rd_data = {BQ_AXIL_DW{1'b0}};  // write-only: reads as 0
    end else if (regs_rd_sections) begin
      regs_rd_data[BQ_SECTIONS_W-1:0] = regs_shadow_sections;
    end else if (regs_rd_shift) begin
      regs_rd_data[BQ_SHW-1:0] = regs_rd_shift_word;
    end else if (regs_rd_coeff) begin
      regs_rd_data = {{(BQ_AXIL_DW - BCOEFF) {regs_rd_coef_word[BCOEFF-1]}}, regs_rd_coef_word};
    end else begin
      regs_rd_err = 1'b1;
    end
  end

  // The strobe qualifies the answer; nothing else of the read port is needed.
  wire regs_unused_rd_en = regs_rd_en;

endmodule
