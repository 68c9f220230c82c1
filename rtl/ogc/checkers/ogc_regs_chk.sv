// Checker of ogc_regs, the register map on the dsp_axil_slave register port (whose channel rules
// dsp_axil_slave_chk checks): the error answer of every write and read from an independent decode
// of the byte offsets, the next state of every register (shadow OFFSET/GAIN with the byte merge,
// CTRL, the write-one-to-clear sticky bits) as the specification's function of the register and
// the write, so that a refused write changes nothing and a set event beats its clear, the shadow
// lock while BUSY, the COMMIT and CAL_START strobes, CAL_LOG2 in range and the read data.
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
    cal_result,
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
  input logic [NCH*BIN-1:0] cal_result;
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

  // Channel index of a word inside its page (meaningful for the OFFSET, GAIN and CAL_RESULT
  // pages only).
  function automatic int chan_of(input logic [WORD_W-1:0] word);
    return (int'(word) * 4 % 256) / 4;
  endfunction

  function automatic logic [31:0] merge_bytes(input logic [31:0] old_image,
                                              input logic [31:0] new_data, input logic [3:0] strb);
    logic [31:0] merged;
    merged = old_image;
    for (int byte_idx = 0; byte_idx < 4; byte_idx++) begin
      if (strb[byte_idx]) merged[byte_idx*8+:8] = new_data[byte_idx*8+:8];
    end
    return merged;
  endfunction

  localparam int K_UNMAPPED = 0;
  localparam int K_STATUS = 1;
  localparam int K_CTRL = 2;
  localparam int K_COMMIT = 3;
  localparam int K_OFFSET = 4;
  localparam int K_GAIN = 5;
  localparam int K_CAL = 6;
  localparam logic [BGAIN-1:0] GAIN_RST = BGAIN'(OGC_UNITY);

  wire [31:0] wr_kind = 32'(kind_of(regs_wr_addr));
  wire [31:0] rd_kind = 32'(kind_of(regs_rd_addr));
  wire [31:0] wr_chan = 32'(chan_of(regs_wr_addr));
  wire [31:0] rd_chan = 32'(chan_of(regs_rd_addr));
  wire [31:0] ctrl_image = 32'(regs_bypass) | (32'(regs_ctrl_cal_log2) << OGC_CTRL_CAL_LOG2_LSB);
  wire [31:0] ctrl_merged = merge_bytes(ctrl_image, regs_wr_data, regs_wr_strb);
  wire [OGC_CAL_LOG2_W-1:0] log2_merged = ctrl_merged[OGC_CTRL_CAL_LOG2_LSB+:OGC_CAL_LOG2_W];
  wire cal_req = regs_wr_strb[0] && regs_wr_data[OGC_CTRL_CAL_START];
  wire exp_wr_err = (wr_kind == K_UNMAPPED) || (wr_kind == K_CAL) ||
      ((wr_kind == K_OFFSET || wr_kind == K_GAIN || wr_kind == K_COMMIT) && bank_busy) ||
      (wr_kind == K_CTRL && ((cal_req && cal_busy) || log2_merged > 5'd16));
  wire wr_ok = regs_wr_en && !regs_wr_err;
  wire exp_ok = regs_wr_en && !exp_wr_err;
  wire clear_write = wr_ok && wr_kind == K_STATUS;
  wire clr_byte0 = exp_ok && wr_kind == K_STATUS && regs_wr_strb[0];
  wire clr_byte1 = exp_ok && wr_kind == K_STATUS && regs_wr_strb[1];
  wire exp_cal_start = exp_ok && wr_kind == K_CTRL && cal_req;
  wire refused = regs_wr_en && (regs_wr_err || regs_wr_strb == 4'd0);

  // ---------------------------------------------------------------------------
  // The specification's next state of every register, and the expected field reads.
  // ---------------------------------------------------------------------------
  logic [NCH*OGC_OW-1:0] exp_offset_next;
  logic [NCH*BGAIN-1:0] exp_gain_next;
  logic [OGC_OW-1:0] rd_offset_val;
  logic [BGAIN-1:0] rd_gain_val;
  logic [BIN-1:0] rd_cal_val;

  always_comb begin
    logic [OGC_OW-1:0] old_offset;
    logic [ BGAIN-1:0] old_gain;
    exp_offset_next = regs_shadow_offset;
    exp_gain_next = regs_shadow_gain;
    rd_offset_val = '0;
    rd_gain_val = '0;
    rd_cal_val = '0;
    for (int chan = 0; chan < NCH; chan++) begin
      old_offset = regs_shadow_offset[chan*OGC_OW+:OGC_OW];
      old_gain   = regs_shadow_gain[chan*BGAIN+:BGAIN];
      // The old sign-extended image with the strobed bytes replaced, cut to the field.
      if (exp_ok && wr_kind == K_OFFSET && wr_chan == 32'(chan)) begin
        exp_offset_next[chan*OGC_OW+:OGC_OW] =
            OGC_OW'(merge_bytes(32'($signed(old_offset)), regs_wr_data, regs_wr_strb));
      end
      if (exp_ok && wr_kind == K_GAIN && wr_chan == 32'(chan)) begin
        exp_gain_next[chan*BGAIN+:BGAIN] =
            BGAIN'(merge_bytes(32'($signed(old_gain)), regs_wr_data, regs_wr_strb));
      end
      if (rd_chan == 32'(chan)) begin
        rd_offset_val = old_offset;
        rd_gain_val   = old_gain;
        rd_cal_val    = cal_result[chan*BIN+:BIN];
      end
    end
  end

  wire exp_bypass_next = (exp_ok && wr_kind == K_CTRL) ? ctrl_merged[OGC_CTRL_BYPASS] : regs_bypass;
  wire [OGC_CAL_LOG2_W-1:0] exp_log2_next = (exp_ok && wr_kind == K_CTRL) ? log2_merged :
      regs_ctrl_cal_log2;
  wire exp_cal_done_next = cal_done_set ||
      (regs_cal_done && !(clr_byte0 && regs_wr_data[OGC_STATUS_CAL_DONE]) && !exp_cal_start);
  wire exp_frame_err_next = frm_err_set ||
      (regs_frame_err && !(clr_byte0 && regs_wr_data[OGC_STATUS_FRAME_ERR]));
  wire [NCH-1:0] exp_sat_next = dp_sat_set |
      (regs_sat & ~({NCH{clr_byte1}} & regs_wr_data[OGC_STATUS_SAT_LSB+:NCH]));

  // Bytes 2 and 3 hold no field that a strobe decides on; the read strobe's address alone
  // decides the answer.
  wire unused_strb = &{1'b0, regs_wr_strb[3:2]};

  // ---------------------------------------------------------------------------
  // The map's answers.
  // ---------------------------------------------------------------------------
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
  assert property (regs_rd_en && rd_kind == K_CTRL |-> regs_rd_data == ctrl_image)
  else $error("ogc_regs: CTRL read data wrong");

  a_rd_commit_zero :
  assert property (regs_rd_en && rd_kind == K_COMMIT |-> regs_rd_data == '0)
  else $error("ogc_regs: COMMIT does not read 0");

  a_rd_offset :
  assert property (regs_rd_en && rd_kind == K_OFFSET |-> regs_rd_data == 32'($signed(
      rd_offset_val
  )))
  else $error("ogc_regs: OFFSET read is not the sign-extended shadow field");

  a_rd_gain :
  assert property (regs_rd_en && rd_kind == K_GAIN |-> regs_rd_data == 32'($signed(rd_gain_val)))
  else $error("ogc_regs: GAIN read is not the sign-extended shadow field");

  a_rd_cal :
  assert property (regs_rd_en && rd_kind == K_CAL |-> regs_rd_data == 32'($signed(rd_cal_val)))
  else $error("ogc_regs: CAL_RESULT read is not the sign-extended result");

  // ---------------------------------------------------------------------------
  // Next state of every register.
  // ---------------------------------------------------------------------------
  a_shadow_offset_next :
  assert property (1'b1 |=> regs_shadow_offset == $past(exp_offset_next))
  else $error("ogc_regs: shadow OFFSET differs from the accepted writes, byte merged");

  a_shadow_gain_next :
  assert property (1'b1 |=> regs_shadow_gain == $past(exp_gain_next))
  else $error("ogc_regs: shadow GAIN differs from the accepted writes, byte merged");

  a_ctrl_next :
  assert property (1'b1 |=> regs_bypass == $past(
      exp_bypass_next
  ) && regs_ctrl_cal_log2 == $past(
      exp_log2_next
  ))
  else $error("ogc_regs: CTRL differs from the accepted writes, byte merged");

  a_cal_done_next :
  assert property (1'b1 |=> regs_cal_done == $past(exp_cal_done_next))
  else $error("ogc_regs: CAL_DONE does not follow set, W1C and CAL_START");

  a_frame_err_next :
  assert property (1'b1 |=> regs_frame_err == $past(exp_frame_err_next))
  else $error("ogc_regs: FRAME_ERR does not follow set and W1C");

  a_sat_next :
  assert property (1'b1 |=> regs_sat == $past(exp_sat_next))
  else $error("ogc_regs: SAT does not follow set and W1C");

  // A refused write (SLVERR), or one with no byte strobed, changes nothing: the sticky bits
  // only take the cycle's events.
  a_refused_keeps :
  assert property (refused |=> $stable(
      regs_shadow_offset
  ) && $stable(
      regs_shadow_gain
  ) && $stable(
      regs_bypass
  ) && $stable(
      regs_ctrl_cal_log2
  ) && regs_cal_done == ($past(
      regs_cal_done
  ) || $past(
      cal_done_set
  )) && regs_frame_err == ($past(
      regs_frame_err
  ) || $past(
      frm_err_set
  )) && regs_sat == ($past(
      regs_sat
  ) | $past(
      dp_sat_set
  )))
  else $error("ogc_regs: a refused or empty write changed a register");

  a_slverr_no_strobe :
  assert property (regs_wr_en && regs_wr_err |-> !regs_commit && !regs_cal_start)
  else $error("ogc_regs: a refused write raised a strobe");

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

  a_commit_pulse :
  assert property (regs_commit |=> !regs_commit)
  else $error("ogc_regs: commit strobe longer than one cycle");

  a_cal_start_strobe :
  assert property (regs_cal_start == (wr_ok && wr_kind == K_CTRL && cal_req))
  else $error("ogc_regs: CAL_START strobe without an accepted CAL_START write");

  a_cal_start_not_running :
  assert property (regs_cal_start |-> !cal_busy && regs_cal_log2 == log2_merged &&
      regs_cal_log2 <= 5'd16)
  else $error("ogc_regs: CAL_START accepted while a calibration runs, or with a wrong CAL_LOG2");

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

  a_idle_at_release :
  assert property ($fell(
      chk_in_reset
  ) |-> regs_shadow_offset == '0 && regs_shadow_gain == {NCH{GAIN_RST}} && !regs_bypass &&
      regs_ctrl_cal_log2 == '0 && !regs_cal_done && !regs_frame_err && regs_sat == '0 &&
      !regs_commit && !regs_cal_start)
  else $error("ogc_regs: registers not at their reset values when reset releases");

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
    .cal_result        (cal_result),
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
