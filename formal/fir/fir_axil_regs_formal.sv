// Formal harness of fir_axil_regs: one write and one read outstanding, B only after AW and
// W and R only after AR, BVALID and RVALID (with their payloads) held until READY, legal
// response codes, the response timing, the commit start pulse and the shadow lock. The AXI
// master is free (no protocol rule is assumed); the commit check is free except that, as
// that unit guarantees, busy rises only on the cycle after a commit start. Each assertion
// mirrors one in dsp_axil_chk or fir_axil_regs_chk.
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
  localparam [WORD_W-1:0] WORD_COMMIT = FIR_REG_COMMIT >> 2;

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

  // Reset is asserted in the first cycle; afterwards it is free.
  reg f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  wire aw_hs = s_axil_awvalid && s_axil_awready;
  wire w_hs = s_axil_wvalid && s_axil_wready;
  wire b_hs = s_axil_bvalid && s_axil_bready;
  wire ar_hs = s_axil_arvalid && s_axil_arready;
  wire r_hs = s_axil_rvalid && s_axil_rready;
  wire busy = cc_busy || regs_commit_start;

  // ---------------------------------------------------------------------------
  // Outstanding requests per channel (as in dsp_axil_chk).
  // ---------------------------------------------------------------------------
  reg [1:0] f_aw_open;
  reg [1:0] f_w_open;
  reg [1:0] f_ar_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_aw_open <= 2'd0;
      f_w_open  <= 2'd0;
      f_ar_open <= 2'd0;
    end else begin
      f_aw_open <= f_aw_open + {1'b0, aw_hs} - {1'b0, b_hs};
      f_w_open  <= f_w_open + {1'b0, w_hs} - {1'b0, b_hs};
      f_ar_open <= f_ar_open + {1'b0, ar_hs} - {1'b0, r_hs};
    end
  end

  // ---------------------------------------------------------------------------
  // Write and read tracking (as in fir_axil_regs_chk): the halves of the next write, the
  // open write from the edge both are accepted until its response completes, and the write
  // being answered, for the lock seen at its B handshake.
  // ---------------------------------------------------------------------------
  reg f_aw_half;
  reg f_w_half;
  reg f_wr_open;
  reg f_rd_open;
  reg [WORD_W-1:0] f_aw_word;
  reg [31:0] f_wdata;
  reg [3:0] f_wstrb;
  reg [WORD_W-1:0] f_wr_word;
  reg [31:0] f_wr_data;
  reg [3:0] f_wr_strb;

  wire wr_acc = (aw_hs || f_aw_half) && (w_hs || f_w_half);
  wire [WORD_W-1:0] cur_word = aw_hs ? s_axil_awaddr[FIR_AXIL_AW-1:2] : f_aw_word;
  wire [31:0] cur_data = w_hs ? s_axil_wdata : f_wdata;
  wire [3:0] cur_strb = w_hs ? s_axil_wstrb : f_wstrb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_aw_half <= 1'b0;
      f_w_half  <= 1'b0;
      f_wr_open <= 1'b0;
      f_rd_open <= 1'b0;
    end else begin
      f_aw_half <= !wr_acc && (f_aw_half || aw_hs);
      f_w_half  <= !wr_acc && (f_w_half || w_hs);
      f_wr_open <= wr_acc || (f_wr_open && !b_hs);
      f_rd_open <= ar_hs || (f_rd_open && !r_hs);
    end
  end

  always @(posedge clk) begin
    if (aw_hs) begin
      f_aw_word <= s_axil_awaddr[FIR_AXIL_AW-1:2];
    end
    if (w_hs) begin
      f_wdata <= s_axil_wdata;
      f_wstrb <= s_axil_wstrb;
    end
    if (wr_acc) begin
      f_wr_word <= cur_word;
      f_wr_data <= cur_data;
      f_wr_strb <= cur_strb;
    end
  end

  wire f_is_commit = (f_wr_word == WORD_COMMIT);
  wire f_start_bit = f_wr_strb[0] && f_wr_data[FIR_COMMIT_START];
  wire b_commit_ok = b_hs && f_is_commit && f_start_bit && (s_axil_bresp == FIR_RESP_OKAY);
  wire lock = busy || b_commit_ok;

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past (two cycles deep for the response timing).
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg f_prev2_rst_n = 1'b0;
  reg f_prev_b_wait;
  reg f_prev_r_wait;
  reg [1:0] f_prev_bresp;
  reg [1:0] f_prev_rresp;
  reg [31:0] f_prev_rdata;
  reg f_prev_lock;
  reg [N*BCOEFF-1:0] f_prev_taps;
  reg [FIR_QW-1:0] f_prev_qout;
  reg f_prev_start;
  reg f_prev_busy;
  reg f_prev_wr_acc;
  reg f_prev2_wr_acc;
  reg f_prev_ar_hs;
  reg f_prev2_ar_hs;

  always @(posedge clk) begin
    f_prev_rst_n   <= rst_n;
    f_prev2_rst_n  <= f_prev_rst_n;
    f_prev_b_wait  <= s_axil_bvalid && !s_axil_bready;
    f_prev_r_wait  <= s_axil_rvalid && !s_axil_rready;
    f_prev_bresp   <= s_axil_bresp;
    f_prev_rresp   <= s_axil_rresp;
    f_prev_rdata   <= s_axil_rdata;
    f_prev_lock    <= lock;
    f_prev_taps    <= regs_shadow_taps;
    f_prev_qout    <= regs_shadow_qout;
    f_prev_start   <= regs_commit_start;
    f_prev_busy    <= cc_busy;
    f_prev_wr_acc  <= wr_acc;
    f_prev2_wr_acc <= f_prev_wr_acc;
    f_prev_ar_hs   <= ar_hs;
    f_prev2_ar_hs  <= f_prev_ar_hs;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_live3 = f_live2 && f_prev2_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;

  // Environment: the commit check raises busy only on the cycle after a commit start.
  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
    if (f_live2 && cc_busy && !f_prev_busy) begin
      assume (f_prev_start);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      f_b_after_aw_w : assert (!s_axil_bvalid || (f_aw_open != 2'd0 && f_w_open != 2'd0));
      f_r_after_ar : assert (!s_axil_rvalid || f_ar_open != 2'd0);
      f_one_aw : assert (!aw_hs || f_aw_open == 2'd0 || b_hs);
      f_one_w : assert (!w_hs || f_w_open == 2'd0 || b_hs);
      f_one_ar : assert (!ar_hs || f_ar_open == 2'd0 || r_hs);
      f_open_range : assert (f_aw_open <= 2'd1 && f_w_open <= 2'd1 && f_ar_open <= 2'd1);
      f_bresp_legal :
      assert (!s_axil_bvalid || s_axil_bresp == FIR_RESP_OKAY || s_axil_bresp == FIR_RESP_SLVERR);
      f_rresp_legal :
      assert (!s_axil_rvalid || s_axil_rresp == FIR_RESP_OKAY || s_axil_rresp == FIR_RESP_SLVERR);
      f_w_after_b : assert (!(aw_hs || w_hs) || !f_wr_open);
      f_ar_after_r : assert (!ar_hs || !f_rd_open);
      f_commit_not_busy : assert (!regs_commit_start || !cc_busy);
    end
    if (f_live2) begin
      if (f_prev_b_wait) begin
        f_b_valid_held : assert (s_axil_bvalid);
        f_b_stable : assert (s_axil_bresp == f_prev_bresp);
      end
      if (f_prev_r_wait) begin
        f_r_valid_held : assert (s_axil_rvalid);
        f_r_stable : assert (s_axil_rdata == f_prev_rdata && s_axil_rresp == f_prev_rresp);
      end
      if (f_prev_lock) begin
        f_shadow_locked :
        assert (regs_shadow_taps == f_prev_taps && regs_shadow_qout == f_prev_qout);
      end
      if (f_prev_start) begin
        f_commit_pulse : assert (!regs_commit_start);
      end
      if (f_prev_wr_acc) begin
        f_b_timing_low : assert (!s_axil_bvalid);
      end
      if (f_prev_ar_hs) begin
        f_r_timing_low : assert (!s_axil_rvalid);
      end
    end
    if (f_live3) begin
      if (f_prev2_wr_acc) begin
        f_b_timing_high : assert (s_axil_bvalid);
      end
      if (f_prev2_ar_hs) begin
        f_r_timing_high : assert (s_axil_rvalid);
      end
    end
    if (f_release) begin
      f_idle_at_release : assert (!regs_commit_start && !s_axil_bvalid && !s_axil_rvalid);
    end
  end

  // Reachability of the proved behaviour (cover task): a commit start, a write answered
  // SLVERR while locked, a held B and a held R.
  always @(*) begin
    if (f_live) begin
      c_commit : cover (regs_commit_start);
      c_locked_slverr : cover (b_hs && f_prev_lock && s_axil_bresp == FIR_RESP_SLVERR);
      c_b_wait : cover (s_axil_bvalid && !s_axil_bready);
      c_r_wait : cover (s_axil_rvalid && !s_axil_rready);
    end
  end

endmodule
