// AXI4-Lite register slave of the FIR core: STATUS, COMMIT, QOUT and the shadow tap bank
// COEFF[0..N-1]. One write and one read outstanding, every output from a flop. The shadow
// is locked (writes get SLVERR) from the write that starts a commit until the check ends.
module fir_axil_regs #(
    parameter N      = 32,  // taps
    parameter BIN    = 8,   // input sample width, signed
    parameter BCOEFF = 12,  // tap width, signed
    parameter BACC   = 24,  // accumulator width
    parameter BOUT   = 12,  // output sample width, signed
    parameter L      = 4    // MAC lanes
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // AXI4-Lite slave
    input  wire                    s_axil_awvalid,
    output reg                     s_axil_awready,
    input  wire [            11:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_wvalid,
    output reg                     s_axil_wready,
    input  wire [            31:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    output reg                     s_axil_bvalid,
    input  wire                    s_axil_bready,
    output reg  [             1:0] s_axil_bresp,
    input  wire                    s_axil_arvalid,
    output reg                     s_axil_arready,
    input  wire [            11:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    output reg                     s_axil_rvalid,
    input  wire                    s_axil_rready,
    output reg  [            31:0] s_axil_rdata,
    output reg  [             1:0] s_axil_rresp,
    // commit check status
    input  wire                    cc_busy,
    input  wire                    cc_rejected,
    // commit start and the shadow bank
    output reg                     regs_commit_start,
    output wire [    N*BCOEFF-1:0] regs_shadow_taps,
    output reg  [$clog2(BACC)-1:0] regs_shadow_qout    // FIR_QW bits
);

  `include "fir_params.vh"
  `include "fir_regs.vh"

  // ---------------------------------------------------------------------------
  // Address map in words (byte address bits 11:2). The COEFF window is one
  // 1 KiB page of 256 words: its page bits select it and the low word bits are
  // the tap index, so the decode is compares with constants only.
  // ---------------------------------------------------------------------------
  localparam REGS_WORD_LSB = 2;  // byte address bits 1:0 are ignored
  localparam REGS_WORD_W = FIR_AXIL_AW - REGS_WORD_LSB;
  localparam REGS_IDX_W = 8;  // tap index bits in the COEFF page (256 taps at most)
  localparam REGS_PAGE_W = REGS_WORD_W - REGS_IDX_W;
  localparam [REGS_WORD_W-1:0] REGS_WORD_STATUS = FIR_REG_STATUS[FIR_AXIL_AW-1:REGS_WORD_LSB];
  localparam [REGS_WORD_W-1:0] REGS_WORD_COMMIT = FIR_REG_COMMIT[FIR_AXIL_AW-1:REGS_WORD_LSB];
  localparam [REGS_WORD_W-1:0] REGS_WORD_QOUT = FIR_REG_QOUT[FIR_AXIL_AW-1:REGS_WORD_LSB];
  localparam [REGS_PAGE_W-1:0] REGS_COEFF_PAGE =
      FIR_REG_COEFF_BASE[FIR_AXIL_AW-1:REGS_WORD_LSB+REGS_IDX_W];
  localparam [REGS_IDX_W:0] REGS_N_TAPS = N[REGS_IDX_W:0];  // one bit wider: N = 256 fits

  // Write data kept for the write: the widest field (a tap or QOUT) and its bytes.
  localparam REGS_BYTE_W = 8;
  localparam REGS_TAP_BYTES = (BCOEFF + REGS_BYTE_W - 1) / REGS_BYTE_W;
  localparam REGS_WD_W = (BCOEFF > FIR_QW) ? BCOEFF : FIR_QW;
  localparam REGS_WS_W = (REGS_WD_W + REGS_BYTE_W - 1) / REGS_BYTE_W;
  localparam REGS_QOUT_LIMIT = BACC - 1;  // largest legal QOUT field
  localparam [FIR_QW-1:0] REGS_QOUT_MAX = REGS_QOUT_LIMIT[FIR_QW-1:0];

  // PROT is accepted and ignored; address bits 1:0 and the data and strobe bytes
  // above every field are ignored as well.
  wire regs_unused_inputs = &{
    1'b0,
    s_axil_awprot,
    s_axil_arprot,
    s_axil_awaddr[REGS_WORD_LSB-1:0],
    s_axil_araddr[REGS_WORD_LSB-1:0],
    s_axil_wdata[FIR_AXIL_DW-1:REGS_WD_W],
    s_axil_wstrb[FIR_AXIL_DW/REGS_BYTE_W-1:REGS_WS_W]
  };

  // ---------------------------------------------------------------------------
  // Write channels. AW and W are each held in a register once taken, in either
  // order or together; the write executes on the edge after both are held and
  // raises BVALID. No AW or W is taken again until the B handshake.
  // ---------------------------------------------------------------------------
  reg regs_aw_full;
  reg [REGS_WORD_W-1:0] regs_aw_word;
  reg regs_w_full;
  reg [REGS_WD_W-1:0] regs_w_data;
  reg [REGS_WS_W-1:0] regs_w_strb;

  wire regs_aw_hs = s_axil_awvalid && s_axil_awready;
  wire regs_w_hs = s_axil_wvalid && s_axil_wready;
  wire regs_b_hs = s_axil_bvalid && s_axil_bready;
  wire regs_wr_exec = regs_aw_full && regs_w_full;

  wire regs_aw_full_next = regs_aw_hs || (regs_aw_full && !regs_wr_exec);
  wire regs_w_full_next = regs_w_hs || (regs_w_full && !regs_wr_exec);
  wire regs_bvalid_next = regs_wr_exec || (s_axil_bvalid && !regs_b_hs);

  // Write decode on the held address.
  wire [REGS_IDX_W-1:0] regs_aw_idx = regs_aw_word[REGS_IDX_W-1:0];
  wire regs_wr_commit = (regs_aw_word == REGS_WORD_COMMIT);
  wire regs_wr_qout = (regs_aw_word == REGS_WORD_QOUT);
  wire regs_wr_coeff = (regs_aw_word[REGS_WORD_W-1:REGS_IDX_W] == REGS_COEFF_PAGE) &&
      ({1'b0, regs_aw_idx} < REGS_N_TAPS);

  // The shadow is locked from the commit write (start pulse) until the check ends.
  wire regs_locked = cc_busy || regs_commit_start;

  // QOUT lies in byte 0: the merged field is the new byte 0 or the old field.
  wire [FIR_QW-1:0] regs_qout_merged = regs_w_strb[0] ? regs_w_data[FIR_QW-1:0] : regs_shadow_qout;
  wire regs_qout_range_err = ({1'b0, regs_qout_merged} > {1'b0, REGS_QOUT_MAX});

  // STATUS, unmapped offsets, a locked shadow and an illegal QOUT are refused.
  wire regs_wr_err = !(regs_wr_commit || regs_wr_qout || regs_wr_coeff) || regs_locked ||
      (regs_wr_qout && regs_qout_range_err);
  wire regs_wr_ok = regs_wr_exec && !regs_wr_err;

  wire regs_qout_we = regs_wr_ok && regs_wr_qout && regs_w_strb[0];
  wire regs_commit_start_next = regs_wr_ok && regs_wr_commit && regs_w_strb[0] &&
      regs_w_data[FIR_COMMIT_START];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_aw_full      <= 1'b0;
      regs_w_full       <= 1'b0;
      s_axil_awready    <= 1'b0;
      s_axil_wready     <= 1'b0;
      s_axil_bvalid     <= 1'b0;
      s_axil_bresp      <= FIR_RESP_OKAY;
      regs_commit_start <= 1'b0;
    end else begin
      regs_aw_full      <= regs_aw_full_next;
      regs_w_full       <= regs_w_full_next;
      // Readies rise after reset and after each B handshake.
      s_axil_awready    <= !regs_aw_full_next && !regs_bvalid_next;
      s_axil_wready     <= !regs_w_full_next && !regs_bvalid_next;
      s_axil_bvalid     <= regs_bvalid_next;
      regs_commit_start <= regs_commit_start_next;
      if (regs_wr_exec) begin
        s_axil_bresp <= regs_wr_err ? FIR_RESP_SLVERR : FIR_RESP_OKAY;
      end
    end
  end

  // Payload registers: qualified by the full flags, so no reset.
  always @(posedge clk) begin
    if (regs_aw_hs) begin
      regs_aw_word <= s_axil_awaddr[FIR_AXIL_AW-1:REGS_WORD_LSB];
    end
    if (regs_w_hs) begin
      regs_w_data <= s_axil_wdata[REGS_WD_W-1:0];
      regs_w_strb <= s_axil_wstrb[REGS_WS_W-1:0];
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
      regs_shadow_qout <= FIR_QOUT_RST[FIR_QW-1:0];
    end else if (regs_qout_we) begin
      regs_shadow_qout <= regs_w_data[FIR_QW-1:0];
    end
  end

  genvar tap_idx;
  genvar byte_idx;
  generate
    for (tap_idx = 0; tap_idx < N; tap_idx = tap_idx + 1) begin : g_tap
      wire regs_tap_we = regs_wr_ok && regs_wr_coeff && (regs_aw_idx == tap_idx);
      for (byte_idx = 0; byte_idx < REGS_TAP_BYTES; byte_idx = byte_idx + 1) begin : g_byte
        localparam BYTE_LSB = byte_idx * REGS_BYTE_W;
        localparam BYTE_W = (BCOEFF - BYTE_LSB < REGS_BYTE_W) ? (BCOEFF - BYTE_LSB) : REGS_BYTE_W;
        reg [BYTE_W-1:0] regs_tap_byte;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            regs_tap_byte <= {BYTE_W{1'b0}};
          end else if (regs_tap_we && regs_w_strb[byte_idx]) begin
            regs_tap_byte <= regs_w_data[BYTE_LSB+:BYTE_W];
          end
        end
        assign regs_shadow_taps[tap_idx*BCOEFF+BYTE_LSB+:BYTE_W] = regs_tap_byte;
      end
    end
  endgenerate

  // Tap read multiplexer input: the shadow taps as words.
  wire [BCOEFF-1:0] regs_tap_word[0:N-1];

  generate
    for (tap_idx = 0; tap_idx < N; tap_idx = tap_idx + 1) begin : g_tap_word
      assign regs_tap_word[tap_idx] = regs_shadow_taps[tap_idx*BCOEFF+:BCOEFF];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read channel. The address is held on the AR handshake; the read data
  // register loads on the next edge (only then) and RVALID rises with it.
  // ---------------------------------------------------------------------------
  reg regs_ar_full;
  reg [REGS_WORD_W-1:0] regs_ar_word;

  wire regs_ar_hs = s_axil_arvalid && s_axil_arready;
  wire regs_r_hs = s_axil_rvalid && s_axil_rready;

  // Read decode on the held address.
  wire [REGS_IDX_W-1:0] regs_ar_idx = regs_ar_word[REGS_IDX_W-1:0];
  wire regs_rd_status = (regs_ar_word == REGS_WORD_STATUS);
  wire regs_rd_commit = (regs_ar_word == REGS_WORD_COMMIT);
  wire regs_rd_qout = (regs_ar_word == REGS_WORD_QOUT);
  wire regs_rd_coeff = (regs_ar_word[REGS_WORD_W-1:REGS_IDX_W] == REGS_COEFF_PAGE) &&
      ({1'b0, regs_ar_idx} < REGS_N_TAPS);
  wire [BCOEFF-1:0] regs_rd_tap = regs_tap_word[regs_ar_idx[FIR_AW-1:0]];

  reg [FIR_AXIL_DW-1:0] regs_rd_data;
  reg [1:0] regs_rd_resp;

  always @(*) begin
    regs_rd_data = {FIR_AXIL_DW{1'b0}};
    regs_rd_resp = FIR_RESP_OKAY;
    if (regs_rd_status) begin
      regs_rd_data[FIR_STATUS_BUSY]     = cc_busy || regs_commit_start;
      regs_rd_data[FIR_STATUS_REJECTED] = cc_rejected;
    end else if (regs_rd_commit) begin
      regs_rd_data = {FIR_AXIL_DW{1'b0}};  // write-only: reads as 0
    end else if (regs_rd_qout) begin
      regs_rd_data[FIR_QW-1:0] = regs_shadow_qout;
    end else if (regs_rd_coeff) begin
      regs_rd_data = {{(FIR_AXIL_DW - BCOEFF) {regs_rd_tap[BCOEFF-1]}}, regs_rd_tap};
    end else begin
      regs_rd_resp = FIR_RESP_SLVERR;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ar_full   <= 1'b0;
      s_axil_arready <= 1'b0;
      s_axil_rvalid  <= 1'b0;
      s_axil_rdata   <= {FIR_AXIL_DW{1'b0}};
      s_axil_rresp   <= FIR_RESP_OKAY;
    end else begin
      regs_ar_full   <= regs_ar_hs;
      // ARREADY rises after reset and after each R handshake.
      s_axil_arready <= !regs_ar_hs && !regs_ar_full && !(s_axil_rvalid && !regs_r_hs);
      if (regs_ar_full) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rdata  <= regs_rd_data;
        s_axil_rresp  <= regs_rd_resp;
      end else if (regs_r_hs) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (regs_ar_hs) begin
      regs_ar_word <= s_axil_araddr[FIR_AXIL_AW-1:REGS_WORD_LSB];
    end
  end

endmodule
