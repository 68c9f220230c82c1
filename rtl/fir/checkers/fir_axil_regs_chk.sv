// Checker of fir_axil_regs: AXI4-Lite protocol, a reference model of the shadow registers built
// from the accepted writes and their responses, response codes, read data, the shadow lock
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
    cc_busy,
    cc_rejected,
    regs_commit_start,
    regs_shadow_taps,
    regs_shadow_qout
);

  `include "fir_params.vh"
  `include "fir_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [FIR_AXIL_AW-1:0] s_axil_awaddr;
  input logic [2:0] s_axil_awprot;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [FIR_AXIL_DW-1:0] s_axil_wdata;
  input logic [FIR_AXIL_DW/8-1:0] s_axil_wstrb;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [FIR_AXIL_AW-1:0] s_axil_araddr;
  input logic [2:0] s_axil_arprot;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic [FIR_AXIL_DW-1:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic cc_busy;
  input logic cc_rejected;
  input logic regs_commit_start;
  input logic [N*BCOEFF-1:0] regs_shadow_taps;
  input logic [FIR_QW-1:0] regs_shadow_qout;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int WORD_W = FIR_AXIL_AW - 2;
  localparam int STRB_W = FIR_AXIL_DW / 8;
  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(FIR_REG_STATUS >> 2);
  localparam logic [WORD_W-1:0] WORD_COMMIT = WORD_W'(FIR_REG_COMMIT >> 2);
  localparam logic [WORD_W-1:0] WORD_QOUT = WORD_W'(FIR_REG_QOUT >> 2);
  localparam logic [WORD_W-1:0] WORD_COEFF = WORD_W'(FIR_REG_COEFF_BASE >> 2);
  localparam logic [FIR_QW-1:0] CHK_QOUT_RST = FIR_QW'(FIR_QOUT_RST);
  localparam logic [FIR_QW-1:0] CHK_QOUT_MAX = FIR_QW'(BACC - 1);
  localparam logic [WORD_W-1:0] CHK_N_WORDS = WORD_W'(N);

  // ---------------------------------------------------------------------------
  // Protocol rules of the port.
  // ---------------------------------------------------------------------------
  dsp_axil_chk #(
      .ADDR_W(FIR_AXIL_AW),
      .DATA_W(FIR_AXIL_DW)
  ) u_axil_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr (s_axil_awaddr),
      .awprot (s_axil_awprot),
      .wvalid (s_axil_wvalid),
      .wready (s_axil_wready),
      .wdata  (s_axil_wdata),
      .wstrb  (s_axil_wstrb),
      .bvalid (s_axil_bvalid),
      .bready (s_axil_bready),
      .bresp  (s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr (s_axil_araddr),
      .arprot (s_axil_arprot),
      .rvalid (s_axil_rvalid),
      .rready (s_axil_rready),
      .rdata  (s_axil_rdata),
      .rresp  (s_axil_rresp)
  );

  wire aw_hs = s_axil_awvalid && s_axil_awready;
  wire w_hs = s_axil_wvalid && s_axil_wready;
  wire b_hs = s_axil_bvalid && s_axil_bready;
  wire ar_hs = s_axil_arvalid && s_axil_arready;
  wire busy = cc_busy || regs_commit_start;

  // ---------------------------------------------------------------------------
  // Write tracking: AW and W halves of the next write, the edge both are accepted (wr_acc),
  // and the open write from there until its response completes.
  // ---------------------------------------------------------------------------
  logic chk_aw_half;
  logic chk_w_half;
  logic chk_wr_open;
  logic [WORD_W-1:0] chk_aw_word;
  logic [FIR_AXIL_DW-1:0] chk_wdata;
  logic [STRB_W-1:0] chk_wstrb;

  wire wr_acc = (aw_hs || chk_aw_half) && (w_hs || chk_w_half);
  wire [WORD_W-1:0] cur_word = aw_hs ? s_axil_awaddr[FIR_AXIL_AW-1:2] : chk_aw_word;
  wire [FIR_AXIL_DW-1:0] cur_data = w_hs ? s_axil_wdata : chk_wdata;
  wire [STRB_W-1:0] cur_strb = w_hs ? s_axil_wstrb : chk_wstrb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_aw_half <= 1'b0;
      chk_w_half  <= 1'b0;
      chk_wr_open <= 1'b0;
    end else begin
      chk_aw_half <= !wr_acc && (chk_aw_half || aw_hs);
      chk_w_half  <= !wr_acc && (chk_w_half || w_hs);
      chk_wr_open <= wr_acc || (chk_wr_open && !b_hs);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_hs) begin
      chk_aw_word <= s_axil_awaddr[FIR_AXIL_AW-1:2];
    end
    if (w_hs) begin
      chk_wdata <= s_axil_wdata;
      chk_wstrb <= s_axil_wstrb;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference shadow registers and the decode of the write being accepted.
  // ---------------------------------------------------------------------------
  logic [N*BCOEFF-1:0] mdl_taps;
  logic [  FIR_QW-1:0] mdl_qout;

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

  // The write whose response is pending, latched when both halves are accepted. It is decoded
  // against the reference registers as they are when the response is due, so that a write
  // accepted on the edge that completes the previous one sees that one's effect.
  logic [WORD_W-1:0] chk_wr_word;
  logic [FIR_AXIL_DW-1:0] chk_wr_data;
  logic [STRB_W-1:0] chk_wr_strb;

  always_ff @(posedge clk) begin
    if (wr_acc) begin
      chk_wr_word <= cur_word;
      chk_wr_data <= cur_data;
      chk_wr_strb <= cur_strb;
    end
  end

  wire [WORD_W-1:0] wr_word = chk_wr_word;
  wire chk_is_commit = wr_word == WORD_COMMIT;
  wire chk_is_qout = wr_word == WORD_QOUT;
  wire [WORD_W-1:0] wr_coeff_word = wr_word - WORD_COEFF;
  wire chk_is_coeff = wr_word >= WORD_COEFF && wr_coeff_word < CHK_N_WORDS;
  wire [31:0] chk_tap_idx = chk_is_coeff ? 32'(wr_coeff_word) : 32'd0;
  wire [BCOEFF-1:0] chk_new_tap = merged_tap(mdl_taps, int'(chk_tap_idx), chk_wr_data, chk_wr_strb);
  wire [FIR_QW-1:0] chk_new_qout = merged_qout(mdl_qout, chk_wr_data, chk_wr_strb);
  wire chk_static_err = !(chk_is_commit || chk_is_qout || chk_is_coeff) ||
      (chk_is_qout && chk_new_qout > CHK_QOUT_MAX);
  wire chk_strb_zero = chk_wr_strb == '0;
  wire chk_start_bit = chk_wr_strb[0] && chk_wr_data[FIR_COMMIT_START];

  // A write that started a commit, seen at its response: until the start pulse reaches BUSY
  // the shadow stays locked, so a write accepted in that very cycle is locked out as well.
  wire b_commit_ok = b_hs && chk_is_commit && chk_start_bit && s_axil_bresp == FIR_RESP_OKAY;
  wire lock = busy || b_commit_ok;

  // Lock seen at every / at any edge from the acceptance of the write until its response is
  // raised: the unit takes its decision at one of these edges.
  logic chk_lock_all;
  logic chk_lock_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lock_all <= 1'b0;
      chk_lock_any <= 1'b0;
    end else if (wr_acc) begin
      chk_lock_all <= lock;
      chk_lock_any <= lock;
    end else if (chk_wr_open && !s_axil_bvalid) begin
      chk_lock_all <= chk_lock_all && lock;
      chk_lock_any <= chk_lock_any || lock;
    end
  end

  wire wr_applies = b_hs && s_axil_bresp == FIR_RESP_OKAY && !chk_strb_zero;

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

  // ---------------------------------------------------------------------------
  // Write responses and the shadow registers.
  // ---------------------------------------------------------------------------
  a_bresp_static_err :
  assert property (s_axil_bvalid && !chk_strb_zero && chk_static_err |-> s_axil_bresp == FIR_RESP_SLVERR)
  else $error("fir_axil_regs: OKAY for a write to STATUS, an unmapped offset or QOUT > BACC-1");

  a_bresp_locked :
  assert property (s_axil_bvalid && !chk_strb_zero && chk_lock_all |-> s_axil_bresp == FIR_RESP_SLVERR)
  else $error("fir_axil_regs: OKAY for a write to COEFF, QOUT or COMMIT while BUSY");

  a_bresp_okay :
  assert property (s_axil_bvalid && !chk_strb_zero && !chk_static_err && !chk_lock_any
      |-> s_axil_bresp == FIR_RESP_OKAY)
  else $error("fir_axil_regs: SLVERR for a legal write while not BUSY");

  a_shadow_model :
  assert property (!chk_wr_open |-> regs_shadow_taps == mdl_taps && regs_shadow_qout == mdl_qout)
  else $error("fir_axil_regs: shadow taps or Qout differ from the accepted writes");

  a_shadow_by_write :
  assert property (!(chk_wr_open || wr_acc) |=> $stable(
      regs_shadow_taps
  ) && $stable(
      regs_shadow_qout
  ))
  else $error("fir_axil_regs: shadow changed without an accepted write");

  a_shadow_locked :
  assert property (lock |=> $stable(regs_shadow_taps) && $stable(regs_shadow_qout))
  else $error("fir_axil_regs: shadow changed while BUSY");

  // Timing of the register file: a write executes and raises BVALID on the edge after AW and
  // W are both held; the AR handshake edge registers the address and the next edge raises
  // RVALID with the data; a new request is taken only on the cycle after the previous response
  // handshake.
  a_b_timing :
  assert property (wr_acc |=> !s_axil_bvalid ##1 s_axil_bvalid)
  else $error("fir_axil_regs: BVALID not raised on the edge after AW and W are both held");

  a_r_timing :
  assert property (ar_hs |=> !s_axil_rvalid ##1 s_axil_rvalid)
  else $error("fir_axil_regs: RVALID not raised on the edge after the AR handshake");

  a_w_after_b :
  assert property (aw_hs || w_hs |-> !chk_wr_open)
  else $error("fir_axil_regs: AW or W taken before the cycle after the previous B handshake");

  a_commit_with_bvalid :
  assert property (regs_commit_start |-> s_axil_bvalid && !$past(
      s_axil_bvalid
  ) && chk_is_commit && chk_start_bit)
  else $error("fir_axil_regs: commit start not on the edge that executes a COMMIT.START write");

  // ---------------------------------------------------------------------------
  // Commit start: a one-cycle pulse per commit write answered OKAY, never while busy. The
  // pulse may come before the response or on the edge after it (chk_commit_bal counts
  // responded commits minus pulses).
  // ---------------------------------------------------------------------------
  logic [2:0] chk_commit_bal;
  logic chk_b_commit_ok_d;
  logic chk_busy_d;
  logic chk_busy_fell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_commit_bal    <= 3'd0;
      chk_b_commit_ok_d <= 1'b0;
      chk_busy_d        <= 1'b0;
      chk_busy_fell     <= 1'b0;
    end else begin
      chk_commit_bal    <= chk_commit_bal + {2'b00, b_commit_ok} - {2'b00, regs_commit_start};
      chk_b_commit_ok_d <= b_commit_ok;
      chk_busy_d        <= busy;
      chk_busy_fell     <= !regs_commit_start && (chk_busy_fell || (chk_busy_d && !busy));
    end
  end

  wire commit_write_open = chk_wr_open && chk_is_commit && chk_start_bit;

  a_commit_pulse :
  assert property (regs_commit_start |=> !regs_commit_start)
  else $error("fir_axil_regs: commit start longer than one cycle");

  a_commit_not_busy :
  assert property (regs_commit_start |-> !cc_busy)
  else $error("fir_axil_regs: commit start while BUSY");

  a_commit_from_write :
  assert property (regs_commit_start |-> (commit_write_open && chk_commit_bal == 3'd0) ||
          chk_commit_bal == 3'd1)
  else $error("fir_axil_regs: commit start without a COMMIT.START write");

  a_commit_balance :
  assert property (chk_commit_bal == 3'd0 || chk_commit_bal == 3'd1 ||
          (chk_commit_bal == 3'b111 && commit_write_open))
  else $error("fir_axil_regs: commit starts and OKAY COMMIT.START responses do not pair up");

  a_commit_by_resp :
  assert property (chk_commit_bal == 3'd1 |-> regs_commit_start)
  else $error("fir_axil_regs: no commit start by the edge after the COMMIT response");

  a_busy_after_commit :
  assert property (chk_b_commit_ok_d |-> busy || chk_busy_d || chk_busy_fell)
  else $error("fir_axil_regs: BUSY not set in the cycle after the COMMIT response");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> !regs_commit_start && !s_axil_bvalid && !s_axil_rvalid)
  else $error("fir_axil_regs: not idle when reset releases");

  // ---------------------------------------------------------------------------
  // Reads: response code from the address, data from the reference registers. STATUS bits
  // and registers with a write in flight are checked only where the value is unambiguous.
  // ---------------------------------------------------------------------------
  logic chk_rd_open;
  logic [WORD_W-1:0] chk_rd_word;
  logic chk_rd_wr_overlap;
  logic chk_busy_all;
  logic chk_busy_any;
  logic chk_rej_all;
  logic chk_rej_any;

  wire rd_collect = chk_rd_open && !s_axil_rvalid;
  wire wr_active = chk_wr_open || wr_acc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_rd_open <= 1'b0;
    end else begin
      chk_rd_open <= ar_hs || (chk_rd_open && !(s_axil_rvalid && s_axil_rready));
    end
  end

  always_ff @(posedge clk) begin
    if (ar_hs) begin
      chk_rd_word       <= s_axil_araddr[FIR_AXIL_AW-1:2];
      chk_rd_wr_overlap <= wr_active;
      chk_busy_all      <= busy;
      chk_busy_any      <= busy;
      chk_rej_all       <= cc_rejected;
      chk_rej_any       <= cc_rejected;
    end else if (rd_collect) begin
      chk_rd_wr_overlap <= chk_rd_wr_overlap || wr_active;
      chk_busy_all      <= chk_busy_all && busy;
      chk_busy_any      <= chk_busy_any || busy;
      chk_rej_all       <= chk_rej_all && cc_rejected;
      chk_rej_any       <= chk_rej_any || cc_rejected;
    end
  end

  a_ar_after_r :
  assert property (ar_hs |-> !chk_rd_open)
  else $error("fir_axil_regs: AR taken before the cycle after the previous R handshake");

  wire [WORD_W-1:0] rd_word = chk_rd_word;
  wire rd_is_status = rd_word == WORD_STATUS;
  wire rd_is_commit = rd_word == WORD_COMMIT;
  wire rd_is_qout = rd_word == WORD_QOUT;
  wire [WORD_W-1:0] rd_coeff_word = rd_word - WORD_COEFF;
  wire rd_is_coeff = rd_word >= WORD_COEFF && rd_coeff_word < CHK_N_WORDS;
  wire rd_mapped = rd_is_status || rd_is_commit || rd_is_qout || rd_is_coeff;
  wire [FIR_AXIL_DW-1:0] rd_expect_reg = rd_is_qout ? FIR_AXIL_DW'(mdl_qout) :
      rd_is_coeff ? tap_image(
      mdl_taps, int'(rd_coeff_word)
  ) : '0;

  a_rresp :
  assert property (s_axil_rvalid |-> s_axil_rresp == (rd_mapped ? FIR_RESP_OKAY : FIR_RESP_SLVERR))
  else $error("fir_axil_regs: RRESP wrong (SLVERR exactly for unmapped offsets)");

  a_rdata_reg :
  assert property (s_axil_rvalid && !rd_is_status && !chk_rd_wr_overlap |-> s_axil_rdata == rd_expect_reg)
  else $error("fir_axil_regs: read data differs from the shadow register (or is not 0)");

  a_rdata_status_unused :
  assert property (s_axil_rvalid && rd_is_status |-> s_axil_rdata[FIR_AXIL_DW-1:2] == '0)
  else $error("fir_axil_regs: STATUS unused bits not 0");

  a_rdata_status_busy :
  assert property (s_axil_rvalid && rd_is_status && (chk_busy_all || !chk_busy_any)
      |-> s_axil_rdata[FIR_STATUS_BUSY] == chk_busy_all)
  else $error("fir_axil_regs: STATUS.BUSY differs from cc_busy | commit start");

  a_rdata_status_rejected :
  assert property (s_axil_rvalid && rd_is_status && (chk_rej_all || !chk_rej_any)
      |-> s_axil_rdata[FIR_STATUS_REJECTED] == chk_rej_all)
  else $error("fir_axil_regs: STATUS.REJECTED differs from cc_rejected");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_write_coeff :
  cover property (wr_applies && chk_is_coeff);

  c_write_partial :
  cover property (wr_applies && chk_is_coeff && !chk_strb_zero && chk_wr_strb != '1);

  c_write_locked :
  cover property (b_hs && chk_lock_all && !chk_static_err);

  c_qout_range_err :
  cover property (b_hs && chk_is_qout && chk_static_err);

  c_commit :
  cover property (regs_commit_start);

  c_status_busy :
  cover property (s_axil_rvalid && rd_is_status && s_axil_rdata[FIR_STATUS_BUSY]);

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
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_awprot    (s_axil_awprot),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_arprot    (s_axil_arprot),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .cc_busy          (cc_busy),
    .cc_rejected      (cc_rejected),
    .regs_commit_start(regs_commit_start),
    .regs_shadow_taps (regs_shadow_taps),
    .regs_shadow_qout (regs_shadow_qout)
);

`default_nettype wire
