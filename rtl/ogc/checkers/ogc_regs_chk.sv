// Checker of ogc_regs, the register map on the dsp_axil_slave register port (whose channel rules
// dsp_axil_slave_chk checks): the error answer of every write and read from an independent decode
// of the byte offsets, the shadow lock while BUSY, CAL_START only with no calibration running,
// CAL_LOG2 in range, the sticky bits (set by their events, cleared only by a write of one) and
// the read data of STATUS and CTRL.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module ogc_regs_chk #(
    parameter int NCH   = 4,
    parameter int BIN   = 16,
    parameter int BGAIN = 18,
    parameter int BOUT  = 16
) (
    clk,
    rst_n,
    bank_busy,
    cal_busy,
    cal_done_set,
    frm_err_set,
    dp_sat_set,
    regs_shadow_offset,
    regs_shadow_gain,
    regs_commit,
    regs_bypass,
    regs_cal_start,
    regs_cal_log2,
    regs_ctrl_cal_log2,
    regs_cal_done,
    regs_frame_err,
    regs_sat,
    regs_wr_en,
    regs_wr_addr,
    regs_wr_data,
    regs_wr_strb,
    regs_wr_err,
    regs_rd_en,
    regs_rd_addr,
    regs_rd_data,
    regs_rd_err
);

  `include "ogc_params.vh"
  `include "ogc_regs.vh"

  localparam int WORD_W = OGC_AXIL_AW - 2;

  input logic clk;
  input logic rst_n;
  input logic bank_busy;
  input logic cal_busy;
  input logic cal_done_set;
  input logic frm_err_set;
  input logic [NCH-1:0] dp_sat_set;
  input logic [NCH*OGC_OW-1:0] regs_shadow_offset;
  input logic [NCH*BGAIN-1:0] regs_shadow_gain;
  input logic regs_commit;
  input logic regs_bypass;
  input logic regs_cal_start;
  input logic [OGC_CAL_LOG2_W-1:0] regs_cal_log2;
  input logic [OGC_CAL_LOG2_W-1:0] regs_ctrl_cal_log2;
  input logic regs_cal_done;
  input logic regs_frame_err;
  input logic [NCH-1:0] regs_sat;
  input logic regs_wr_en;
  input logic [WORD_W-1:0] regs_wr_addr;
  input logic [OGC_AXIL_DW-1:0] regs_wr_data;
  input logic [3:0] regs_wr_strb;
  input logic regs_wr_err;
  input logic regs_rd_en;
  input logic [WORD_W-1:0] regs_rd_addr;
  input logic [OGC_AXIL_DW-1:0] regs_rd_data;
  input logic regs_rd_err;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // ---------------------------------------------------------------------------
  // Independent decode, on byte offsets.
  // ---------------------------------------------------------------------------
  function automatic int kind_of(input logic [WORD_W-1:0] word);
    int byte_addr;
    byte_addr = int'(word) * 4;
    if (byte_addr == int'(OGC_REG_STATUS)) return 1;
    if (byte_addr == int'(OGC_REG_CTRL)) return 2;
    if (byte_addr == int'(OGC_REG_COMMIT)) return 3;
    if (byte_addr >= int'(OGC_REG_OFFSET_BASE) && byte_addr < int'(OGC_REG_OFFSET_BASE) + 4 * NCH)
      return 4;
    if (byte_addr >= int'(OGC_REG_GAIN_BASE) && byte_addr < int'(OGC_REG_GAIN_BASE) + 4 * NCH)
      return 5;
    if (byte_addr >= int'(OGC_REG_CAL_RESULT_BASE) && byte_addr < int'(OGC_REG_CAL_RESULT_BASE) + 4 * NCH)
      return 6;
    return 0;
  endfunction

  localparam int K_UNMAPPED = 0;
  localparam int K_STATUS = 1;
  localparam int K_CTRL = 2;
  localparam int K_COMMIT = 3;
  localparam int K_OFFSET = 4;
  localparam int K_GAIN = 5;
  localparam int K_CAL = 6;

  wire [31:0] wr_kind = 32'(kind_of(regs_wr_addr));
  wire [31:0] rd_kind = 32'(kind_of(regs_rd_addr));
  wire [OGC_CAL_LOG2_W-1:0] log2_merged = regs_wr_strb[1] ?
      regs_wr_data[OGC_CTRL_CAL_LOG2_LSB+:OGC_CAL_LOG2_W] : regs_ctrl_cal_log2;
  wire cal_req = regs_wr_strb[0] && regs_wr_data[OGC_CTRL_CAL_START];
  wire exp_wr_err = (wr_kind == K_UNMAPPED) || (wr_kind == K_CAL) ||
      ((wr_kind == K_OFFSET || wr_kind == K_GAIN || wr_kind == K_COMMIT) && bank_busy) ||
      (wr_kind == K_CTRL && ((cal_req && cal_busy) || log2_merged > 5'd16));
  wire wr_ok = regs_wr_en && !regs_wr_err;
  // Bytes 2 and 3 hold no field that a strobe decides on.
  wire unused_strb = &{1'b0, regs_wr_strb[3:2]};
  wire clear_write = wr_ok && wr_kind == K_STATUS;

  a_wr_err :
  assert property (regs_wr_en |-> regs_wr_err == exp_wr_err)
  else $error("ogc_regs: write error answer differs from the map");

  a_rd_err :
  assert property (regs_rd_en |-> regs_rd_err == (rd_kind == K_UNMAPPED))
  else $error("ogc_regs: read error answer differs from the map");

  a_rd_err_data_zero :
  assert property (regs_rd_en && regs_rd_err |-> regs_rd_data == '0)
  else $error("ogc_regs: refused read does not answer 0");

  a_rd_status :
  assert property (regs_rd_en && rd_kind == K_STATUS |-> regs_rd_data == (32'(bank_busy) |
      (32'(regs_cal_done) << 1) | (32'(regs_frame_err) << 2) | (32'(regs_sat) << 8)))
  else $error("ogc_regs: STATUS read data wrong");

  a_rd_ctrl :
  assert property (regs_rd_en && rd_kind == K_CTRL |-> regs_rd_data == (32'(regs_bypass) |
      (32'(regs_ctrl_cal_log2) << 8)))
  else $error("ogc_regs: CTRL read data wrong");

  a_rd_commit_zero :
  assert property (regs_rd_en && rd_kind == K_COMMIT |-> regs_rd_data == '0)
  else $error("ogc_regs: COMMIT does not read 0");

  // ---------------------------------------------------------------------------
  // Shadow lock and strobes.
  // ---------------------------------------------------------------------------
  a_shadow_only_by_write :
  assert property (!(wr_ok && (wr_kind == K_OFFSET || wr_kind == K_GAIN)) |=> $stable(
      regs_shadow_offset
  ) && $stable(
      regs_shadow_gain
  ))
  else $error("ogc_regs: shadow bank changed without an accepted write");

  a_shadow_locked_while_busy :
  assert property (bank_busy |=> $stable(regs_shadow_offset) && $stable(regs_shadow_gain))
  else $error("ogc_regs: shadow write accepted while BUSY");

  a_commit_strobe :
  assert property (regs_commit == (wr_ok && wr_kind == K_COMMIT && regs_wr_strb[0] &&
      regs_wr_data[OGC_COMMIT_START]))
  else $error("ogc_regs: commit strobe without an accepted COMMIT.START write");

  a_commit_not_busy :
  assert property (regs_commit |-> !bank_busy)
  else $error("ogc_regs: commit accepted while BUSY");

  a_cal_start_strobe :
  assert property (regs_cal_start == (wr_ok && wr_kind == K_CTRL && cal_req))
  else $error("ogc_regs: CAL_START strobe without an accepted CAL_START write");

  a_cal_start_not_running :
  assert property (regs_cal_start |-> !cal_busy && regs_cal_log2 == log2_merged)
  else $error("ogc_regs: CAL_START accepted while a calibration runs, or with a stale CAL_LOG2");

  a_cal_log2_range :
  assert property (regs_ctrl_cal_log2 <= 5'd16)
  else $error("ogc_regs: CAL_LOG2 above 16 stored");

  a_ctrl_only_by_write :
  assert property (!(wr_ok && wr_kind == K_CTRL) |=> $stable(
      regs_bypass
  ) && $stable(
      regs_ctrl_cal_log2
  ))
  else $error("ogc_regs: CTRL changed without an accepted write");

  // ---------------------------------------------------------------------------
  // Sticky bits: set by their event, cleared only by a write of one.
  // ---------------------------------------------------------------------------
  a_frame_err_set :
  assert property (frm_err_set |=> regs_frame_err)
  else $error("ogc_regs: FRAME_ERR not set by a framing error");

  a_frame_err_clear :
  assert property (regs_frame_err && !(clear_write && regs_wr_strb[0] && regs_wr_data[2])
      |=> regs_frame_err)
  else $error("ogc_regs: FRAME_ERR fell without a write of one");

  a_frame_err_rise :
  assert property (!regs_frame_err && !frm_err_set |=> !regs_frame_err)
  else $error("ogc_regs: FRAME_ERR rose without a framing error");

  a_cal_done_set :
  assert property (cal_done_set |=> regs_cal_done)
  else $error("ogc_regs: CAL_DONE not set by a posting");

  a_cal_done_clear :
  assert property (regs_cal_done && !regs_cal_start &&
      !(clear_write && regs_wr_strb[0] && regs_wr_data[1]) |=> regs_cal_done)
  else $error("ogc_regs: CAL_DONE fell without a write of one or a CAL_START");

  a_cal_done_rise :
  assert property (!regs_cal_done && !cal_done_set |=> !regs_cal_done)
  else $error("ogc_regs: CAL_DONE rose without a posting");

  a_sat_set :
  assert property (dp_sat_set != '0 |=> (regs_sat & $past(dp_sat_set)) == $past(dp_sat_set))
  else $error("ogc_regs: SAT not set by a clamp");

  a_sat_keep :
  assert property (1'b1 |=> (regs_sat & ~$past(regs_sat)) == ($past(dp_sat_set) & ~$past(regs_sat)))
  else $error("ogc_regs: SAT rose without a clamp");

  a_sat_clear :
  assert property (1'b1 |=> ($past(
      regs_sat
  ) & ~regs_sat) == ($past(
      regs_sat
  ) & ~$past(
      dp_sat_set
  ) & ($past(
      clear_write && regs_wr_strb[1]
  ) ? $past(
      regs_wr_data[8+:NCH]
  ) : '0)))
  else $error("ogc_regs: SAT fell without a write of one");

  c_busy_refused :
  cover property (regs_wr_en && bank_busy && wr_kind == K_OFFSET);

  c_cal_refused :
  cover property (regs_wr_en && wr_kind == K_CTRL && cal_req && cal_busy);

  c_log2_refused :
  cover property (regs_wr_en && wr_kind == K_CTRL && log2_merged > 5'd16);

  c_set_and_clear :
  cover property (clear_write && frm_err_set && regs_wr_data[2]);

endmodule

bind ogc_regs ogc_regs_chk #(
    .NCH  (NCH),
    .BIN  (BIN),
    .BGAIN(BGAIN),
    .BOUT (BOUT)
) u_ogc_regs_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .bank_busy         (bank_busy),
    .cal_busy          (cal_busy),
    .cal_done_set      (cal_done_set),
    .frm_err_set       (frm_err_set),
    .dp_sat_set        (dp_sat_set),
    .regs_shadow_offset(regs_shadow_offset),
    .regs_shadow_gain  (regs_shadow_gain),
    .regs_commit       (regs_commit),
    .regs_bypass       (regs_bypass),
    .regs_cal_start    (regs_cal_start),
    .regs_cal_log2     (regs_cal_log2),
    .regs_ctrl_cal_log2(regs_ctrl_cal_log2),
    .regs_cal_done     (regs_cal_done),
    .regs_frame_err    (regs_frame_err),
    .regs_sat          (regs_sat),
    .regs_wr_en        (regs_wr_en),
    .regs_wr_addr      (regs_wr_addr),
    .regs_wr_data      (regs_wr_data),
    .regs_wr_strb      (regs_wr_strb),
    .regs_wr_err       (regs_wr_err),
    .regs_rd_en        (regs_rd_en),
    .regs_rd_addr      (regs_rd_addr),
    .regs_rd_data      (regs_rd_data),
    .regs_rd_err       (regs_rd_err)
);

`default_nettype wire
