// Checker of fir_axil_regs, the FIR register map on the dsp_axil_slave register port (whose
// channel rules dsp_axil_slave_chk checks): a reference model of the shadow registers built from
// the write strobes, the error answer of every write and read, the read data, the shadow lock
// and the commit start pulse.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module fir_axil_regs_chk #(
    parameter int N      = 32,
    parameter int BIN    = 8,
    parameter int BCOEFF = 12,
    parameter int BACC   = 24,
    parameter int BOUT   = 12,
    parameter int L      = 4
) (
    clk,
    rst_n,
    s_axil_bvalid,
    s_axil_rvalid,
    cc_busy,
    cc_rejected,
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
    regs_rd_err
);

  `include "fir_params.vh"
  `include "fir_regs.vh"

  localparam int WORD_W = FIR_AXIL_AW - 2;
  localparam int STRB_W = FIR_AXIL_DW / 8;

  input logic clk;
  input logic rst_n;
  input logic s_axil_bvalid;
  input logic s_axil_rvalid;
  input logic cc_busy;
  input logic cc_rejected;
  input logic regs_commit_start;
  input logic [N*BCOEFF-1:0] regs_shadow_taps;
  input logic [FIR_QW-1:0] regs_shadow_qout;
  input logic slv_wr_en;
  input logic [WORD_W-1:0] slv_wr_word;
  input logic [FIR_AXIL_DW-1:0] slv_wr_data;
  input logic [STRB_W-1:0] slv_wr_strb;
  input logic regs_wr_err;
  input logic slv_rd_en;
  input logic [WORD_W-1:0] slv_rd_word;
  input logic [FIR_AXIL_DW-1:0] regs_rd_data;
  input logic regs_rd_err;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(FIR_REG_STATUS >> 2);
  localparam logic [WORD_W-1:0] WORD_COMMIT = WORD_W'(FIR_REG_COMMIT >> 2);
  localparam logic [WORD_W-1:0] WORD_QOUT = WORD_W'(FIR_REG_QOUT >> 2);
  localparam logic [WORD_W-1:0] WORD_COEFF = WORD_W'(FIR_REG_COEFF_BASE >> 2);
  localparam logic [FIR_QW-1:0] CHK_QOUT_RST = FIR_QW'(FIR_QOUT_RST);
  localparam logic [FIR_QW-1:0] CHK_QOUT_MAX = FIR_QW'(BACC - 1);
  localparam logic [WORD_W-1:0] CHK_N_WORDS = WORD_W'(N);

  // BUSY as the map defines it, and the lock that follows from it.
  wire busy = cc_busy || regs_commit_start;

  // ---------------------------------------------------------------------------
  // Reference shadow registers and the decode of the write being strobed.
  // ---------------------------------------------------------------------------
  logic [N*BCOEFF-1:0] mdl_taps;
  logic [FIR_QW-1:0] mdl_qout;

  function automatic logic [FIR_AXIL_DW-1:0] merge_bytes(input logic [FIR_AXIL_DW-1:0] old_image,
                                                         input logic [FIR_AXIL_DW-1:0] new_data,
                                                         input logic [STRB_W-1:0] strb);
    logic [FIR_AXIL_DW-1:0] merged;
    merged = old_image;
    for (int byte_idx = 0; byte_idx < STRB_W; byte_idx++) begin
      if (strb[byte_idx]) begin
        merged[byte_idx*8+:8] = new_data[byte_idx*8+:8];
      end
    end
    return merged;
  endfunction

  function automatic logic [FIR_AXIL_DW-1:0] tap_image(input logic [N*BCOEFF-1:0] taps,
                                                       input int tap_idx);
    return FIR_AXIL_DW'($signed(taps[tap_idx*BCOEFF+:BCOEFF]));
  endfunction

  // New tap after a write: the old image (sign-extended tap) with the strobed bytes replaced.
  function automatic logic [BCOEFF-1:0] merged_tap(
      input logic [N*BCOEFF-1:0] taps, input int tap_idx, input logic [FIR_AXIL_DW-1:0] new_data,
      input logic [STRB_W-1:0] strb);
    return BCOEFF'(merge_bytes(tap_image(taps, tap_idx), new_data, strb));
  endfunction

  // New QOUT field after a write: the old image (the field) with the strobed bytes replaced.
  function automatic logic [FIR_QW-1:0] merged_qout(input logic [FIR_QW-1:0] qout,
                                                    input logic [FIR_AXIL_DW-1:0] new_data,
                                                    input logic [STRB_W-1:0] strb);
    return FIR_QW'(merge_bytes(FIR_AXIL_DW'(qout), new_data, strb));
  endfunction

  wire chk_is_commit = slv_wr_word == WORD_COMMIT;
  wire chk_is_qout = slv_wr_word == WORD_QOUT;
  wire [WORD_W-1:0] wr_coeff_word = slv_wr_word - WORD_COEFF;
  wire chk_is_coeff = slv_wr_word >= WORD_COEFF && wr_coeff_word < CHK_N_WORDS;
  wire [31:0] chk_tap_idx = chk_is_coeff ? 32'(wr_coeff_word) : 32'd0;
  wire [BCOEFF-1:0] chk_new_tap = merged_tap(mdl_taps, int'(chk_tap_idx), slv_wr_data, slv_wr_strb);
  wire [FIR_QW-1:0] chk_new_qout = merged_qout(mdl_qout, slv_wr_data, slv_wr_strb);
  wire chk_static_err = !(chk_is_commit || chk_is_qout || chk_is_coeff) ||
      (chk_is_qout && chk_new_qout > CHK_QOUT_MAX);
  wire chk_wr_err = chk_static_err || busy;
  wire chk_strb_zero = slv_wr_strb == '0;
  wire chk_start_bit = slv_wr_strb[0] && slv_wr_data[FIR_COMMIT_START];
  wire wr_applies = slv_wr_en && !chk_wr_err && !chk_strb_zero;
  wire wr_commit_ok = slv_wr_en && !chk_wr_err && chk_is_commit && chk_start_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mdl_taps <= '0;
      mdl_qout <= CHK_QOUT_RST;
    end else if (wr_applies) begin
      if (chk_is_coeff) begin
        mdl_taps[chk_tap_idx*BCOEFF+:BCOEFF] <= chk_new_tap;
      end
      if (chk_is_qout) begin
        mdl_qout <= chk_new_qout;
      end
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
  else $error("fir_axil_regs: OKAY for a write to STATUS, an unmapped offset or QOUT > BACC-1");

  a_wr_err_locked :
  assert property (slv_wr_en && busy |-> regs_wr_err)
  else $error("fir_axil_regs: OKAY for a write to COEFF, QOUT or COMMIT while BUSY");

  a_wr_ok :
  assert property (slv_wr_en && !chk_wr_err |-> !regs_wr_err)
  else $error("fir_axil_regs: SLVERR for a legal write while not BUSY");

  a_shadow_model :
  assert property (regs_shadow_taps == mdl_taps && regs_shadow_qout == mdl_qout)
  else $error("fir_axil_regs: shadow taps or Qout differ from the accepted writes");

  a_shadow_by_write :
  assert property (!slv_wr_en |=> $stable(regs_shadow_taps) && $stable(regs_shadow_qout))
  else $error("fir_axil_regs: shadow changed without a write strobe");

  a_shadow_locked :
  assert property (busy |=> $stable(regs_shadow_taps) && $stable(regs_shadow_qout))
  else $error("fir_axil_regs: shadow changed while BUSY");

  // ---------------------------------------------------------------------------
  // Commit start: a one-cycle pulse on the edge after each COMMIT.START write answered OKAY,
  // which is the edge at which BVALID rises; never while busy.
  // ---------------------------------------------------------------------------
  a_commit_start :
  assert property (regs_commit_start == chk_commit_ok_d)
  else $error("fir_axil_regs: commit start is not the edge after an accepted COMMIT.START write");

  a_commit_pulse :
  assert property (regs_commit_start |=> !regs_commit_start)
  else $error("fir_axil_regs: commit start longer than one cycle");

  a_commit_not_busy :
  assert property (regs_commit_start |-> !cc_busy)
  else $error("fir_axil_regs: commit start while BUSY");

  a_commit_with_bvalid :
  assert property (regs_commit_start |-> s_axil_bvalid && !$past(s_axil_bvalid))
  else $error("fir_axil_regs: commit start not on the edge at which its BVALID rises");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> !regs_commit_start && !s_axil_bvalid && !s_axil_rvalid)
  else $error("fir_axil_regs: not idle when reset releases");

  // ---------------------------------------------------------------------------
  // Reads: error flag from the address, data from the reference registers and the status.
  // ---------------------------------------------------------------------------
  wire rd_is_status = slv_rd_word == WORD_STATUS;
  wire rd_is_commit = slv_rd_word == WORD_COMMIT;
  wire rd_is_qout = slv_rd_word == WORD_QOUT;
  wire [WORD_W-1:0] rd_coeff_word = slv_rd_word - WORD_COEFF;
  wire rd_is_coeff = slv_rd_word >= WORD_COEFF && rd_coeff_word < CHK_N_WORDS;
  wire rd_mapped = rd_is_status || rd_is_commit || rd_is_qout || rd_is_coeff;
  wire [FIR_AXIL_DW-1:0] rd_status = (FIR_AXIL_DW'(busy) << FIR_STATUS_BUSY) |
      (FIR_AXIL_DW'(cc_rejected) << FIR_STATUS_REJECTED);
  wire [FIR_AXIL_DW-1:0] rd_expect = rd_is_status ? rd_status : rd_is_qout ? FIR_AXIL_DW'(
      mdl_qout
  ) : rd_is_coeff ? tap_image(
      mdl_taps, int'(rd_coeff_word)
  ) : '0;

  a_rd_err :
  assert property (slv_rd_en |-> regs_rd_err == !rd_mapped)
  else $error("fir_axil_regs: read error flag wrong (SLVERR exactly for unmapped offsets)");

  a_rd_data :
  assert property (slv_rd_en |-> regs_rd_data == rd_expect)
  else $error("fir_axil_regs: read data differ from the register (STATUS, QOUT, COEFF, or not 0)");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_write_coeff :
  cover property (wr_applies && chk_is_coeff);

  c_write_partial :
  cover property (wr_applies && chk_is_coeff && slv_wr_strb != '1);

  c_write_locked :
  cover property (slv_wr_en && busy && !chk_static_err);

  c_qout_range_err :
  cover property (slv_wr_en && chk_is_qout && chk_static_err);

  c_commit :
  cover property (regs_commit_start);

  c_status_busy :
  cover property (slv_rd_en && rd_is_status && busy);

endmodule

bind fir_axil_regs fir_axil_regs_chk #(
    .N     (N),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_fir_axil_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_rvalid    (s_axil_rvalid),
    .cc_busy          (cc_busy),
    .cc_rejected      (cc_rejected),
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
    .regs_rd_err      (regs_rd_err)
);

`default_nettype wire
