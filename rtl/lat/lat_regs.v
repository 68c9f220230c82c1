// Register file of the lattice FIR on the shared AXI4-Lite slave: STATUS (BUSY, sticky SAT,
// write one to clear), COMMIT and the shadow coefficients K[1..M]. Decodes the one-cycle
// register port and answers it in the same cycle; the shadow and COMMIT are locked (SLVERR)
// from the edge at which a commit takes effect until the swap wave has finished.
module lat_regs (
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
    bank_busy,
    eng_sat_s2,
    out_sat_s3,
    regs_commit_start,
    regs_shadow_k
);

  parameter M = 8;  // lattice stages
  parameter BIN = 16;  // input sample width, signed
  parameter BK = 16;  // reflection coefficient width, signed
  parameter GUARD = 3;  // integer headroom bits of the internal word
  parameter BOUT = 16;  // output sample width, signed
  parameter E = 1;  // stage engines

  `include "lat_params.vh"
  `include "lat_regs.vh"

  input wire clk;
  input wire rst_n;
  // AXI4-Lite slave
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [LAT_AXIL_AW-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [LAT_AXIL_DW-1:0] s_axil_wdata;
  input wire [LAT_AXIL_DW/8-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [LAT_AXIL_AW-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [LAT_AXIL_DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  // swap wave in progress, saturation pulses of the engines and the output stage
  input wire bank_busy;
  input wire [LAT_EU-1:0] eng_sat_s2;
  input wire out_sat_s3;
  // commit start and the shadow bank
  output reg regs_commit_start;
  output wire [M*BK-1:0] regs_shadow_k;

  localparam REGS_BYTE_W = 8;
  localparam REGS_K_BYTES = (BK + REGS_BYTE_W - 1) / REGS_BYTE_W;
  localparam [LAT_K_IDX_W:0] REGS_M = M[LAT_K_IDX_W:0];  // one bit wider: M = 32 fits

  // ---------------------------------------------------------------------------
  // Channel logic: the shared slave turns AXI4-Lite into a register port.
  // ---------------------------------------------------------------------------
  wire reg_wr_en;
  wire [LAT_WORD_W-1:0] reg_wr_addr;
  wire [LAT_AXIL_DW-1:0] reg_wr_data;
  wire [LAT_AXIL_DW/8-1:0] reg_wr_strb;
  wire reg_wr_err;
  wire reg_rd_en;
  wire [LAT_WORD_W-1:0] reg_rd_addr;
  reg [LAT_AXIL_DW-1:0] reg_rd_data;
  reg reg_rd_err;

  dsp_axil_slave #(
      .ADDR_W(LAT_AXIL_AW)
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
      .reg_wr_en     (reg_wr_en),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_strb   (reg_wr_strb),
      .reg_wr_err    (reg_wr_err),
      .reg_rd_en     (reg_rd_en),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (reg_rd_data),
      .reg_rd_err    (reg_rd_err)
  );

  // ---------------------------------------------------------------------------
  // Write decode. The K window is one page of 32 words from 0x100: its page
  // bits select it and the low five bits are m-1.
  // ---------------------------------------------------------------------------
  wire [LAT_K_IDX_W-1:0] regs_wr_idx = reg_wr_addr[LAT_K_IDX_W-1:0];
  wire regs_wr_status = (reg_wr_addr == LAT_WORD_STATUS);
  wire regs_wr_commit = (reg_wr_addr == LAT_WORD_COMMIT);
  wire regs_wr_k = (reg_wr_addr[LAT_WORD_W-1:LAT_K_IDX_W] == LAT_K_PAGE) &&
      ({1'b0, regs_wr_idx} < REGS_M);

  // BUSY and the lock: from the start pulse until the wave has replaced K[M].
  wire regs_busy = regs_commit_start || bank_busy;

  // Unmapped offsets, and the shadow or COMMIT while BUSY, are refused. STATUS
  // is writable at any time (write one to clear SAT).
  assign reg_wr_err = !(regs_wr_status || regs_wr_commit || regs_wr_k) ||
      ((regs_wr_commit || regs_wr_k) && regs_busy);
  wire regs_wr_ok = reg_wr_en && !reg_wr_err;

  wire regs_commit_start_next = regs_wr_ok && regs_wr_commit && reg_wr_strb[0] &&
      reg_wr_data[LAT_COMMIT_START];
  wire regs_sat_clear = regs_wr_ok && regs_wr_status && reg_wr_strb[0] &&
      reg_wr_data[LAT_STATUS_SAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_commit_start <= 1'b0;
    end else begin
      regs_commit_start <= regs_commit_start_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Sticky SAT: any saturation pulse sets it, and wins over a clearing write
  // in the same cycle.
  // ---------------------------------------------------------------------------
  reg  regs_sat;
  wire regs_sat_set = (|eng_sat_s2) || out_sat_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_sat <= 1'b0;
    end else if (regs_sat_set) begin
      regs_sat <= 1'b1;
    end else if (regs_sat_clear) begin
      regs_sat <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow bank. Each byte of each coefficient has its own load enable: a
  // partial write keeps the other bytes, which is the old sign-extended image
  // with the strobed bytes replaced, cut to BK bits.
  // ---------------------------------------------------------------------------
  genvar stage_idx;
  genvar byte_idx;
  generate
    for (stage_idx = 0; stage_idx < M; stage_idx = stage_idx + 1) begin : g_k
      wire regs_k_we = regs_wr_ok && regs_wr_k && (regs_wr_idx == stage_idx);
      for (byte_idx = 0; byte_idx < REGS_K_BYTES; byte_idx = byte_idx + 1) begin : g_byte
        localparam BYTE_LSB = byte_idx * REGS_BYTE_W;
        localparam BYTE_W = (BK - BYTE_LSB < REGS_BYTE_W) ? (BK - BYTE_LSB) : REGS_BYTE_W;
        reg [BYTE_W-1:0] regs_k_byte;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            regs_k_byte <= {BYTE_W{1'b0}};
          end else if (regs_k_we && reg_wr_strb[byte_idx]) begin
            regs_k_byte <= reg_wr_data[BYTE_LSB+:BYTE_W];
          end
        end
        assign regs_shadow_k[stage_idx*BK+BYTE_LSB+:BYTE_W] = regs_k_byte;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read decode, answered in the strobe cycle. Index values past M read zero
  // through the candidate list but are refused by the decode anyway.
  // ---------------------------------------------------------------------------
  localparam REGS_K_CAND = 1 << LAT_K_IDX_W;

  wire [LAT_K_IDX_W-1:0] regs_rd_idx = reg_rd_addr[LAT_K_IDX_W-1:0];
  wire regs_rd_status = (reg_rd_addr == LAT_WORD_STATUS);
  wire regs_rd_commit = (reg_rd_addr == LAT_WORD_COMMIT);
  wire regs_rd_k = (reg_rd_addr[LAT_WORD_W-1:LAT_K_IDX_W] == LAT_K_PAGE) &&
      ({1'b0, regs_rd_idx} < REGS_M);

  wire [BK-1:0] regs_k_cand[0:REGS_K_CAND-1];

  genvar cand_idx;
  generate
    for (cand_idx = 0; cand_idx < REGS_K_CAND; cand_idx = cand_idx + 1) begin : g_k_cand
      if (cand_idx < M) begin : g_word
        assign regs_k_cand[cand_idx] = regs_shadow_k[cand_idx*BK+:BK];
      end else begin : g_zero
        assign regs_k_cand[cand_idx] = {BK{1'b0}};
      end
    end
  endgenerate

  wire [BK-1:0] regs_rd_k_word = regs_k_cand[regs_rd_idx];

  always @(*) begin
    reg_rd_data = {LAT_AXIL_DW{1'b0}};
    reg_rd_err  = 1'b0;
    if (regs_rd_status) begin
      reg_rd_data[LAT_STATUS_BUSY] = regs_busy;
      reg_rd_data[LAT_STATUS_SAT]  = regs_sat;
    end else if (regs_rd_commit) begin
      reg_rd_data = {LAT_AXIL_DW{1'b0}};  // write-only: reads as 0
    end else if (regs_rd_k) begin
      reg_rd_data = {{(LAT_AXIL_DW - BK) {regs_rd_k_word[BK-1]}}, regs_rd_k_word};
    end else begin
      reg_rd_err = 1'b1;
    end
  end

  // The read strobe only qualifies the answer in the slave; the answer is a
  // function of the address alone. Data bits above every field and strobes of
  // bytes above the widest field are ignored.
  wire unused_regs_inputs = &{1'b0, reg_rd_en, reg_wr_data[LAT_AXIL_DW-1:BK],
      reg_wr_strb[LAT_AXIL_DW/8-1:REGS_K_BYTES]};

endmodule
