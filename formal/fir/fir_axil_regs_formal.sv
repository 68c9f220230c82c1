// Formal harness of fir_axil_regs, the FIR register map on the dsp_axil_slave register port
// (whose channel rules formal/common/dsp_axil_slave proves): the error answer of every write
// and read, a reference model of the shadow registers built from the write strobes, the read
// data, the shadow lock and the commit start pulse. The AXI master is free (no protocol rule
// is assumed); the commit check is free except that, as that unit guarantees, busy rises only
// on the cycle after a commit start. Induction lemmas tie the shadow lock and the slave's
// holding, strobe and response registers to one another, so that the proof closes at the
// default N = 32 as well. Each assertion, lemmas included, mirrors one in fir_axil_regs_chk.
module fir_axil_regs_formal #(
    parameter N      = 4,   // taps
    parameter BIN    = 8,   // input sample width, signed
    parameter BCOEFF = 12,  // tap width, signed
    parameter BACC   = 24,  // accumulator width
    parameter BOUT   = 12,  // output sample width, signed
    parameter L      = 4    // MAC lanes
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
    input wire        cc_busy,
    input wire        cc_rejected
);

  `include "fir_params.vh"
  `include "fir_regs.vh"

  localparam WORD_W = FIR_AXIL_AW - 2;
  localparam [WORD_W-1:0] WORD_STATUS = FIR_REG_STATUS >> 2;
  localparam [WORD_W-1:0] WORD_COMMIT = FIR_REG_COMMIT >> 2;
  localparam [WORD_W-1:0] WORD_QOUT = FIR_REG_QOUT >> 2;
  localparam [WORD_W-1:0] WORD_COEFF = FIR_REG_COEFF_BASE >> 2;
  localparam [WORD_W-1:0] N_WORDS = N;
  localparam [FIR_QW-1:0] QOUT_RST = FIR_QOUT_RST;
  localparam [FIR_QW-1:0] QOUT_MAX = BACC - 1;

  wire                s_axil_awready;
  wire                s_axil_wready;
  wire                s_axil_bvalid;
  wire [         1:0] s_axil_bresp;
  wire                s_axil_arready;
  wire                s_axil_rvalid;
  wire [        31:0] s_axil_rdata;
  wire [         1:0] s_axil_rresp;
  wire                regs_commit_start;
  wire [N*BCOEFF-1:0] regs_shadow_taps;
  wire [  FIR_QW-1:0] regs_shadow_qout;

  fir_axil_regs #(
      .N     (N),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) dut (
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

  // The register port between the slave and the map, by hierarchical reference.
  wire              wr_en = dut.slv_wr_en;
  wire [WORD_W-1:0] wr_word = dut.slv_wr_word;
  wire [      31:0] wr_data = dut.slv_wr_data;
  wire [       3:0] wr_strb = dut.slv_wr_strb;
  wire              wr_err = dut.regs_wr_err;
  wire              rd_en = dut.slv_rd_en;
  wire [WORD_W-1:0] rd_word = dut.slv_rd_word;
  wire [      31:0] rd_data = dut.regs_rd_data;
  wire              rd_err = dut.regs_rd_err;

  // The lock and the slave's channel state (holding registers, strobes, responses and
  // readies), for the induction lemmas.
  wire              locked = dut.regs_locked;
  wire              wr_ok = dut.regs_wr_ok;
  wire              aw_full = dut.u_slave.slv_aw_full;
  wire              w_full = dut.u_slave.slv_w_full;
  wire              ar_full = dut.u_slave.slv_ar_full;

  // Reset is asserted in the first cycle; afterwards it is free.
  reg               f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  wire busy = cc_busy || regs_commit_start;

  // ---------------------------------------------------------------------------
  // Reference shadow registers (as in fir_axil_regs_chk).
  // ---------------------------------------------------------------------------
  reg [N*BCOEFF-1:0] f_taps;
  reg [FIR_QW-1:0] f_qout;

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

  wire is_commit = wr_word == WORD_COMMIT;
  wire is_qout = wr_word == WORD_QOUT;
  wire [WORD_W-1:0] wr_coeff_word = wr_word - WORD_COEFF;
  wire is_coeff = wr_word >= WORD_COEFF && wr_coeff_word < N_WORDS;
  wire [FIR_AW-1:0] tap_idx = wr_coeff_word[FIR_AW-1:0];
  reg [BCOEFF-1:0] old_tap;
  reg [BCOEFF-1:0] rd_tap;

  // Read decode and the expected answer.
  wire rd_is_status = rd_word == WORD_STATUS;
  wire rd_is_commit = rd_word == WORD_COMMIT;
  wire rd_is_qout = rd_word == WORD_QOUT;
  wire [WORD_W-1:0] rd_coeff_word = rd_word - WORD_COEFF;
  wire rd_is_coeff = rd_word >= WORD_COEFF && rd_coeff_word < N_WORDS;
  wire rd_mapped = rd_is_status || rd_is_commit || rd_is_qout || rd_is_coeff;
  wire [FIR_AW-1:0] rd_tap_idx = rd_coeff_word[FIR_AW-1:0];
  wire [31:0] rd_status = ({31'd0, busy} << FIR_STATUS_BUSY) |
      ({31'd0, cc_rejected} << FIR_STATUS_REJECTED);
  wire [31:0] rd_expect = rd_is_status ? rd_status :
      rd_is_qout ? {{(32 - FIR_QW) {1'b0}}, f_qout} :
      rd_is_coeff ? {{(32 - BCOEFF) {rd_tap[BCOEFF-1]}}, rd_tap} : 32'd0;

  wire [31:0] old_tap_image = {{(32 - BCOEFF) {old_tap[BCOEFF-1]}}, old_tap};
  wire [31:0] new_tap_image = merge_bytes(old_tap_image, wr_data, wr_strb);
  wire [31:0] new_qout_image = merge_bytes({{(32 - FIR_QW) {1'b0}}, f_qout}, wr_data, wr_strb);
  wire [FIR_QW-1:0] new_qout = new_qout_image[FIR_QW-1:0];
  wire static_err = !(is_commit || is_qout || is_coeff) || (is_qout && new_qout > QOUT_MAX);
  wire exp_wr_err = static_err || busy;
  wire start_bit = wr_strb[0] && wr_data[FIR_COMMIT_START];
  wire wr_applies = wr_en && !exp_wr_err && wr_strb != 4'd0;
  wire wr_commit_ok = wr_en && !exp_wr_err && is_commit && start_bit;

  // Tap selection by constant indices (a variable part-select would leave undefined bits).
  integer f_sel_idx;
  integer f_wr_idx;

  always @(*) begin
    old_tap = {BCOEFF{1'b0}};
    rd_tap  = {BCOEFF{1'b0}};
    for (f_sel_idx = 0; f_sel_idx < N; f_sel_idx = f_sel_idx + 1) begin
      if (tap_idx == f_sel_idx) begin
        old_tap = f_taps[f_sel_idx*BCOEFF+:BCOEFF];
      end
      if (rd_tap_idx == f_sel_idx) begin
        rd_tap = f_taps[f_sel_idx*BCOEFF+:BCOEFF];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_taps <= {N * BCOEFF{1'b0}};
      f_qout <= QOUT_RST;
    end else if (wr_applies) begin
      for (f_wr_idx = 0; f_wr_idx < N; f_wr_idx = f_wr_idx + 1) begin
        if (is_coeff && tap_idx == f_wr_idx) begin
          f_taps[f_wr_idx*BCOEFF+:BCOEFF] <= new_tap_image[BCOEFF-1:0];
        end
      end
      if (is_qout) begin
        f_qout <= new_qout;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past.
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg f_prev_wr_en;
  reg f_prev_busy;
  reg [N*BCOEFF-1:0] f_prev_taps;
  reg [FIR_QW-1:0] f_prev_qout;
  reg f_prev_start;
  reg f_prev_cc_busy;
  reg f_prev_commit_ok;
  reg f_prev_bvalid;
  reg f_prev_locked_wr;

  always @(posedge clk) begin
    f_prev_rst_n     <= rst_n;
    f_prev_wr_en     <= wr_en;
    f_prev_busy      <= busy;
    f_prev_taps      <= regs_shadow_taps;
    f_prev_qout      <= regs_shadow_qout;
    f_prev_start     <= regs_commit_start;
    f_prev_cc_busy   <= cc_busy;
    f_prev_commit_ok <= wr_commit_ok;
    f_prev_bvalid    <= s_axil_bvalid;
    f_prev_locked_wr <= wr_en && busy && !static_err;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;

  // Environment: the commit check raises busy only on the cycle after a commit start.
  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
    if (f_live2 && cc_busy && !f_prev_cc_busy) begin
      assume (f_prev_start);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      f_wr_err_static : assert (!(wr_en && static_err) || wr_err);
      f_wr_err_locked : assert (!(wr_en && busy) || wr_err);
      f_wr_ok : assert (!(wr_en && !exp_wr_err) || !wr_err);
      f_shadow_model : assert (regs_shadow_taps == f_taps && regs_shadow_qout == f_qout);
      f_commit_not_busy : assert (!regs_commit_start || !cc_busy);
      f_rd_err : assert (!rd_en || rd_err == !rd_mapped);
      f_rd_data : assert (!rd_en || rd_data == rd_expect);
    end
    if (f_live2) begin
      if (!f_prev_wr_en) begin
        f_shadow_by_write :
        assert (regs_shadow_taps == f_prev_taps && regs_shadow_qout == f_prev_qout);
      end
      if (f_prev_busy) begin
        f_shadow_locked :
        assert (regs_shadow_taps == f_prev_taps && regs_shadow_qout == f_prev_qout);
      end
      f_commit_start : assert (regs_commit_start == f_prev_commit_ok);
      if (f_prev_start) begin
        f_commit_pulse : assert (!regs_commit_start);
      end
      if (regs_commit_start) begin
        f_commit_with_bvalid : assert (s_axil_bvalid && !f_prev_bvalid);
      end
    end
    if (f_release) begin
      f_idle_at_release : assert (!regs_commit_start && !s_axil_bvalid && !s_axil_rvalid);
    end
  end

  // ---------------------------------------------------------------------------
  // Induction lemmas (state invariants). The lock is BUSY and admits no write; a commit start
  // stands with its own OKAY response; with one write and one read in flight (the unit's
  // OUTSTANDING = 1) a write held, strobed or answered excludes the others, a read is strobed
  // on the edge it is accepted (never held), and a ready is high only with nothing in flight.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      f_lock_state : assert (locked == busy);
      f_lock_no_write : assert (!(locked && wr_ok));
      f_start_response :
      assert (!regs_commit_start || (s_axil_bvalid && s_axil_bresp == FIR_RESP_OKAY && !wr_en));
      f_wr_strobe_free : assert (!wr_en || (!s_axil_bvalid && !aw_full && !w_full));
      f_b_free : assert (!s_axil_bvalid || (!aw_full && !w_full));
      f_hold_one : assert (!(aw_full && w_full));
      f_awready_free : assert (!s_axil_awready || (!aw_full && !wr_en && !s_axil_bvalid));
      f_wready_free : assert (!s_axil_wready || (!w_full && !wr_en && !s_axil_bvalid));
      f_rd_strobe_free : assert (!rd_en || !s_axil_rvalid);
      f_ar_not_held : assert (!ar_full);
      f_arready_free : assert (!s_axil_arready || (!rd_en && !s_axil_rvalid));
    end
  end

  // Reachability of the proved behaviour (cover task): a commit start, a locked write answered
  // SLVERR on the bus, a coefficient written, a QOUT range error, STATUS read while busy, and
  // the write holding registers in use (AW held for W, W held for AW).
  always @(*) begin
    if (f_live) begin
      c_commit : cover (regs_commit_start);
      c_locked_slverr :
      cover (f_live2 && f_prev_locked_wr && s_axil_bvalid && s_axil_bresp == FIR_RESP_SLVERR);
      c_write_coeff : cover (wr_applies && is_coeff);
      c_qout_range_err : cover (wr_en && is_qout && static_err);
      c_status_busy : cover (rd_en && rd_is_status && busy);
      c_aw_held : cover (aw_full);
      c_w_held : cover (w_full);
    end
  end

endmodule
