// Formal harness of cic_regs, the CIC register map on the dsp_axil_slave register port (whose
// channel rules formal/common/dsp_axil_slave proves): the error answer of every write from the
// map's rules, the next value of CTRL.ENABLE, RATE and SHIFT from the accepted writes (byte
// merge, RATE only while ENABLE = 0), a refused write changing nothing, the sticky SAT and
// FRAME_ERR bits (set by their events, cleared by a write of one, an event winning over its
// clear), and the read data. The AXI master and the status events are free (no protocol rule
// is assumed). Each assertion mirrors one in cic_regs_chk.
module cic_regs_formal #(
    parameter ORDER = 5,   // integrator and comb stages
    parameter D     = 1,   // differential delay of the combs
    parameter RMAX  = 64,  // largest decimation ratio
    parameter BIN   = 4,   // input width; 1 = one-bit modulator stream
    parameter BOUT  = 24,  // output width
    parameter NCH   = 1    // time-interleaved channels
) (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire [11:0] s_axil_awaddr,
    input wire [ 2:0] s_axil_awprot,
    input wire        s_axil_wvalid,
    input wire [31:0] s_axil_wdata,
    input wire [ 3:0] s_axil_wstrb,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire [11:0] s_axil_araddr,
    input wire [ 2:0] s_axil_arprot,
    input wire        s_axil_rready,
    input wire        frm_enabled,
    input wire        frm_frame_err,
    input wire        rnd_sat
);

  `include "cic_params.vh"
  `include "cic_regs.vh"

  localparam WORD_W = CIC_AXIL_AW - 2;
  localparam [WORD_W-1:0] WORD_STATUS = CIC_REG_STATUS >> 2;
  localparam [WORD_W-1:0] WORD_CTRL = CIC_REG_CTRL >> 2;
  localparam [WORD_W-1:0] WORD_RATE = CIC_REG_RATE >> 2;
  localparam [WORD_W-1:0] WORD_SHIFT = CIC_REG_SHIFT >> 2;
  localparam [31:0] RATE_MIN = CIC_RATE_MIN;
  localparam [31:0] RATE_MAX = RMAX;
  localparam [31:0] SHIFT_MAX = CIC_BREG - 1;
  localparam [CIC_RW-1:0] RATE_RST = RMAX[CIC_RW-1:0];
  localparam [CIC_SHW-1:0] SHIFT_RST = CIC_SHIFT_RST[CIC_SHW-1:0];

  wire               s_axil_awready;
  wire               s_axil_wready;
  wire               s_axil_bvalid;
  wire [        1:0] s_axil_bresp;
  wire               s_axil_arready;
  wire               s_axil_rvalid;
  wire [       31:0] s_axil_rdata;
  wire [        1:0] s_axil_rresp;
  wire               regs_enable;
  wire               regs_enable_nxt;
  wire [ CIC_RW-1:0] regs_rate;
  wire [CIC_SHW-1:0] regs_shift;

  cic_regs #(
      .ORDER(ORDER),
      .D    (D),
      .RMAX (RMAX),
      .BIN  (BIN),
      .BOUT (BOUT),
      .NCH  (NCH)
  ) dut (
      .clk            (clk),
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

  // The register port between the slave and the map, and the sticky bits, by hierarchical
  // reference (the checker is bound to the same signals).
  wire              wr_en = dut.reg_wr_en;
  wire [WORD_W-1:0] wr_word = dut.reg_wr_addr;
  wire [      31:0] wr_data = dut.reg_wr_data;
  wire [       3:0] wr_strb = dut.reg_wr_strb;
  wire              wr_err = dut.reg_wr_err;
  wire              rd_en = dut.reg_rd_en;
  wire [WORD_W-1:0] rd_word = dut.reg_rd_addr;
  wire [      31:0] rd_data = dut.reg_rd_data;
  wire              rd_err = dut.reg_rd_err;
  wire              regs_sat = dut.regs_sat;
  wire              regs_frame_err = dut.regs_frame_err;

  // Reset is asserted in the first cycle; afterwards it is free.
  reg               f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // The map's rules, written from the register table.
  // ---------------------------------------------------------------------------
  function automatic [31:0] merge_bytes(input [31:0] old_image, input [31:0] new_data,
                                        input [3:0] strb);
    integer byte_idx;
    begin
      merge_bytes = old_image;
      for (byte_idx = 0; byte_idx < 4; byte_idx = byte_idx + 1) begin
        if (strb[byte_idx]) begin
          merge_bytes[byte_idx*8+:8] = new_data[byte_idx*8+:8];
        end
      end
    end
  endfunction

  wire is_status = wr_word == WORD_STATUS;
  wire is_ctrl = wr_word == WORD_CTRL;
  wire is_rate = wr_word == WORD_RATE;
  wire is_shift = wr_word == WORD_SHIFT;
  wire [31:0] rate_image = {{(32 - CIC_RW) {1'b0}}, regs_rate};
  wire [31:0] shift_image = {{(32 - CIC_SHW) {1'b0}}, regs_shift};
  wire [31:0] rate_merged = merge_bytes(rate_image, wr_data, wr_strb);
  wire [31:0] shift_merged = merge_bytes(shift_image, wr_data, wr_strb);
  wire byte0 = wr_strb[0];
  wire exp_wr_err = is_status ? (byte0 && wr_data[CIC_STATUS_ENABLED]) :
      is_ctrl ? 1'b0 :
      is_rate ? (regs_enable || rate_merged < RATE_MIN || rate_merged > RATE_MAX) :
      is_shift ? (shift_merged > SHIFT_MAX) : 1'b1;
  wire wr_ok = wr_en && !exp_wr_err;
  wire exp_enable_nxt = (wr_en && is_ctrl && byte0) ? wr_data[CIC_CTRL_ENABLE] : regs_enable;
  wire [CIC_RW-1:0] exp_rate_nxt = (wr_ok && is_rate) ? rate_merged[CIC_RW-1:0] : regs_rate;
  wire [CIC_SHW-1:0] exp_shift_nxt = (wr_ok && is_shift) ? shift_merged[CIC_SHW-1:0] : regs_shift;
  wire clear_sat = wr_ok && is_status && byte0 && wr_data[CIC_STATUS_SAT];
  wire clear_frame_err = wr_ok && is_status && byte0 && wr_data[CIC_STATUS_FRAME_ERR];
  wire exp_sat_nxt = rnd_sat || (regs_sat && !clear_sat);
  wire exp_frame_err_nxt = frm_frame_err || (regs_frame_err && !clear_frame_err);

  // Read decode and the expected answer.
  wire rd_is_status = rd_word == WORD_STATUS;
  wire rd_is_ctrl = rd_word == WORD_CTRL;
  wire rd_is_rate = rd_word == WORD_RATE;
  wire rd_is_shift = rd_word == WORD_SHIFT;
  wire rd_mapped = rd_is_status || rd_is_ctrl || rd_is_rate || rd_is_shift;
  wire [31:0] status_image = ({31'd0, frm_enabled} << CIC_STATUS_ENABLED) |
      ({31'd0, regs_sat} << CIC_STATUS_SAT) | ({31'd0, regs_frame_err} << CIC_STATUS_FRAME_ERR);
  wire [31:0] rd_expect = rd_is_status ? status_image :
      rd_is_ctrl ? {31'd0, regs_enable} :
      rd_is_rate ? rate_image :
      rd_is_shift ? shift_image : 32'd0;

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past.
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg f_prev_enable;
  reg f_prev_enable_nxt;
  reg f_prev_exp_enable_nxt;
  reg [CIC_RW-1:0] f_prev_rate;
  reg [CIC_RW-1:0] f_prev_exp_rate;
  reg [CIC_SHW-1:0] f_prev_shift;
  reg [CIC_SHW-1:0] f_prev_exp_shift;
  reg f_prev_sat;
  reg f_prev_exp_sat;
  reg f_prev_rnd_sat;
  reg f_prev_frame_err;
  reg f_prev_exp_frame_err;
  reg f_prev_frm_frame_err;
  reg f_prev_wr_ok;
  reg f_prev_wr_refused;
  reg f_prev_slverr_wr;

  always @(posedge clk) begin
    f_prev_rst_n          <= rst_n;
    f_prev_enable         <= regs_enable;
    f_prev_enable_nxt     <= regs_enable_nxt;
    f_prev_exp_enable_nxt <= exp_enable_nxt;
    f_prev_rate           <= regs_rate;
    f_prev_exp_rate       <= exp_rate_nxt;
    f_prev_shift          <= regs_shift;
    f_prev_exp_shift      <= exp_shift_nxt;
    f_prev_sat            <= regs_sat;
    f_prev_exp_sat        <= exp_sat_nxt;
    f_prev_rnd_sat        <= rnd_sat;
    f_prev_frame_err      <= regs_frame_err;
    f_prev_exp_frame_err  <= exp_frame_err_nxt;
    f_prev_frm_frame_err  <= frm_frame_err;
    f_prev_wr_ok          <= wr_en && !wr_err;
    f_prev_wr_refused     <= wr_en && wr_err;
    f_prev_slverr_wr      <= wr_en && is_rate && regs_enable;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      // Error answers and the read side.
      f_wr_err : assert (!wr_en || wr_err == exp_wr_err);
      f_rd_err : assert (!rd_en || rd_err == !rd_mapped);
      f_rd_data : assert (!rd_en || rd_data == rd_expect);
      // Fields always legal.
      f_rate_legal : assert (regs_rate >= RATE_MIN && regs_rate <= RATE_MAX);
      f_shift_legal : assert (regs_shift <= SHIFT_MAX);
      // ENABLE's next value, decoded from the register port's flops.
      f_enable_nxt_decode : assert (regs_enable_nxt == exp_enable_nxt);
    end
    if (f_live2) begin
      // Next values: ENABLE takes regs_enable_nxt; RATE and SHIFT the merged image of an
      // accepted write; SAT and FRAME_ERR set by their event, cleared by a one written.
      f_enable_follows_nxt : assert (regs_enable == f_prev_enable_nxt);
      f_enable_next : assert (regs_enable == f_prev_exp_enable_nxt);
      f_rate_next : assert (regs_rate == f_prev_exp_rate);
      f_shift_next : assert (regs_shift == f_prev_exp_shift);
      f_sat_next : assert (regs_sat == f_prev_exp_sat);
      f_frame_err_next : assert (regs_frame_err == f_prev_exp_frame_err);
      // RATE changes only while disabled, with an accepted write; SHIFT and ENABLE only with
      // an accepted write.
      if (regs_rate != f_prev_rate) begin
        f_rate_only_disabled : assert (!f_prev_enable && f_prev_wr_ok);
      end
      if (regs_shift != f_prev_shift) begin
        f_shift_only_by_write : assert (f_prev_wr_ok);
      end
      if (regs_enable != f_prev_enable) begin
        f_enable_only_by_write : assert (f_prev_wr_ok);
      end
      // A refused write changes nothing: no field, no sticky bit cleared.
      if (f_prev_wr_refused) begin
        f_refused_no_change :
        assert (regs_enable == f_prev_enable && regs_rate == f_prev_rate &&
            regs_shift == f_prev_shift && regs_sat == (f_prev_sat || f_prev_rnd_sat) &&
            regs_frame_err == (f_prev_frame_err || f_prev_frm_frame_err));
      end
      // Sticky bits.
      if (regs_sat && !f_prev_sat) begin
        f_sat_set_by_event : assert (f_prev_rnd_sat);
      end
      if (!regs_sat && f_prev_sat) begin
        f_sat_cleared_by_write : assert (f_prev_wr_ok && !f_prev_rnd_sat);
      end
      if (f_prev_rnd_sat) begin
        f_sat_event_sticks : assert (regs_sat);
      end
      if (regs_frame_err && !f_prev_frame_err) begin
        f_frame_err_set_by_event : assert (f_prev_frm_frame_err);
      end
      if (!regs_frame_err && f_prev_frame_err) begin
        f_frame_err_cleared_by_write : assert (f_prev_wr_ok && !f_prev_frm_frame_err);
      end
      if (f_prev_frm_frame_err) begin
        f_frame_err_event_sticks : assert (regs_frame_err);
      end
    end
    if (f_release) begin
      f_reset_values :
      assert (!regs_enable && regs_rate == RATE_RST && regs_shift == SHIFT_RST && !regs_sat &&
          !regs_frame_err);
    end
  end

  // Reachability of the proved behaviour (cover task): a RATE written, a RATE write refused
  // while enabled and answered SLVERR on the bus, a SHIFT range error, SAT cleared, a sticky
  // event winning over its clear, ENABLE set, and an unmapped read.
  always @(*) begin
    if (f_live) begin
      c_rate_write : cover (wr_ok && is_rate && rate_merged[CIC_RW-1:0] != regs_rate);
      c_rate_locked_slverr :
      cover (f_live2 && f_prev_slverr_wr && s_axil_bvalid && s_axil_bresp == 2'b10);
      c_shift_range_err : cover (wr_en && is_shift && shift_merged > SHIFT_MAX);
      c_sat_clear : cover (f_live2 && f_prev_sat && !regs_sat);
      c_event_wins : cover (clear_frame_err && frm_frame_err && regs_frame_err);
      c_enable : cover (regs_enable_nxt && !regs_enable);
      c_unmapped_read : cover (rd_en && !rd_mapped);
    end
  end

endmodule
