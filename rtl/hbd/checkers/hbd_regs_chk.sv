// Checker of hbd_regs, the half-band register map on the dsp_axil_slave register port (whose
// channel rules dsp_axil_slave_chk checks): a reference model of the shadow registers and of
// SAT built from the write strobes and the saturation events, the error answer of every write
// and read, the read data, the shadow lock and the commit start pulse.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module hbd_regs_chk #(
    parameter int NT     = 23,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BACC   = 40,
    parameter int BOUT   = 16,
    parameter int L      = 3
) (
    clk,
    rst_n,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_rvalid,
    cc_busy,
    cc_rejected,
    fa_res_valid,
    fa_res_sat,
    ctl_advance,
    regs_commit_start,
    regs_shadow_taps,
    regs_shadow_qout,
    slv_wr_en,
    slv_wr_word,
    slv_wr_data,
    slv_wr_strb,
    regs_wr_err,
    slv_rd_en,
    slv_rd_word,
    regs_rd_data,
    regs_rd_err,
    regs_locked,
    regs_wr_ok,
    regs_sat
);

  `include "hbd_params.vh"
  `include "hbd_regs.vh"

  localparam int WORD_W = HBD_AXIL_AW - 2;
  localparam int STRB_W = HBD_AXIL_DW / 8;

  input logic clk;
  input logic rst_n;
  input logic s_axil_bvalid;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_rvalid;
  input logic cc_busy;
  input logic cc_rejected;
  input logic fa_res_valid;
  input logic fa_res_sat;
  input logic ctl_advance;
  input logic regs_commit_start;
  input logic [HBD_KC*BCOEFF-1:0] regs_shadow_taps;
  input logic [HBD_QW-1:0] regs_shadow_qout;
  input logic slv_wr_en;
  input logic [WORD_W-1:0] slv_wr_word;
  input logic [HBD_AXIL_DW-1:0] slv_wr_data;
  input logic [STRB_W-1:0] slv_wr_strb;
  input logic regs_wr_err;
  input logic slv_rd_en;
  input logic [WORD_W-1:0] slv_rd_word;
  input logic [HBD_AXIL_DW-1:0] regs_rd_data;
  input logic regs_rd_err;
  input logic regs_locked;
  input logic regs_wr_ok;
  input logic regs_sat;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(HBD_REG_STATUS >> 2);
  localparam logic [WORD_W-1:0] WORD_COMMIT = WORD_W'(HBD_REG_COMMIT >> 2);
  localparam logic [WORD_W-1:0] WORD_QOUT = WORD_W'(HBD_REG_QOUT >> 2);
  localparam logic [WORD_W-1:0] WORD_COEFF = WORD_W'(HBD_REG_COEFF_BASE >> 2);
  localparam logic [HBD_QW-1:0] CHK_QOUT_RST = HBD_QW'(HBD_QOUT_RST);
  localparam logic [HBD_QW-1:0] CHK_QOUT_MAX = HBD_QW'(BACC - 1);
  localparam logic [WORD_W-1:0] CHK_K_WORDS = WORD_W'(HBD_KC);

  // BUSY as the map defines it.
  wire busy = cc_busy || regs_commit_start;

  // ---------------------------------------------------------------------------
  // Reference shadow registers and the decode of the write being strobed.
  // ---------------------------------------------------------------------------
  logic [HBD_KC*BCOEFF-1:0] mdl_taps;
  logic [HBD_QW-1:0] mdl_qout;
  logic mdl_sat;

  function automatic logic [HBD_AXIL_DW-1:0] merge_bytes(input logic [HBD_AXIL_DW-1:0] old_image,
                                                         input logic [HBD_AXIL_DW-1:0] new_data,
                                                         input logic [STRB_W-1:0] strb);
    logic [HBD_AXIL_DW-1:0] merged;
    merged = old_image;
    for (int byte_idx = 0; byte_idx < STRB_W; byte_idx++) begin
      if (strb[byte_idx]) begin
        merged[byte_idx*8+:8] = new_data[byte_idx*8+:8];
      end
    end
    return merged;
  endfunction

  function automatic logic [HBD_AXIL_DW-1:0] tap_image(input logic [HBD_KC*BCOEFF-1:0] taps,
                                                       input int tap_idx);
    return HBD_AXIL_DW'($signed(taps[tap_idx*BCOEFF+:BCOEFF]));
  endfunction

  wire chk_is_status = slv_wr_word == WORD_STATUS;
  wire chk_is_commit = slv_wr_word == WORD_COMMIT;
  wire chk_is_qout = slv_wr_word == WORD_QOUT;
  wire [WORD_W-1:0] wr_coeff_word = slv_wr_word - WORD_COEFF;
  wire chk_is_coeff = slv_wr_word >= WORD_COEFF && wr_coeff_word < CHK_K_WORDS;
  wire [31:0] chk_tap_idx = chk_is_coeff ? 32'(wr_coeff_word) : 32'd0;
  // New tap: the old image (sign-extended tap) with the strobed bytes replaced; new QOUT
  // field likewise from the old field.
  wire [BCOEFF-1:0] chk_new_tap = BCOEFF'(merge_bytes(
      tap_image(mdl_taps, int'(chk_tap_idx)), slv_wr_data, slv_wr_strb
  ));
  wire [HBD_QW-1:0] chk_new_qout = HBD_QW'(merge_bytes(
      HBD_AXIL_DW'(mdl_qout), slv_wr_data, slv_wr_strb
  ));
  wire chk_lockable = chk_is_commit || chk_is_qout || chk_is_coeff;
  wire chk_static_err = !(chk_is_status || chk_lockable) ||
      (chk_is_qout && chk_new_qout > CHK_QOUT_MAX);
  wire chk_wr_err = chk_static_err || (busy && chk_lockable);
  wire chk_strb_zero = slv_wr_strb == '0;
  wire wr_accepted = slv_wr_en && !chk_wr_err;
  wire wr_applies = wr_accepted && !chk_strb_zero;
  wire wr_commit_ok = wr_accepted && chk_is_commit && slv_wr_strb[0] &&
      slv_wr_data[HBD_COMMIT_START];
  wire sat_set = fa_res_valid && fa_res_sat && ctl_advance;
  wire sat_clear = wr_accepted && chk_is_status && slv_wr_strb[0] && slv_wr_data[HBD_STATUS_SAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_taps <= '0;
      mdl_qout <= CHK_QOUT_RST;
      mdl_sat  <= 1'b0;
    end else begin
      if (wr_applies && chk_is_coeff) begin
        mdl_taps[chk_tap_idx*BCOEFF+:BCOEFF] <= chk_new_tap;
      end
      if (wr_applies && chk_is_qout) begin
        mdl_qout <= chk_new_qout;
      end
      mdl_sat <= sat_set || (mdl_sat && !sat_clear);
    end
  end

  // The commit write answered OKAY, one edge on: the start pulse must follow it.
  logic chk_commit_ok_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_commit_ok_d <= 1'b0;
    end else begin
      chk_commit_ok_d <= wr_commit_ok;
    end
  end

  // ---------------------------------------------------------------------------
  // Write answers and the shadow registers.
  // ---------------------------------------------------------------------------
  a_wr_err_static :
  assert property (slv_wr_en && chk_static_err |-> regs_wr_err)
  else $error("hbd_regs: OKAY for a write to an unmapped offset or QOUT > BACC-1");

  a_wr_err_locked :
  assert property (slv_wr_en && busy && chk_lockable |-> regs_wr_err)
  else $error("hbd_regs: OKAY for a write to COEFF, QOUT or COMMIT while BUSY");

  a_wr_ok :
  assert property (slv_wr_en && !chk_wr_err |-> !regs_wr_err)
  else $error("hbd_regs: SLVERR for a legal write (STATUS, or the shadow while not BUSY)");

  a_wr_ok_state :
  assert property (regs_wr_ok == wr_accepted)
  else $error("hbd_regs: accepted-write flag differs from the map's answer");

  a_shadow_model :
  assert property (regs_shadow_taps == mdl_taps && regs_shadow_qout == mdl_qout)
  else $error("hbd_regs: shadow taps or Qout differ from the accepted writes");

  a_shadow_by_write :
  assert property (!slv_wr_en |=> $stable(regs_shadow_taps) && $stable(regs_shadow_qout))
  else $error("hbd_regs: shadow changed without a write strobe");

  a_shadow_locked :
  assert property (busy |=> $stable(regs_shadow_taps) && $stable(regs_shadow_qout))
  else $error("hbd_regs: shadow changed while BUSY");

  a_lock_state :
  assert property (regs_locked == busy)
  else $error("hbd_regs: shadow lock differs from cc_busy || commit start");

  // ---------------------------------------------------------------------------
  // Commit start: a one-cycle pulse on the edge after each COMMIT.START write answered OKAY,
  // which is the edge at which its BVALID rises; never while busy.
  // ---------------------------------------------------------------------------
  a_commit_start :
  assert property (regs_commit_start == chk_commit_ok_d)
  else $error("hbd_regs: commit start is not the edge after an accepted COMMIT.START write");

  a_commit_pulse :
  assert property (regs_commit_start |=> !regs_commit_start)
  else $error("hbd_regs: commit start longer than one cycle");

  a_commit_not_busy :
  assert property (regs_commit_start |-> !cc_busy)
  else $error("hbd_regs: commit start while BUSY");

  a_commit_with_bvalid :
  assert property (regs_commit_start |-> s_axil_bvalid && !$past(
      s_axil_bvalid
  ) && s_axil_bresp == HBD_RESP_OKAY)
  else $error("hbd_regs: commit start not on the edge at which its OKAY BVALID rises");

  a_idle_at_release :
  assert property ($fell(
      chk_in_reset
  ) |-> !regs_commit_start && !regs_sat && !s_axil_bvalid && !s_axil_rvalid)
  else $error("hbd_regs: not idle when reset releases");

  // ---------------------------------------------------------------------------
  // SAT: sticky, set by a saturated result moving on, cleared by a W1C write; a saturation
  // on the clearing edge wins.
  // ---------------------------------------------------------------------------
  a_sat_model :
  assert property (regs_sat == mdl_sat)
  else $error("hbd_regs: SAT differs from its saturation events and W1C writes");

  a_sat_rise :
  assert property ($rose(regs_sat) |-> $past(sat_set))
  else $error("hbd_regs: SAT set without a saturated result moving into the output buffer");

  a_sat_fall :
  assert property ($fell(regs_sat) |-> $past(sat_clear && !sat_set))
  else $error("hbd_regs: SAT cleared without a W1C write, or against a saturation");

  // ---------------------------------------------------------------------------
  // Reads: error flag from the address, data from the reference registers and the status.
  // ---------------------------------------------------------------------------
  wire rd_is_status = slv_rd_word == WORD_STATUS;
  wire rd_is_commit = slv_rd_word == WORD_COMMIT;
  wire rd_is_qout = slv_rd_word == WORD_QOUT;
  wire [WORD_W-1:0] rd_coeff_word = slv_rd_word - WORD_COEFF;
  wire rd_is_coeff = slv_rd_word >= WORD_COEFF && rd_coeff_word < CHK_K_WORDS;
  wire rd_mapped = rd_is_status || rd_is_commit || rd_is_qout || rd_is_coeff;
  wire [HBD_AXIL_DW-1:0] rd_status = (HBD_AXIL_DW'(busy) << HBD_STATUS_BUSY) |
      (HBD_AXIL_DW'(cc_rejected) << HBD_STATUS_REJECTED) |
      (HBD_AXIL_DW'(mdl_sat) << HBD_STATUS_SAT);
  wire [HBD_AXIL_DW-1:0] rd_expect = rd_is_status ? rd_status : rd_is_qout ? HBD_AXIL_DW'(
      mdl_qout
  ) : rd_is_coeff ? tap_image(
      mdl_taps, int'(rd_coeff_word)
  ) : '0;

  a_rd_err :
  assert property (slv_rd_en |-> regs_rd_err == !rd_mapped)
  else $error("hbd_regs: read error flag wrong (SLVERR exactly for unmapped offsets)");

  a_rd_data :
  assert property (slv_rd_en |-> regs_rd_data == rd_expect)
  else $error("hbd_regs: read data differ from the register (STATUS, QOUT, COEFF, or not 0)");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_write_coeff :
  cover property (wr_applies && chk_is_coeff);

  c_write_partial :
  cover property (wr_applies && chk_is_coeff && slv_wr_strb != '1);

  c_write_locked :
  cover property (slv_wr_en && busy && chk_lockable && !chk_static_err);

  c_status_write_busy :
  cover property (slv_wr_en && busy && chk_is_status);

  c_qout_range_err :
  cover property (slv_wr_en && chk_is_qout && chk_static_err);

  c_commit :
  cover property (regs_commit_start);

  c_sat_set :
  cover property (sat_set);

  c_sat_clear :
  cover property (sat_clear && regs_sat);

  c_sat_clear_and_set :
  cover property (sat_clear && sat_set);

  c_read_error :
  cover property (slv_rd_en && !rd_mapped);

endmodule

bind hbd_regs hbd_regs_chk #(
    .NT    (NT),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_hbd_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_rvalid    (s_axil_rvalid),
    .cc_busy          (cc_busy),
    .cc_rejected      (cc_rejected),
    .fa_res_valid     (fa_res_valid),
    .fa_res_sat       (fa_res_sat),
    .ctl_advance      (ctl_advance),
    .regs_commit_start(regs_commit_start),
    .regs_shadow_taps (regs_shadow_taps),
    .regs_shadow_qout (regs_shadow_qout),
    .slv_wr_en        (slv_wr_en),
    .slv_wr_word      (slv_wr_word),
    .slv_wr_data      (slv_wr_data),
    .slv_wr_strb      (slv_wr_strb),
    .regs_wr_err      (regs_wr_err),
    .slv_rd_en        (slv_rd_en),
    .slv_rd_word      (slv_rd_word),
    .regs_rd_data     (regs_rd_data),
    .regs_rd_err      (regs_rd_err),
    .regs_locked      (regs_locked),
    .regs_wr_ok       (regs_wr_ok),
    .regs_sat         (regs_sat)
);

`default_nettype wire
