// AXI4-Lite slave front end: the five channels turned into a one-cycle register port (a write
// strobe and a read strobe) that the block's register file answers in the same cycle. AW and W
// in either order or together; every output, AXI and register port, comes from a flop. With
// OUTSTANDING = 2 one request per direction waits behind the one awaiting its response, which
// sustains one write and one read every two cycles. The slave never knows the register map.
module dsp_axil_slave #(
    parameter ADDR_W      = 12,  // byte address width
    parameter OUTSTANDING = 2    // writes (and reads) in flight at most: 1 or 2
) (
    input  wire              clk,
    input  wire              rst_n,
    // AXI4-Lite slave
    input  wire              s_axil_awvalid,
    output reg               s_axil_awready,
    input  wire [ADDR_W-1:0] s_axil_awaddr,
    input  wire [       2:0] s_axil_awprot,
    input  wire              s_axil_wvalid,
    output reg               s_axil_wready,
    input  wire [      31:0] s_axil_wdata,
    input  wire [       3:0] s_axil_wstrb,
    output reg               s_axil_bvalid,
    input  wire              s_axil_bready,
    output reg  [       1:0] s_axil_bresp,
    input  wire              s_axil_arvalid,
    output reg               s_axil_arready,
    input  wire [ADDR_W-1:0] s_axil_araddr,
    input  wire [       2:0] s_axil_arprot,
    output reg               s_axil_rvalid,
    input  wire              s_axil_rready,
    output reg  [      31:0] s_axil_rdata,
    output reg  [       1:0] s_axil_rresp,
    // register port: strobes and payload from flops, answers in the strobe cycle
    output reg               reg_wr_en,
    output reg  [ADDR_W-3:0] reg_wr_addr,
    output reg  [      31:0] reg_wr_data,
    output reg  [       3:0] reg_wr_strb,
    input  wire              reg_wr_err,
    output reg               reg_rd_en,
    output reg  [ADDR_W-3:0] reg_rd_addr,
    input  wire [      31:0] reg_rd_data,
    input  wire              reg_rd_err
);

  localparam SLV_WORD_LSB = 2;  // byte address bits 1:0 are ignored
  localparam SLV_WORD_W = ADDR_W - SLV_WORD_LSB;
  localparam [1:0] SLV_RESP_OKAY = 2'b00;
  localparam [1:0] SLV_RESP_SLVERR = 2'b10;
  // 1: a request may wait in its holding register behind the one awaiting its response.
  localparam [0:0] SLV_HOLD_BEHIND = (OUTSTANDING > 1) ? 1'b1 : 1'b0;

  // ---------------------------------------------------------------------------
  // Elaboration checks: an illegal set instantiates a module that does not
  // exist, named after the broken rule.
  // ---------------------------------------------------------------------------
  generate
    if (ADDR_W < 3 || ADDR_W > 32) begin : g_chk_addr_w
      dsp_illegal_addr_w_out_of_range u_dsp_illegal_addr_w_out_of_range ();
    end
    if (OUTSTANDING < 1 || OUTSTANDING > 2) begin : g_chk_outstanding
      dsp_illegal_outstanding_out_of_range u_dsp_illegal_outstanding_out_of_range ();
    end
  endgenerate

  // PROT is accepted and ignored, and so are the byte address bits 1:0.
  wire slv_unused_inputs = &{
    1'b0,
    s_axil_awprot,
    s_axil_arprot,
    s_axil_awaddr[SLV_WORD_LSB-1:0],
    s_axil_araddr[SLV_WORD_LSB-1:0]
  };

  // ---------------------------------------------------------------------------
  // Write. AW and W each have a holding register. A write is strobed on the
  // edge at which both halves are held or handshaking and the response
  // register is free after that edge: no strobe in the cycle ending there
  // (its response loads on that edge) and no BVALID that stays high.
  // ---------------------------------------------------------------------------
  reg slv_aw_full;
  reg [SLV_WORD_W-1:0] slv_aw_word;
  reg slv_w_full;
  reg [31:0] slv_w_data;
  reg [3:0] slv_w_strb;

  wire slv_aw_hs = s_axil_awvalid && s_axil_awready;
  wire slv_w_hs = s_axil_wvalid && s_axil_wready;
  wire slv_b_stays = s_axil_bvalid && !s_axil_bready;
  wire                 slv_wr_start = (slv_aw_full || slv_aw_hs) && (slv_w_full || slv_w_hs) &&
      !reg_wr_en && !slv_b_stays;

  wire slv_aw_full_next = (slv_aw_full || slv_aw_hs) && !slv_wr_start;
  wire slv_w_full_next = (slv_w_full || slv_w_hs) && !slv_wr_start;
  wire slv_bvalid_next = reg_wr_en || slv_b_stays;
  // A write strobed or answered after this edge; with one write in flight it blocks AW and W.
  wire slv_wr_busy_next = slv_wr_start || slv_bvalid_next;
  wire slv_awready_next = !slv_aw_full_next && (SLV_HOLD_BEHIND || !slv_wr_busy_next);
  wire slv_wready_next = !slv_w_full_next && (SLV_HOLD_BEHIND || !slv_wr_busy_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_aw_full    <= 1'b0;
      slv_w_full     <= 1'b0;
      s_axil_awready <= 1'b0;
      s_axil_wready  <= 1'b0;
      reg_wr_en      <= 1'b0;
      s_axil_bvalid  <= 1'b0;
      s_axil_bresp   <= SLV_RESP_OKAY;
    end else begin
      slv_aw_full    <= slv_aw_full_next;
      slv_w_full     <= slv_w_full_next;
      // Readies rise on the first edge after reset and whenever the holding register frees.
      s_axil_awready <= slv_awready_next;
      s_axil_wready  <= slv_wready_next;
      reg_wr_en      <= slv_wr_start;
      s_axil_bvalid  <= slv_bvalid_next;
      if (reg_wr_en) begin
        s_axil_bresp <= reg_wr_err ? SLV_RESP_SLVERR : SLV_RESP_OKAY;
      end
    end
  end

  // Holding registers load only for a half that is not strobed at once, the strobe payload only
  // with the strobe; the full flags and the strobe qualify them, so no reset. The payload
  // multiplexers select on the full flags.
  always @(posedge clk) begin
    if (slv_aw_hs && !slv_wr_start) begin
      slv_aw_word <= s_axil_awaddr[ADDR_W-1:SLV_WORD_LSB];
    end
    if (slv_w_hs && !slv_wr_start) begin
      slv_w_data <= s_axil_wdata;
      slv_w_strb <= s_axil_wstrb;
    end
    if (slv_wr_start) begin
      reg_wr_addr <= slv_aw_full ? slv_aw_word : s_axil_awaddr[ADDR_W-1:SLV_WORD_LSB];
      reg_wr_data <= slv_w_full ? slv_w_data : s_axil_wdata;
      reg_wr_strb <= slv_w_full ? slv_w_strb : s_axil_wstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // Read. AR has a holding register; a read is strobed on the edge at which
  // its address is held or handshaking and the read data register is free
  // after that edge. RDATA and RRESP load from the answer at the end of the
  // strobe cycle, and RVALID rises with them.
  // ---------------------------------------------------------------------------
  reg slv_ar_full;
  reg [SLV_WORD_W-1:0] slv_ar_word;

  wire slv_ar_hs = s_axil_arvalid && s_axil_arready;
  wire slv_r_stays = s_axil_rvalid && !s_axil_rready;
  wire slv_rd_start = (slv_ar_full || slv_ar_hs) && !reg_rd_en && !slv_r_stays;

  wire slv_ar_full_next = (slv_ar_full || slv_ar_hs) && !slv_rd_start;
  wire slv_rvalid_next = reg_rd_en || slv_r_stays;
  wire slv_rd_busy_next = slv_rd_start || slv_rvalid_next;
  wire slv_arready_next = !slv_ar_full_next && (SLV_HOLD_BEHIND || !slv_rd_busy_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slv_ar_full    <= 1'b0;
      s_axil_arready <= 1'b0;
      reg_rd_en      <= 1'b0;
      s_axil_rvalid  <= 1'b0;
      s_axil_rdata   <= 32'd0;
      s_axil_rresp   <= SLV_RESP_OKAY;
    end else begin
      slv_ar_full    <= slv_ar_full_next;
      s_axil_arready <= slv_arready_next;
      reg_rd_en      <= slv_rd_start;
      s_axil_rvalid  <= slv_rvalid_next;
      if (reg_rd_en) begin
        s_axil_rdata <= reg_rd_data;
        s_axil_rresp <= reg_rd_err ? SLV_RESP_SLVERR : SLV_RESP_OKAY;
      end
    end
  end

  always @(posedge clk) begin
    if (slv_ar_hs && !slv_rd_start) begin
      slv_ar_word <= s_axil_araddr[ADDR_W-1:SLV_WORD_LSB];
    end
    if (slv_rd_start) begin
      reg_rd_addr <= slv_ar_full ? slv_ar_word : s_axil_araddr[ADDR_W-1:SLV_WORD_LSB];
    end
  end

endmodule
