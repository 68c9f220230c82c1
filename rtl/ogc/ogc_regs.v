// AXI4-Lite register file of the offset and gain correction block on the common slave cell:
// STATUS, CTRL, COMMIT, the shadow OFFSET/GAIN bank and CAL_RESULT. Locks the shadow while a
// commit is pending, keeps the write-one-to-clear sticky bits and range-checks CAL_LOG2.
module ogc_regs #(
    parameter NCH   = 4,   // interleaved channels
    parameter BIN   = 16,  // input sample width, signed
    parameter BGAIN = 18,  // gain width, signed, two integer bits
    parameter BOUT  = 16   // output sample width, signed
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // AXI4-Lite slave
    input  wire                   s_axil_awvalid,
    output wire                   s_axil_awready,
    input  wire [           11:0] s_axil_awaddr,
    input  wire [            2:0] s_axil_awprot,
    input  wire                   s_axil_wvalid,
    output wire                   s_axil_wready,
    input  wire [           31:0] s_axil_wdata,
    input  wire [            3:0] s_axil_wstrb,
    output wire                   s_axil_bvalid,
    input  wire                   s_axil_bready,
    output wire [            1:0] s_axil_bresp,
    input  wire                   s_axil_arvalid,
    output wire                   s_axil_arready,
    input  wire [           11:0] s_axil_araddr,
    input  wire [            2:0] s_axil_arprot,
    output wire                   s_axil_rvalid,
    input  wire                   s_axil_rready,
    output wire [           31:0] s_axil_rdata,
    output wire [            1:0] s_axil_rresp,
    // status from the units
    input  wire                   bank_busy,           // commit pending
    input  wire                   cal_busy,            // calibration armed or summing
    input  wire                   cal_done_set,        // calibration results post
    input  wire [    NCH*BIN-1:0] cal_result,          // CAL_RESULT[c]
    input  wire                   frm_err_set,         // framing error
    input  wire [        NCH-1:0] dp_sat_set,          // channel c saturates
    // shadow bank and controls
    output wire [NCH*(BIN+1)-1:0] regs_shadow_offset,
    output wire [  NCH*BGAIN-1:0] regs_shadow_gain,
    output wire                   regs_commit,         // COMMIT.START executes
    output reg                    regs_bypass,         // CTRL.BYPASS
    output wire                   regs_cal_start,      // CAL_START executes
    output wire [            4:0] regs_cal_log2        // CAL_LOG2 of that write
);

  `include "ogc_params.vh"
  `include "ogc_regs.vh"

  // ---------------------------------------------------------------------------
  // AXI4-Lite channels: the common cell turns them into a one-cycle register
  // port, answered in the same cycle.
  // ---------------------------------------------------------------------------
  localparam REGS_WORD_LSB = 2;  // byte address bits 1:0 are ignored
  localparam REGS_WORD_W = OGC_AXIL_AW - REGS_WORD_LSB;
  localparam REGS_IDX_W = 6;  // word index inside a 256-byte page
  localparam REGS_PAGE_W = REGS_WORD_W - REGS_IDX_W;
  localparam REGS_BYTE_W = 8;

  wire                   regs_wr_en;
  wire [REGS_WORD_W-1:0] regs_wr_addr;
  wire [OGC_AXIL_DW-1:0] regs_wr_data;
  wire [            3:0] regs_wr_strb;
  wire                   regs_wr_err;
  wire                   regs_rd_en;
  wire [REGS_WORD_W-1:0] regs_rd_addr;
  reg  [OGC_AXIL_DW-1:0] regs_rd_data;
  wire                   regs_rd_err;

  dsp_axil_slave #(
      .ADDR_W(OGC_AXIL_AW)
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
      .reg_wr_addr   (regs_wr_addr),
      .reg_wr_data   (regs_wr_data),
      .reg_wr_strb   (regs_wr_strb),
      .reg_wr_err    (regs_wr_err),
      .reg_rd_en     (regs_rd_en),
      .reg_rd_addr   (regs_rd_addr),
      .reg_rd_data   (regs_rd_data),
      .reg_rd_err    (regs_rd_err)
  );

  // ---------------------------------------------------------------------------
  // Address map in words. A page is 256 bytes: the page bits pick the kind of
  // register and the low word bits the channel, so the decode is compares with
  // constants only.
  // ---------------------------------------------------------------------------
  localparam [REGS_WORD_W-1:0] REGS_WORD_STATUS = OGC_REG_STATUS[OGC_AXIL_AW-1:REGS_WORD_LSB];
  localparam [REGS_WORD_W-1:0] REGS_WORD_CTRL = OGC_REG_CTRL[OGC_AXIL_AW-1:REGS_WORD_LSB];
  localparam [REGS_WORD_W-1:0] REGS_WORD_COMMIT = OGC_REG_COMMIT[OGC_AXIL_AW-1:REGS_WORD_LSB];
  localparam [REGS_PAGE_W-1:0] REGS_PAGE_OFFSET =
      OGC_REG_OFFSET_BASE[OGC_AXIL_AW-1:REGS_WORD_LSB+REGS_IDX_W];
  localparam [REGS_PAGE_W-1:0] REGS_PAGE_GAIN =
      OGC_REG_GAIN_BASE[OGC_AXIL_AW-1:REGS_WORD_LSB+REGS_IDX_W];
  localparam [REGS_PAGE_W-1:0] REGS_PAGE_CAL =
      OGC_REG_CAL_RESULT_BASE[OGC_AXIL_AW-1:REGS_WORD_LSB+REGS_IDX_W];
  localparam REGS_NCH_INT = NCH;
  localparam [REGS_IDX_W-1:0] REGS_NCH = REGS_NCH_INT[REGS_IDX_W-1:0];
  localparam [OGC_CAL_LOG2_W-1:0] REGS_CAL_LOG2_MAX = OGC_CAL_LOG2_MAX[OGC_CAL_LOG2_W-1:0];
  localparam [BGAIN-1:0] REGS_GAIN_RST = OGC_UNITY[BGAIN-1:0];
  localparam REGS_OFFSET_BYTES = (OGC_OW + REGS_BYTE_W - 1) / REGS_BYTE_W;
  localparam REGS_GAIN_BYTES = (BGAIN + REGS_BYTE_W - 1) / REGS_BYTE_W;

  // Write decode.
  wire [REGS_IDX_W-1:0] regs_wr_idx = regs_wr_addr[REGS_IDX_W-1:0];
  wire [REGS_PAGE_W-1:0] regs_wr_page = regs_wr_addr[REGS_WORD_W-1:REGS_IDX_W];
  wire regs_wr_status = (regs_wr_addr == REGS_WORD_STATUS);
  wire regs_wr_ctrl = (regs_wr_addr == REGS_WORD_CTRL);
  wire regs_wr_commit = (regs_wr_addr == REGS_WORD_COMMIT);
  wire regs_wr_offset = (regs_wr_page == REGS_PAGE_OFFSET) && (regs_wr_idx < REGS_NCH);
  wire regs_wr_gain = (regs_wr_page == REGS_PAGE_GAIN) && (regs_wr_idx < REGS_NCH);
  wire regs_wr_mapped = regs_wr_status || regs_wr_ctrl || regs_wr_commit || regs_wr_offset ||
      regs_wr_gain;
  // CAL_RESULT is read only: its offsets count as unmapped for writes.

  // CTRL: CAL_START needs byte 0; CAL_LOG2 is checked on the merged field.
  reg [OGC_CAL_LOG2_W-1:0] regs_ctrl_cal_log2;
  wire regs_cal_req = regs_wr_strb[0] && regs_wr_data[OGC_CTRL_CAL_START];
  wire [OGC_CAL_LOG2_W-1:0] regs_cal_log2_merged = regs_wr_strb[1] ?
      regs_wr_data[OGC_CTRL_CAL_LOG2_LSB+:OGC_CAL_LOG2_W] : regs_ctrl_cal_log2;
  wire regs_ctrl_err = (regs_cal_req && cal_busy) || (regs_cal_log2_merged > REGS_CAL_LOG2_MAX);

  // The shadow and COMMIT are locked while a commit is pending.
  assign regs_wr_err = !regs_wr_mapped ||
      ((regs_wr_offset || regs_wr_gain || regs_wr_commit) && bank_busy) ||
      (regs_wr_ctrl && regs_ctrl_err);
  wire regs_wr_ok = regs_wr_en && !regs_wr_err;

  assign regs_commit = regs_wr_ok && regs_wr_commit && regs_wr_strb[0] &&
      regs_wr_data[OGC_COMMIT_START];
  assign regs_cal_start = regs_wr_ok && regs_wr_ctrl && regs_cal_req;
  assign regs_cal_log2 = regs_cal_log2_merged;

  // ---------------------------------------------------------------------------
  // CTRL: BYPASS in byte 0, CAL_LOG2 in byte 1.
  // ---------------------------------------------------------------------------
  wire regs_ctrl_we = regs_wr_ok && regs_wr_ctrl;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_bypass        <= 1'b0;
      regs_ctrl_cal_log2 <= {OGC_CAL_LOG2_W{1'b0}};
    end else if (regs_ctrl_we) begin
      if (regs_wr_strb[0]) begin
        regs_bypass <= regs_wr_data[OGC_CTRL_BYPASS];
      end
      if (regs_wr_strb[1]) begin
        regs_ctrl_cal_log2 <= regs_wr_data[OGC_CTRL_CAL_LOG2_LSB+:OGC_CAL_LOG2_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STATUS sticky bits: an event sets, a write of one clears, and an event in
  // the same cycle as the clearing write wins.
  // ---------------------------------------------------------------------------
  reg regs_cal_done;
  reg regs_frame_err;
  reg [NCH-1:0] regs_sat;

  wire regs_status_we = regs_wr_ok && regs_wr_status;
  wire regs_clr_byte0 = regs_status_we && regs_wr_strb[0];
  wire regs_clr_byte1 = regs_status_we && regs_wr_strb[1];
  wire regs_cal_done_clr = (regs_clr_byte0 && regs_wr_data[OGC_STATUS_CAL_DONE]) || regs_cal_start;
  wire regs_frame_err_clr = regs_clr_byte0 && regs_wr_data[OGC_STATUS_FRAME_ERR];
  wire [NCH-1:0] regs_sat_clr = {NCH{regs_clr_byte1}} & regs_wr_data[OGC_STATUS_SAT_LSB+:NCH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cal_done  <= 1'b0;
      regs_frame_err <= 1'b0;
      regs_sat       <= {NCH{1'b0}};
    end else begin
      regs_cal_done  <= cal_done_set || (regs_cal_done && !regs_cal_done_clr);
      regs_frame_err <= frm_err_set || (regs_frame_err && !regs_frame_err_clr);
      regs_sat       <= dp_sat_set | (regs_sat & ~regs_sat_clr);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow bank. Each byte of each field has its own load enable (channel
  // selected, write accepted, byte strobed): a partial write keeps the other
  // bytes, which is the old sign-extended image with the strobed bytes
  // replaced, cut to the field.
  // ---------------------------------------------------------------------------
  genvar chan_idx;
  genvar byte_idx;
  generate
    for (chan_idx = 0; chan_idx < NCH; chan_idx = chan_idx + 1) begin : g_chan
      localparam REGS_CHAN_INT = chan_idx;
      localparam [REGS_IDX_W-1:0] REGS_CHAN = REGS_CHAN_INT[REGS_IDX_W-1:0];
      wire regs_offset_we = regs_wr_ok && regs_wr_offset && (regs_wr_idx == REGS_CHAN);
      wire regs_gain_we = regs_wr_ok && regs_wr_gain && (regs_wr_idx == REGS_CHAN);
      for (byte_idx = 0; byte_idx < REGS_OFFSET_BYTES; byte_idx = byte_idx + 1) begin : g_offset
        localparam BYTE_LSB = byte_idx * REGS_BYTE_W;
        localparam BYTE_W = (OGC_OW - BYTE_LSB < REGS_BYTE_W) ? (OGC_OW - BYTE_LSB) : REGS_BYTE_W;
        reg [BYTE_W-1:0] regs_offset_byte;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            regs_offset_byte <= {BYTE_W{1'b0}};
          end else if (regs_offset_we && regs_wr_strb[byte_idx]) begin
            regs_offset_byte <= regs_wr_data[BYTE_LSB+:BYTE_W];
          end
        end
        assign regs_shadow_offset[chan_idx*OGC_OW+BYTE_LSB+:BYTE_W] = regs_offset_byte;
      end
      for (byte_idx = 0; byte_idx < REGS_GAIN_BYTES; byte_idx = byte_idx + 1) begin : g_gain
        localparam BYTE_LSB = byte_idx * REGS_BYTE_W;
        localparam BYTE_W = (BGAIN - BYTE_LSB < REGS_BYTE_W) ? (BGAIN - BYTE_LSB) : REGS_BYTE_W;
        reg [BYTE_W-1:0] regs_gain_byte;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            regs_gain_byte <= REGS_GAIN_RST[BYTE_LSB+:BYTE_W];
          end else if (regs_gain_we && regs_wr_strb[byte_idx]) begin
            regs_gain_byte <= regs_wr_data[BYTE_LSB+:BYTE_W];
          end
        end
        assign regs_shadow_gain[chan_idx*BGAIN+BYTE_LSB+:BYTE_W] = regs_gain_byte;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read multiplexer: the address comes from the slave's flops, and every
  // register value from a flop.
  // ---------------------------------------------------------------------------
  wire [REGS_IDX_W-1:0] regs_rd_idx = regs_rd_addr[REGS_IDX_W-1:0];
  wire [REGS_PAGE_W-1:0] regs_rd_page = regs_rd_addr[REGS_WORD_W-1:REGS_IDX_W];
  wire regs_rd_status = (regs_rd_addr == REGS_WORD_STATUS);
  wire regs_rd_ctrl = (regs_rd_addr == REGS_WORD_CTRL);
  wire regs_rd_commit = (regs_rd_addr == REGS_WORD_COMMIT);
  wire regs_rd_chan_ok = (regs_rd_idx < REGS_NCH);
  wire regs_rd_offset = (regs_rd_page == REGS_PAGE_OFFSET) && regs_rd_chan_ok;
  wire regs_rd_gain = (regs_rd_page == REGS_PAGE_GAIN) && regs_rd_chan_ok;
  wire regs_rd_cal = (regs_rd_page == REGS_PAGE_CAL) && regs_rd_chan_ok;

  assign regs_rd_err = !(regs_rd_status || regs_rd_ctrl || regs_rd_commit || regs_rd_offset ||
      regs_rd_gain || regs_rd_cal);

  reg [OGC_OW-1:0] regs_rd_offset_val;
  reg [BGAIN-1:0] regs_rd_gain_val;
  reg [BIN-1:0] regs_rd_cal_val;
  integer sel_idx;

  always @(*) begin
    regs_rd_offset_val = regs_shadow_offset[OGC_OW-1:0];
    regs_rd_gain_val   = regs_shadow_gain[BGAIN-1:0];
    regs_rd_cal_val    = cal_result[BIN-1:0];
    for (sel_idx = 1; sel_idx < NCH; sel_idx = sel_idx + 1) begin
      if (regs_rd_idx == sel_idx[REGS_IDX_W-1:0]) begin
        regs_rd_offset_val = regs_shadow_offset[sel_idx*OGC_OW+:OGC_OW];
        regs_rd_gain_val   = regs_shadow_gain[sel_idx*BGAIN+:BGAIN];
        regs_rd_cal_val    = cal_result[sel_idx*BIN+:BIN];
      end
    end
  end

  always @(*) begin
    regs_rd_data = {OGC_AXIL_DW{1'b0}};
    if (regs_rd_status) begin
      regs_rd_data[OGC_STATUS_BUSY]         = bank_busy;
      regs_rd_data[OGC_STATUS_CAL_DONE]     = regs_cal_done;
      regs_rd_data[OGC_STATUS_FRAME_ERR]    = regs_frame_err;
      regs_rd_data[OGC_STATUS_SAT_LSB+:NCH] = regs_sat;
    end else if (regs_rd_ctrl) begin
      regs_rd_data[OGC_CTRL_BYPASS]                       = regs_bypass;
      regs_rd_data[OGC_CTRL_CAL_LOG2_LSB+:OGC_CAL_LOG2_W] = regs_ctrl_cal_log2;
    end else if (regs_rd_offset) begin
      regs_rd_data = {{(OGC_AXIL_DW - OGC_OW) {regs_rd_offset_val[OGC_OW-1]}}, regs_rd_offset_val};
    end else if (regs_rd_gain) begin
      regs_rd_data = {{(OGC_AXIL_DW - BGAIN) {regs_rd_gain_val[BGAIN-1]}}, regs_rd_gain_val};
    end else if (regs_rd_cal) begin
      regs_rd_data = {{(OGC_AXIL_DW - BIN) {regs_rd_cal_val[BIN-1]}}, regs_rd_cal_val};
    end
    // COMMIT and every refused read answer 0.
  end

  // The read strobe is not needed: the answer is a pure function of the held address, and
  // the data and strobe bits above every field are ignored.
  wire regs_unused = &{1'b0, regs_rd_en, regs_wr_data, regs_wr_strb};

endmodule
