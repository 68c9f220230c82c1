// Formal harness of ogc_regs, the register map of the offset and gain correction block on the
// dsp_axil_slave register port (whose channel rules formal/common/dsp_axil_slave proves): the
// error answer of every write and read from an independent decode of the byte offsets, the next
// state of every register (shadow OFFSET/GAIN with the byte merge, CTRL, the W1C sticky bits)
// as the specification's function of the register and the write, so that a refused write
// changes nothing and a set event beats a clear, the lock while BUSY, the COMMIT and CAL_START
// strobes, the CAL_LOG2 range and the read data. The AXI master and every status input from the
// other units are free. Each assertion mirrors one in ogc_regs_chk.
module ogc_regs_formal #(
    parameter NCH   = 4,   // interleaved channels
    parameter BIN   = 16,  // input sample width, signed
    parameter BGAIN = 18,  // gain width, signed, two integer bits
    parameter BOUT  = 16   // output sample width, signed
) (
    input wire               clk,
    input wire               rst_n,
    input wire               s_axil_awvalid,
    input wire [       11:0] s_axil_awaddr,
    input wire [        2:0] s_axil_awprot,
    input wire               s_axil_wvalid,
    input wire [       31:0] s_axil_wdata,
    input wire [        3:0] s_axil_wstrb,
    input wire               s_axil_bready,
    input wire               s_axil_arvalid,
    input wire [       11:0] s_axil_araddr,
    input wire [        2:0] s_axil_arprot,
    input wire               s_axil_rready,
    input wire               bank_busy,
    input wire               cal_busy,
    input wire               cal_done_set,
    input wire [NCH*BIN-1:0] cal_result,
    input wire               frm_err_set,
    input wire [    NCH-1:0] dp_sat_set
);

  `include "ogc_params.vh"
  `include "ogc_regs.vh"

  localparam WORD_W = OGC_AXIL_AW - 2;
  localparam OW = OGC_OW;
  localparam [11:0] PAGE_SPAN = 4 * NCH;
  localparam [4:0] LOG2_MAX = OGC_CAL_LOG2_MAX;
  localparam [BGAIN-1:0] GAIN_RST = OGC_UNITY[BGAIN-1:0];

  wire                 s_axil_awready;
  wire                 s_axil_wready;
  wire                 s_axil_bvalid;
  wire [          1:0] s_axil_bresp;
  wire                 s_axil_arready;
  wire                 s_axil_rvalid;
  wire [         31:0] s_axil_rdata;
  wire [          1:0] s_axil_rresp;
  wire [   NCH*OW-1:0] regs_shadow_offset;
  wire [NCH*BGAIN-1:0] regs_shadow_gain;
  wire                 regs_commit;
  wire                 regs_bypass;
  wire                 regs_cal_start;
  wire [          4:0] regs_cal_log2;

  ogc_regs #(
      .NCH  (NCH),
      .BIN  (BIN),
      .BGAIN(BGAIN),
      .BOUT (BOUT)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awprot     (s_axil_awprot),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arprot     (s_axil_arprot),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .bank_busy         (bank_busy),
      .cal_busy          (cal_busy),
      .cal_done_set      (cal_done_set),
      .cal_result        (cal_result),
      .frm_err_set       (frm_err_set),
      .dp_sat_set        (dp_sat_set),
      .regs_shadow_offset(regs_shadow_offset),
      .regs_shadow_gain  (regs_shadow_gain),
      .regs_commit       (regs_commit),
      .regs_bypass       (regs_bypass),
      .regs_cal_start    (regs_cal_start),
      .regs_cal_log2     (regs_cal_log2)
  );

  // The register port between the slave and the map, and the registers the checker is bound
  // to, by hierarchical reference.
  wire              wr_en = dut.regs_wr_en;
  wire [WORD_W-1:0] wr_word = dut.regs_wr_addr;
  wire [      31:0] wr_data = dut.regs_wr_data;
  wire [       3:0] wr_strb = dut.regs_wr_strb;
  wire              wr_err = dut.regs_wr_err;
  wire              rd_en = dut.regs_rd_en;
  wire [WORD_W-1:0] rd_word = dut.regs_rd_addr;
  wire [      31:0] rd_data = dut.regs_rd_data;
  wire              rd_err = dut.regs_rd_err;
  wire [       4:0] ctrl_log2 = dut.regs_ctrl_cal_log2;
  wire              cal_done = dut.regs_cal_done;
  wire              frame_err = dut.regs_frame_err;
  wire [   NCH-1:0] sat = dut.regs_sat;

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
  // Independent decode, on byte offsets.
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

  wire [11:0] wr_byte = {wr_word, 2'b00};
  wire [11:0] wr_off_rel = wr_byte - OGC_REG_OFFSET_BASE;
  wire [11:0] wr_gain_rel = wr_byte - OGC_REG_GAIN_BASE;
  wire [11:0] wr_cal_rel = wr_byte - OGC_REG_CAL_RESULT_BASE;
  wire wr_is_status = wr_byte == OGC_REG_STATUS;
  wire wr_is_ctrl = wr_byte == OGC_REG_CTRL;
  wire wr_is_commit = wr_byte == OGC_REG_COMMIT;
  wire wr_is_offset = wr_byte >= OGC_REG_OFFSET_BASE && wr_off_rel < PAGE_SPAN;
  wire wr_is_gain = wr_byte >= OGC_REG_GAIN_BASE && wr_gain_rel < PAGE_SPAN;
  wire wr_is_cal = wr_byte >= OGC_REG_CAL_RESULT_BASE && wr_cal_rel < PAGE_SPAN;
  wire wr_mapped = wr_is_status || wr_is_ctrl || wr_is_commit || wr_is_offset || wr_is_gain ||
      wr_is_cal;
  wire [9:0] wr_off_idx = wr_off_rel[11:2];
  wire [9:0] wr_gain_idx = wr_gain_rel[11:2];

  wire [31:0] ctrl_image = ({31'd0, regs_bypass} << OGC_CTRL_BYPASS) |
      ({27'd0, ctrl_log2} << OGC_CTRL_CAL_LOG2_LSB);
  wire [31:0] ctrl_merged = merge_bytes(ctrl_image, wr_data, wr_strb);
  wire [4:0] log2_merged = ctrl_merged[OGC_CTRL_CAL_LOG2_LSB+:5];
  wire cal_req = wr_strb[0] && wr_data[OGC_CTRL_CAL_START];
  wire exp_wr_err = !wr_mapped || wr_is_cal ||
      ((wr_is_offset || wr_is_gain || wr_is_commit) && bank_busy) ||
      (wr_is_ctrl && ((cal_req && cal_busy) || log2_merged > LOG2_MAX));
  wire exp_ok = wr_en && !exp_wr_err;
  wire exp_commit = exp_ok && wr_is_commit && wr_strb[0] && wr_data[OGC_COMMIT_START];
  wire exp_cal_start = exp_ok && wr_is_ctrl && cal_req;
  wire clr_byte0 = exp_ok && wr_is_status && wr_strb[0];
  wire clr_byte1 = exp_ok && wr_is_status && wr_strb[1];
  // The unit's own acceptance, as the checker's rules over a single cycle take it.
  wire wr_ok = wr_en && !wr_err;
  wire clear_write = wr_ok && wr_is_status;

  // Read decode.
  wire [11:0] rd_byte = {rd_word, 2'b00};
  wire [11:0] rd_off_rel = rd_byte - OGC_REG_OFFSET_BASE;
  wire [11:0] rd_gain_rel = rd_byte - OGC_REG_GAIN_BASE;
  wire [11:0] rd_cal_rel = rd_byte - OGC_REG_CAL_RESULT_BASE;
  wire rd_is_status = rd_byte == OGC_REG_STATUS;
  wire rd_is_ctrl = rd_byte == OGC_REG_CTRL;
  wire rd_is_commit = rd_byte == OGC_REG_COMMIT;
  wire rd_is_offset = rd_byte >= OGC_REG_OFFSET_BASE && rd_off_rel < PAGE_SPAN;
  wire rd_is_gain = rd_byte >= OGC_REG_GAIN_BASE && rd_gain_rel < PAGE_SPAN;
  wire rd_is_cal = rd_byte >= OGC_REG_CAL_RESULT_BASE && rd_cal_rel < PAGE_SPAN;
  wire rd_mapped = rd_is_status || rd_is_ctrl || rd_is_commit || rd_is_offset || rd_is_gain ||
      rd_is_cal;
  wire [9:0] rd_off_idx = rd_off_rel[11:2];
  wire [9:0] rd_gain_idx = rd_gain_rel[11:2];
  wire [9:0] rd_cal_idx = rd_cal_rel[11:2];
  wire [31:0] status_image = ({31'd0, bank_busy} << OGC_STATUS_BUSY) |
      ({31'd0, cal_done} << OGC_STATUS_CAL_DONE) | ({31'd0, frame_err} << OGC_STATUS_FRAME_ERR) |
      ({{(32 - NCH) {1'b0}}, sat} << OGC_STATUS_SAT_LSB);

  // ---------------------------------------------------------------------------
  // The specification's next state of every register, and the expected field reads.
  // ---------------------------------------------------------------------------
  reg [NCH*OW-1:0] exp_offset_next;
  reg [NCH*BGAIN-1:0] exp_gain_next;
  reg [OW-1:0] old_offset;
  reg [BGAIN-1:0] old_gain;
  reg [31:0] new_image;
  reg [OW-1:0] rd_offset_val;
  reg [BGAIN-1:0] rd_gain_val;
  reg [BIN-1:0] rd_cal_val;
  integer f_chan;

  always @(*) begin
    exp_offset_next = regs_shadow_offset;
    exp_gain_next = regs_shadow_gain;
    rd_offset_val = {OW{1'b0}};
    rd_gain_val = {BGAIN{1'b0}};
    rd_cal_val = {BIN{1'b0}};
    old_offset = {OW{1'b0}};
    old_gain = {BGAIN{1'b0}};
    new_image = 32'd0;
    for (f_chan = 0; f_chan < NCH; f_chan = f_chan + 1) begin
      old_offset = regs_shadow_offset[f_chan*OW+:OW];
      old_gain   = regs_shadow_gain[f_chan*BGAIN+:BGAIN];
      if (exp_ok && wr_is_offset && wr_off_idx == f_chan) begin
        new_image = merge_bytes({{(32 - OW) {old_offset[OW-1]}}, old_offset}, wr_data, wr_strb);
        exp_offset_next[f_chan*OW+:OW] = new_image[OW-1:0];
      end
      if (exp_ok && wr_is_gain && wr_gain_idx == f_chan) begin
        new_image = merge_bytes({{(32 - BGAIN) {old_gain[BGAIN-1]}}, old_gain}, wr_data, wr_strb);
        exp_gain_next[f_chan*BGAIN+:BGAIN] = new_image[BGAIN-1:0];
      end
      if (rd_off_idx == f_chan) begin
        rd_offset_val = old_offset;
      end
      if (rd_gain_idx == f_chan) begin
        rd_gain_val = old_gain;
      end
      if (rd_cal_idx == f_chan) begin
        rd_cal_val = cal_result[f_chan*BIN+:BIN];
      end
    end
  end

  wire exp_bypass_next = (exp_ok && wr_is_ctrl) ? ctrl_merged[OGC_CTRL_BYPASS] : regs_bypass;
  wire [4:0] exp_log2_next = (exp_ok && wr_is_ctrl) ? log2_merged : ctrl_log2;
  wire exp_cal_done_next = cal_done_set ||
      (cal_done && !(clr_byte0 && wr_data[OGC_STATUS_CAL_DONE]) && !exp_cal_start);
  wire exp_frame_err_next = frm_err_set || (frame_err && !(clr_byte0 &&
      wr_data[OGC_STATUS_FRAME_ERR]));
  wire [NCH-1:0] exp_sat_next = dp_sat_set |
      (sat & ~({NCH{clr_byte1}} & wr_data[OGC_STATUS_SAT_LSB+:NCH]));

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past.
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg [NCH*OW-1:0] f_prev_offset_next;
  reg [NCH*BGAIN-1:0] f_prev_gain_next;
  reg f_prev_bypass_next;
  reg [4:0] f_prev_log2_next;
  reg f_prev_cal_done_next;
  reg f_prev_frame_err_next;
  reg [NCH-1:0] f_prev_sat_next;
  reg [NCH*OW-1:0] f_prev_offset;
  reg [NCH*BGAIN-1:0] f_prev_gain;
  reg f_prev_bypass;
  reg [4:0] f_prev_log2;
  reg f_prev_cal_done;
  reg f_prev_frame_err;
  reg [NCH-1:0] f_prev_sat;
  reg f_prev_cal_done_set;
  reg f_prev_frm_err_set;
  reg [NCH-1:0] f_prev_sat_set;
  reg f_prev_busy;
  reg f_prev_refused;
  reg f_prev_commit;
  reg f_prev_locked_wr;
  reg f_prev_shadow_wr;
  reg f_prev_ctrl_wr;
  reg f_prev_fe_clr;
  reg f_prev_cd_clr;
  reg f_prev_cal_start;
  reg [NCH-1:0] f_prev_sat_clr;

  always @(posedge clk) begin
    f_prev_rst_n <= rst_n;
    f_prev_offset_next <= exp_offset_next;
    f_prev_gain_next <= exp_gain_next;
    f_prev_bypass_next <= exp_bypass_next;
    f_prev_log2_next <= exp_log2_next;
    f_prev_cal_done_next <= exp_cal_done_next;
    f_prev_frame_err_next <= exp_frame_err_next;
    f_prev_sat_next <= exp_sat_next;
    f_prev_offset <= regs_shadow_offset;
    f_prev_gain <= regs_shadow_gain;
    f_prev_bypass <= regs_bypass;
    f_prev_log2 <= ctrl_log2;
    f_prev_cal_done <= cal_done;
    f_prev_frame_err <= frame_err;
    f_prev_sat <= sat;
    f_prev_cal_done_set <= cal_done_set;
    f_prev_frm_err_set <= frm_err_set;
    f_prev_sat_set <= dp_sat_set;
    f_prev_busy <= bank_busy;
    f_prev_refused <= wr_en && (wr_err || wr_strb == 4'd0);
    f_prev_commit <= regs_commit;
    f_prev_locked_wr <= wr_en && bank_busy && (wr_is_offset || wr_is_gain);
    f_prev_shadow_wr <= wr_ok && (wr_is_offset || wr_is_gain);
    f_prev_ctrl_wr <= wr_ok && wr_is_ctrl;
    f_prev_fe_clr <= clear_write && wr_strb[0] && wr_data[OGC_STATUS_FRAME_ERR];
    f_prev_cd_clr <= clear_write && wr_strb[0] && wr_data[OGC_STATUS_CAL_DONE];
    f_prev_cal_start <= regs_cal_start;
    f_prev_sat_clr <= (clear_write && wr_strb[1]) ? wr_data[OGC_STATUS_SAT_LSB+:NCH] : {NCH{1'b0}};
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;

  wire f_reset_image = regs_shadow_offset == {NCH * OW{1'b0}} &&
      regs_shadow_gain == {NCH{GAIN_RST}};

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      // The map's answers.
      f_wr_err : assert (!wr_en || wr_err == exp_wr_err);
      f_rd_err : assert (!rd_en || rd_err == !rd_mapped);
      f_rd_err_data_zero : assert (!(rd_en && rd_err) || rd_data == 32'd0);
      f_rd_status : assert (!(rd_en && rd_is_status) || rd_data == status_image);
      f_rd_ctrl : assert (!(rd_en && rd_is_ctrl) || rd_data == ctrl_image);
      f_rd_commit_zero : assert (!(rd_en && rd_is_commit) || rd_data == 32'd0);
      f_rd_offset :
      assert (!(rd_en && rd_is_offset) ||
              rd_data == {{(32 - OW) {rd_offset_val[OW-1]}}, rd_offset_val});
      f_rd_gain :
      assert (!(rd_en && rd_is_gain) ||
              rd_data == {{(32 - BGAIN) {rd_gain_val[BGAIN-1]}}, rd_gain_val});
      f_rd_cal :
      assert (!(rd_en && rd_is_cal) || rd_data == {{(32 - BIN) {rd_cal_val[BIN-1]}}, rd_cal_val});
      // Lock, COMMIT and CAL_START.
      f_commit_strobe : assert (regs_commit == exp_commit);
      f_commit_not_busy : assert (!regs_commit || !bank_busy);
      f_cal_start_strobe : assert (regs_cal_start == exp_cal_start);
      f_cal_start_not_running :
      assert (!regs_cal_start || (!cal_busy && regs_cal_log2 == log2_merged &&
                                  regs_cal_log2 <= LOG2_MAX));
      f_cal_log2_range : assert (ctrl_log2 <= LOG2_MAX);
      f_slverr_no_strobe : assert (!(wr_en && wr_err) || (!regs_commit && !regs_cal_start));
    end
    if (f_live2) begin
      // Next state of every register.
      f_shadow_offset_next : assert (regs_shadow_offset == f_prev_offset_next);
      f_shadow_gain_next : assert (regs_shadow_gain == f_prev_gain_next);
      f_ctrl_next : assert (regs_bypass == f_prev_bypass_next && ctrl_log2 == f_prev_log2_next);
      f_cal_done_next : assert (cal_done == f_prev_cal_done_next);
      f_frame_err_next : assert (frame_err == f_prev_frame_err_next);
      f_sat_next : assert (sat == f_prev_sat_next);
      // A refused write (SLVERR), or one with no byte strobed, changes nothing: the sticky
      // bits only take the cycle's events.
      if (f_prev_refused) begin
        f_refused_keeps :
        assert (regs_shadow_offset == f_prev_offset && regs_shadow_gain == f_prev_gain &&
                regs_bypass == f_prev_bypass && ctrl_log2 == f_prev_log2 &&
                cal_done == (f_prev_cal_done || f_prev_cal_done_set) &&
                frame_err == (f_prev_frame_err || f_prev_frm_err_set) &&
                sat == (f_prev_sat | f_prev_sat_set));
      end
      if (!f_prev_shadow_wr) begin
        f_shadow_only_by_write :
        assert (regs_shadow_offset == f_prev_offset && regs_shadow_gain == f_prev_gain);
      end
      if (!f_prev_ctrl_wr) begin
        f_ctrl_only_by_write : assert (regs_bypass == f_prev_bypass && ctrl_log2 == f_prev_log2);
      end
      // The sticky bits one rule at a time: set by the event, cleared only by a write of one
      // (CAL_DONE also by an accepted CAL_START), never raised without the event.
      if (f_prev_frm_err_set) begin
        f_frame_err_set : assert (frame_err);
      end
      if (f_prev_frame_err && !f_prev_fe_clr) begin
        f_frame_err_clear : assert (frame_err);
      end
      if (!f_prev_frame_err && !f_prev_frm_err_set) begin
        f_frame_err_rise : assert (!frame_err);
      end
      if (f_prev_cal_done_set) begin
        f_cal_done_set : assert (cal_done);
      end
      if (f_prev_cal_done && !f_prev_cal_start && !f_prev_cd_clr) begin
        f_cal_done_clear : assert (cal_done);
      end
      if (!f_prev_cal_done && !f_prev_cal_done_set) begin
        f_cal_done_rise : assert (!cal_done);
      end
      f_sat_set : assert ((sat & f_prev_sat_set) == f_prev_sat_set);
      f_sat_keep : assert ((sat & ~f_prev_sat) == (f_prev_sat_set & ~f_prev_sat));
      f_sat_clear : assert ((f_prev_sat & ~sat) == (f_prev_sat & ~f_prev_sat_set & f_prev_sat_clr));
      if (f_prev_busy) begin
        f_shadow_locked_while_busy :
        assert (regs_shadow_offset == f_prev_offset && regs_shadow_gain == f_prev_gain);
      end
      if (f_prev_commit) begin
        f_commit_pulse : assert (!regs_commit);
      end
    end
    if (f_release) begin
      f_idle_at_release :
      assert (f_reset_image && !regs_bypass && ctrl_log2 == 5'd0 && !cal_done && !frame_err &&
              sat == {NCH{1'b0}} && !regs_commit && !regs_cal_start);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the proved behaviour (cover task): a commit, a locked shadow write
  // answered SLVERR on the bus, a refused CAL_START and a refused CAL_LOG2, a partial write of
  // a shadow field, a set event beating its clearing write, a SAT bit cleared, a CAL_START
  // whose CAL_LOG2 comes from the stored field, a CAL_RESULT read.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      c_commit : cover (regs_commit);
      c_locked_slverr :
      cover (f_live2 && f_prev_locked_wr && s_axil_bvalid && s_axil_bresp == OGC_RESP_SLVERR);
      c_cal_refused : cover (wr_en && wr_is_ctrl && cal_req && cal_busy);
      c_log2_refused : cover (wr_en && wr_is_ctrl && log2_merged > LOG2_MAX);
      c_partial_gain : cover (exp_ok && wr_is_gain && wr_strb == 4'b0010);
      c_set_beats_clear :
      cover (clr_byte0 && frame_err && frm_err_set && wr_data[OGC_STATUS_FRAME_ERR]);
      c_sat_cleared :
      cover (clr_byte1 && sat[NCH-1] && wr_data[OGC_STATUS_SAT_LSB+NCH-1] && !dp_sat_set[NCH-1]);
      c_cal_start_stored_log2 : cover (regs_cal_start && !wr_strb[1] && ctrl_log2 != 5'd0);
      c_read_cal : cover (rd_en && rd_is_cal && rd_data != 32'd0);
    end
  end

endmodule
