// AXI4-Lite register file of the CIC decimator on the shared slave front end: STATUS (ENABLED,
// sticky SAT and FRAME_ERR, write-one-to-clear), CTRL (ENABLE), RATE (written only while
// disabled) and SHIFT, with byte strobes, range checks and SLVERR on every refused access.
module cic_regs #(
    parameter ORDER = 5,   // integrator and comb stages
    parameter D     = 1,   // differential delay of the combs
    parameter RMAX  = 64,  // largest decimation ratio
    parameter BIN   = 4,   // input width; 1 = one-bit modulator stream
    parameter BOUT  = 24,  // output width
    parameter NCH   = 1    // time-interleaved channels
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
    frm_enabled,
    frm_frame_err,
    rnd_sat,
    regs_enable,
    regs_enable_nxt,
    regs_rate,
    regs_shift
);

  `include "cic_params.vh"
  `include "cic_regs.vh"

  input wire clk;
  input wire rst_n;
  // AXI4-Lite slave
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [CIC_AXIL_AW-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [CIC_AXIL_DW-1:0] s_axil_wdata;
  input wire [CIC_AXIL_DW/8-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [CIC_AXIL_AW-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [CIC_AXIL_DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  // status events
  input wire frm_enabled;
  input wire frm_frame_err;
  input wire rnd_sat;
  // control fields; regs_enable_nxt is the value regs_enable takes on the next edge
  output reg regs_enable;
  output wire regs_enable_nxt;
  output reg [CIC_RW-1:0] regs_rate;
  output reg [CIC_SHW-1:0] regs_shift;

  localparam REGS_WORD_W = CIC_AXIL_AW - 2;  // word address width of the register port
  localparam [REGS_WORD_W-1:0] REGS_WORD_STATUS = CIC_REG_STATUS[CIC_AXIL_AW-1:2];
  localparam [REGS_WORD_W-1:0] REGS_WORD_CTRL = CIC_REG_CTRL[CIC_AXIL_AW-1:2];
  localparam [REGS_WORD_W-1:0] REGS_WORD_RATE = CIC_REG_RATE[CIC_AXIL_AW-1:2];
  localparam [REGS_WORD_W-1:0] REGS_WORD_SHIFT = CIC_REG_SHIFT[CIC_AXIL_AW-1:2];
  localparam [CIC_AXIL_DW-1:0] REGS_RATE_MIN = CIC_RATE_MIN;
  localparam [CIC_AXIL_DW-1:0] REGS_RATE_MAX = RMAX;
  localparam [CIC_AXIL_DW-1:0] REGS_SHIFT_MAX = CIC_BREG - 1;
  localparam [CIC_RW-1:0] REGS_RATE_RST = RMAX[CIC_RW-1:0];
  localparam [CIC_SHW-1:0] REGS_SHIFT_RST = CIC_SHIFT_RST[CIC_SHW-1:0];

  // Register port of the slave: strobes and payload from flops, answered in the same cycle.
  wire reg_wr_en;
  wire [REGS_WORD_W-1:0] reg_wr_addr;
  wire [CIC_AXIL_DW-1:0] reg_wr_data;
  wire [CIC_AXIL_DW/8-1:0] reg_wr_strb;
  reg reg_wr_err;
  wire reg_rd_en;
  wire [REGS_WORD_W-1:0] reg_rd_addr;
  reg [CIC_AXIL_DW-1:0] reg_rd_data;
  reg reg_rd_err;

  dsp_axil_slave #(
      .ADDR_W(CIC_AXIL_AW)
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

  reg regs_sat;
  reg regs_frame_err;

  // The old image of a register with the strobed bytes of the write data.
  function [CIC_AXIL_DW-1:0] regs_merge;
    input [CIC_AXIL_DW-1:0] old_image;
    input [CIC_AXIL_DW-1:0] new_data;
    input [CIC_AXIL_DW/8-1:0] strb;
    integer lane;
    begin
      regs_merge = old_image;
      for (lane = 0; lane < CIC_AXIL_DW / 8; lane = lane + 1) begin
        if (strb[lane]) begin
          regs_merge[lane*8+:8] = new_data[lane*8+:8];
        end
      end
    end
  endfunction

  // Register images as read, unused bits zero.
  wire [CIC_AXIL_DW-1:0] regs_status_image = {
    {(CIC_AXIL_DW - 3) {1'b0}}, regs_frame_err, regs_sat, frm_enabled
  };
  wire [CIC_AXIL_DW-1:0] regs_ctrl_image = {{(CIC_AXIL_DW - 1) {1'b0}}, regs_enable};
  wire [CIC_AXIL_DW-1:0] regs_rate_image = {{(CIC_AXIL_DW - CIC_RW) {1'b0}}, regs_rate};
  wire [CIC_AXIL_DW-1:0] regs_shift_image = {{(CIC_AXIL_DW - CIC_SHW) {1'b0}}, regs_shift};

  // ---------------------------------------------------------------------------
  // Write decode and checks, answered in the strobe cycle. The numeric fields
  // are checked on the whole merged image, so a bit above the field is out of
  // range.
  // ---------------------------------------------------------------------------
  wire regs_wr_status = (reg_wr_addr == REGS_WORD_STATUS);
  wire regs_wr_ctrl = (reg_wr_addr == REGS_WORD_CTRL);
  wire regs_wr_rate = (reg_wr_addr == REGS_WORD_RATE);
  wire regs_wr_shift = (reg_wr_addr == REGS_WORD_SHIFT);
  wire [CIC_AXIL_DW-1:0] regs_rate_merged = regs_merge(regs_rate_image, reg_wr_data, reg_wr_strb);
  wire [CIC_AXIL_DW-1:0] regs_shift_merged = regs_merge(regs_shift_image, reg_wr_data, reg_wr_strb);
  wire regs_ro_write = reg_wr_strb[0] && reg_wr_data[CIC_STATUS_ENABLED];
  wire regs_rate_bad = regs_enable || (regs_rate_merged < REGS_RATE_MIN) ||
      (regs_rate_merged > REGS_RATE_MAX);
  wire regs_shift_bad = (regs_shift_merged > REGS_SHIFT_MAX);

  always @(*) begin
    if (regs_wr_status) begin
      reg_wr_err = regs_ro_write;
    end else if (regs_wr_ctrl) begin
      reg_wr_err = 1'b0;
    end else if (regs_wr_rate) begin
      reg_wr_err = regs_rate_bad;
    end else if (regs_wr_shift) begin
      reg_wr_err = regs_shift_bad;
    end else begin
      reg_wr_err = 1'b1;
    end
  end

  wire regs_wr_ok = reg_wr_en && !reg_wr_err;
  wire regs_byte0 = reg_wr_strb[0];
  wire regs_clear_sat = regs_wr_ok && regs_wr_status && regs_byte0 && reg_wr_data[CIC_STATUS_SAT];
  wire regs_clear_frame_err = regs_wr_ok && regs_wr_status && regs_byte0 &&
      reg_wr_data[CIC_STATUS_FRAME_ERR];
  // A CTRL write is never refused. The next ENABLE goes out as well, decoded from the register
  // port's flops, so that the stream control can register s_axis_tready one edge ahead.
  wire regs_enable_wr = reg_wr_en && regs_wr_ctrl && regs_byte0;
  assign regs_enable_nxt = regs_enable_wr ? reg_wr_data[CIC_CTRL_ENABLE] : regs_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_enable    <= 1'b0;
      regs_rate      <= REGS_RATE_RST;
      regs_shift     <= REGS_SHIFT_RST;
      regs_sat       <= 1'b0;
      regs_frame_err <= 1'b0;
    end else begin
      regs_enable <= regs_enable_nxt;
      if (regs_wr_ok && regs_wr_rate) begin
        regs_rate <= regs_rate_merged[CIC_RW-1:0];
      end
      if (regs_wr_ok && regs_wr_shift) begin
        regs_shift <= regs_shift_merged[CIC_SHW-1:0];
      end
      // An event in the cycle of its clear wins: the sticky bit is not lost.
      if (rnd_sat) begin
        regs_sat <= 1'b1;
      end else if (regs_clear_sat) begin
        regs_sat <= 1'b0;
      end
      if (frm_frame_err) begin
        regs_frame_err <= 1'b1;
      end else if (regs_clear_frame_err) begin
        regs_frame_err <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read multiplexer on the registered word address.
  // ---------------------------------------------------------------------------
  always @(*) begin
    reg_rd_data = {CIC_AXIL_DW{1'b0}};
    reg_rd_err  = 1'b0;
    if (reg_rd_addr == REGS_WORD_STATUS) begin
      reg_rd_data = regs_status_image;
    end else if (reg_rd_addr == REGS_WORD_CTRL) begin
      reg_rd_data = regs_ctrl_image;
    end else if (reg_rd_addr == REGS_WORD_RATE) begin
      reg_rd_data = regs_rate_image;
    end else if (reg_rd_addr == REGS_WORD_SHIFT) begin
      reg_rd_data = regs_shift_image;
    end else begin
      reg_rd_err = 1'b1;
    end
  end

  // The read strobe qualifies nothing here: the answer is a pure function of the address.
  wire regs_unused_rd_en = &{1'b0, reg_rd_en};

endmodule
