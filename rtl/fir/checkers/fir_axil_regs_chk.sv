// Checker of fir_axil_regs, the FIR register map on the dsp_axil_slave register port (whose
// channel rules dsp_axil_slave_chk checks): a reference model of the shadow registers built from
// the write strobes, the error answer of every write and read, the read data, the shadow lock
// and the commit start pulse; and the state invariants that make the formal proof inductive
// (the lock, the commit start's response, the slave's holding, strobe and response registers).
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
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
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
    regs_rd_err,
    regs_locked,
    regs_wr_ok,
    slv_aw_full,
    slv_w_full,
    slv_ar_full
);

  `include "fir_params.vh"
  `include "fir_regs.vh"

  localparam int WORD_W = FIR_AXIL_AW - 2;
  localparam int STRB_W = FIR_AXIL_DW / 8;

  input logic clk;
  input logic rst_n;
  input logic s_axil_awready;
  input logic s_axil_wready;
  input logic s_axil_bvalid;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_arready;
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
  input logic regs_locked;
  input logic regs_wr_ok;
  input logic slv_aw_full;
  input logic slv_w_full;
  input logic slv_ar_full;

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
  // State invariants, the induction lemmas of the formal proof. The lock is BUSY and admits no
  // write; a commit start stands with its own OKAY response; with one write and one read in
  // flight (the unit's OUTSTANDING = 1) a write held, strobed or answered excludes the others,
  // a read is strobed on the edge it is accepted (never held), and a ready is high only with
  // nothing in flight.
  // ---------------------------------------------------------------------------
  a_lock_state :
  assert property (regs_locked == busy)
  else $error("fir_axil_regs: shadow lock differs from cc_busy || commit start");

  a_lock_no_write :
  assert property (!(regs_locked && regs_wr_ok))
  else $error("fir_axil_regs: a write accepted while the shadow is locked");

  a_start_response :
  assert property (regs_commit_start |-> s_axil_bvalid && s_axil_bresp == FIR_RESP_OKAY &&
                   !slv_wr_en)
  else $error("fir_axil_regs: commit start without its OKAY write response");

  a_wr_strobe_free :
  assert property (slv_wr_en |-> !s_axil_bvalid && !slv_aw_full && !slv_w_full)
  else $error("fir_axil_regs: write strobe with a response pending or a write held");

  a_b_free :
  assert property (s_axil_bvalid |-> !slv_aw_full && !slv_w_full)
  else $error("fir_axil_regs: write held while a write response is pending");

  a_hold_one :
  assert property (!(slv_aw_full && slv_w_full))
  else $error("fir_axil_regs: AW and W both held without a strobe");

  a_awready_free :
  assert property (s_axil_awready |-> !slv_aw_full && !slv_wr_en && !s_axil_bvalid)
  else $error("fir_axil_regs: AWREADY with a write in flight");

  a_wready_free :
  assert property (s_axil_wready |-> !slv_w_full && !slv_wr_en && !s_axil_bvalid)
  else $error("fir_axil_regs: WREADY with a write in flight");

  a_rd_strobe_free :
  assert property (slv_rd_en |-> !s_axil_rvalid)
  else $error("fir_axil_regs: read strobe with a read response pending");

  a_ar_not_held :
  assert property (!slv_ar_full)
  else $error("fir_axil_regs: read address held with one read in flight");

  a_arready_free :
  assert property (s_axil_arready |-> !slv_rd_en && !s_axil_rvalid)
  else $error("fir_axil_regs: ARREADY with a read in flight");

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

  c_aw_held :
  cover property (slv_aw_full);

  c_w_held :
  cover property (slv_w_full);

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
    .s_axil_awready   (s_axil_awready),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arready   (s_axil_arready),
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
    .regs_rd_err      (regs_rd_err),
    .regs_locked      (regs_locked),
    .regs_wr_ok       (regs_wr_ok),
    .slv_aw_full      (u_slave.slv_aw_full),
    .slv_w_full       (u_slave.slv_w_full),
    .slv_ar_full      (u_slave.slv_ar_full)
);

`default_nettype wire
