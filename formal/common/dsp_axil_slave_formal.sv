// Formal harness of dsp_axil_slave: the AXI4-Lite rules of its port, one response per request,
// and the register port against reference queues of the accepted requests (one strobe per
// request, in order, with its payload, on the first edge it is complete and its response slot
// free; the response from the strobe cycle's answer; the readies from the holding registers).
// The AXI master and the register file's answers are free. Each assertion mirrors one in
// dsp_axil_chk or dsp_axil_slave_chk.
module dsp_axil_slave_formal #(
    parameter ADDR_W      = 12,  // byte address width
    parameter OUTSTANDING = 2    // writes (and reads) in flight at most
) (
    input wire              clk,
    input wire              rst_n,
    input wire              s_axil_awvalid,
    input wire [ADDR_W-1:0] s_axil_awaddr,
    input wire [       2:0] s_axil_awprot,
    input wire              s_axil_wvalid,
    input wire [      31:0] s_axil_wdata,
    input wire [       3:0] s_axil_wstrb,
    input wire              s_axil_bready,
    input wire              s_axil_arvalid,
    input wire [ADDR_W-1:0] s_axil_araddr,
    input wire [       2:0] s_axil_arprot,
    input wire              s_axil_rready,
    input wire              reg_wr_err,
    input wire [      31:0] reg_rd_data,
    input wire              reg_rd_err
);

  localparam WORD_W = ADDR_W - 2;
  localparam WDATA_W = 32 + 4;  // WDATA and WSTRB
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [2:0] OPEN_MAX = OUTSTANDING;
  localparam [0:0] HOLD_BEHIND = (OUTSTANDING > 1) ? 1'b1 : 1'b0;

  wire              s_axil_awready;
  wire              s_axil_wready;
  wire              s_axil_bvalid;
  wire [       1:0] s_axil_bresp;
  wire              s_axil_arready;
  wire              s_axil_rvalid;
  wire [      31:0] s_axil_rdata;
  wire [       1:0] s_axil_rresp;
  wire              reg_wr_en;
  wire [WORD_W-1:0] reg_wr_addr;
  wire [      31:0] reg_wr_data;
  wire [       3:0] reg_wr_strb;
  wire              reg_rd_en;
  wire [WORD_W-1:0] reg_rd_addr;

  dsp_axil_slave #(
      .ADDR_W     (ADDR_W),
      .OUTSTANDING(OUTSTANDING)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .reg_wr_en     (reg_wr_en),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_strb   (reg_wr_strb),
      .reg_wr_err    (reg_wr_err),
      .reg_rd_en     (reg_rd_en),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (reg_rd_data),
      .reg_rd_err    (reg_rd_err)
  );

  // Reset is asserted in the first cycle; afterwards it is free.
  reg f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
  end

  wire aw_hs = s_axil_awvalid && s_axil_awready;
  wire w_hs = s_axil_wvalid && s_axil_wready;
  wire b_hs = s_axil_bvalid && s_axil_bready;
  wire ar_hs = s_axil_arvalid && s_axil_arready;
  wire r_hs = s_axil_rvalid && s_axil_rready;

  // ---------------------------------------------------------------------------
  // Requests in flight per channel (as in dsp_axil_chk).
  // ---------------------------------------------------------------------------
  reg [2:0] f_aw_open;
  reg [2:0] f_w_open;
  reg [2:0] f_ar_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_aw_open <= 3'd0;
      f_w_open  <= 3'd0;
      f_ar_open <= 3'd0;
    end else begin
      f_aw_open <= f_aw_open + {2'b00, aw_hs} - {2'b00, b_hs};
      f_w_open  <= f_w_open + {2'b00, w_hs} - {2'b00, b_hs};
      f_ar_open <= f_ar_open + {2'b00, ar_hs} - {2'b00, r_hs};
    end
  end

  // ---------------------------------------------------------------------------
  // Reference queues of the accepted, not yet strobed requests (as in dsp_axil_slave_chk).
  // ---------------------------------------------------------------------------
  wire [        1:0] f_aw_cnt;
  wire [ WORD_W-1:0] f_aw_head;
  wire [ WORD_W-1:0] f_aw_second;
  wire [        1:0] f_w_cnt;
  wire [WDATA_W-1:0] f_w_head;
  wire [WDATA_W-1:0] f_w_second;
  wire [        1:0] f_ar_cnt;
  wire [ WORD_W-1:0] f_ar_head;
  wire [ WORD_W-1:0] f_ar_second;

  dsp_skid_ref #(
      .WIDTH(WORD_W)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (aw_hs),
      .pop       (reg_wr_en),
      .in_data   (s_axil_awaddr[ADDR_W-1:2]),
      .ref_count (f_aw_cnt),
      .ref_entry0(f_aw_head),
      .ref_entry1(f_aw_second)
  );

  dsp_skid_ref #(
      .WIDTH(WDATA_W)
  ) u_w_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (w_hs),
      .pop       (reg_wr_en),
      .in_data   ({s_axil_wstrb, s_axil_wdata}),
      .ref_count (f_w_cnt),
      .ref_entry0(f_w_head),
      .ref_entry1(f_w_second)
  );

  dsp_skid_ref #(
      .WIDTH(WORD_W)
  ) u_ar_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ar_hs),
      .pop       (reg_rd_en),
      .in_data   (s_axil_araddr[ADDR_W-1:2]),
      .ref_count (f_ar_cnt),
      .ref_entry0(f_ar_head),
      .ref_entry1(f_ar_second)
  );

  wire [1:0] aw_held = f_aw_cnt - {1'b0, reg_wr_en};
  wire [1:0] w_held = f_w_cnt - {1'b0, reg_wr_en};
  wire [1:0] ar_held = f_ar_cnt - {1'b0, reg_rd_en};

  wire wr_due = (f_aw_cnt != 2'd0 || aw_hs) && (f_w_cnt != 2'd0 || w_hs) && !reg_wr_en &&
      !(s_axil_bvalid && !s_axil_bready);
  wire rd_due = (f_ar_cnt != 2'd0 || ar_hs) && !reg_rd_en && !(s_axil_rvalid && !s_axil_rready);
  wire wr_busy = reg_wr_en || s_axil_bvalid;
  wire rd_busy = reg_rd_en || s_axil_rvalid;

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past.
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg f_prev_b_wait;
  reg f_prev_r_wait;
  reg [1:0] f_prev_bresp;
  reg [1:0] f_prev_rresp;
  reg [31:0] f_prev_rdata;
  reg f_prev_wr_en;
  reg f_prev_rd_en;
  reg f_prev_wr_err;
  reg f_prev_rd_err;
  reg [31:0] f_prev_rd_data;
  reg f_prev_wr_due;
  reg f_prev_rd_due;
  reg f_prev2_wr_en;
  reg f_prev2_rd_en;
  reg f_prev3_wr_en;
  reg f_prev3_rd_en;

  always @(posedge clk) begin
    f_prev_rst_n   <= rst_n;
    f_prev_b_wait  <= s_axil_bvalid && !s_axil_bready;
    f_prev_r_wait  <= s_axil_rvalid && !s_axil_rready;
    f_prev_bresp   <= s_axil_bresp;
    f_prev_rresp   <= s_axil_rresp;
    f_prev_rdata   <= s_axil_rdata;
    f_prev_wr_en   <= reg_wr_en;
    f_prev_rd_en   <= reg_rd_en;
    f_prev_wr_err  <= reg_wr_err;
    f_prev_rd_err  <= reg_rd_err;
    f_prev_rd_data <= reg_rd_data;
    f_prev_wr_due  <= wr_due;
    f_prev_rd_due  <= rd_due;
    f_prev2_wr_en  <= f_prev_wr_en;
    f_prev2_rd_en  <= f_prev_rd_en;
    f_prev3_wr_en  <= f_prev2_wr_en;
    f_prev3_rd_en  <= f_prev2_rd_en;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      // dsp_axil_chk
      f_b_after_aw_w : assert (!s_axil_bvalid || (f_aw_open != 3'd0 && f_w_open != 3'd0));
      f_r_after_ar : assert (!s_axil_rvalid || f_ar_open != 3'd0);
      f_aw_limit : assert (!aw_hs || f_aw_open < OPEN_MAX || b_hs);
      f_w_limit : assert (!w_hs || f_w_open < OPEN_MAX || b_hs);
      f_ar_limit : assert (!ar_hs || f_ar_open < OPEN_MAX || r_hs);
      f_open_range :
      assert (f_aw_open <= OPEN_MAX && f_w_open <= OPEN_MAX && f_ar_open <= OPEN_MAX);
      f_bresp_legal :
      assert (!s_axil_bvalid || s_axil_bresp == RESP_OKAY || s_axil_bresp == RESP_SLVERR);
      f_rresp_legal :
      assert (!s_axil_rvalid || s_axil_rresp == RESP_OKAY || s_axil_rresp == RESP_SLVERR);
      // dsp_axil_slave_chk
      f_wr_held_max :
      assert (aw_held <= 2'd1 && w_held <= 2'd1 && f_aw_cnt <= 2'd2 && f_w_cnt <= 2'd2);
      f_wr_strobe_request : assert (!reg_wr_en || (f_aw_cnt != 2'd0 && f_w_cnt != 2'd0));
      f_wr_strobe_payload :
      assert (!reg_wr_en || (reg_wr_addr == f_aw_head && {reg_wr_strb, reg_wr_data} == f_w_head));
      f_wr_strobe_no_pending : assert (!reg_wr_en || !s_axil_bvalid);
      f_rd_held_max : assert (ar_held <= 2'd1 && f_ar_cnt <= 2'd2);
      f_rd_strobe_request : assert (!reg_rd_en || f_ar_cnt != 2'd0);
      f_rd_strobe_payload : assert (!reg_rd_en || reg_rd_addr == f_ar_head);
      f_rd_strobe_no_pending : assert (!reg_rd_en || !s_axil_rvalid);
    end
    if (f_live2) begin
      // dsp_axil_chk
      if (f_prev_b_wait) begin
        f_b_valid_held : assert (s_axil_bvalid);
        f_b_stable : assert (s_axil_bresp == f_prev_bresp);
      end
      if (f_prev_r_wait) begin
        f_r_valid_held : assert (s_axil_rvalid);
        f_r_stable : assert (s_axil_rdata == f_prev_rdata && s_axil_rresp == f_prev_rresp);
      end
      // dsp_axil_slave_chk
      f_wr_strobe_timing : assert (reg_wr_en == f_prev_wr_due);
      f_rd_strobe_timing : assert (reg_rd_en == f_prev_rd_due);
      f_bvalid : assert (s_axil_bvalid == (f_prev_wr_en || f_prev_b_wait));
      f_rvalid : assert (s_axil_rvalid == (f_prev_rd_en || f_prev_r_wait));
      if (f_prev_wr_en) begin
        f_wr_strobe_pulse : assert (!reg_wr_en);
        f_bresp : assert (s_axil_bresp == (f_prev_wr_err ? RESP_SLVERR : RESP_OKAY));
      end
      if (f_prev_rd_en) begin
        f_rd_strobe_pulse : assert (!reg_rd_en);
        f_rdata :
        assert (s_axil_rdata == f_prev_rd_data &&
                s_axil_rresp == (f_prev_rd_err ? RESP_SLVERR : RESP_OKAY));
      end
      f_awready : assert (s_axil_awready == (aw_held == 2'd0 && (HOLD_BEHIND || !wr_busy)));
      f_wready : assert (s_axil_wready == (w_held == 2'd0 && (HOLD_BEHIND || !wr_busy)));
      f_arready : assert (s_axil_arready == (ar_held == 2'd0 && (HOLD_BEHIND || !rd_busy)));
    end
    if (f_release) begin
      f_idle_at_release :
      assert (!reg_wr_en && !reg_rd_en && !s_axil_bvalid && !s_axil_rvalid &&
              !s_axil_awready && !s_axil_wready && !s_axil_arready);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the proved behaviour (cover tasks).
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      c_b_wait : cover (s_axil_bvalid && !s_axil_bready);
      c_r_wait : cover (s_axil_rvalid && !s_axil_rready);
      c_w_before_aw : cover (w_hs && !aw_hs && f_aw_open == f_w_open);
      c_aw_before_w : cover (aw_hs && !w_hs && f_aw_open == f_w_open);
      c_both_strobes : cover (reg_wr_en && reg_rd_en);
      c_wr_err : cover (reg_wr_en && reg_wr_err);
      c_rd_err : cover (reg_rd_en && reg_rd_err);
    end
  end

  generate
    if (OUTSTANDING > 1) begin : g_cover_behind
      always @(*) begin
        if (f_live) begin
          c_write_held : cover (aw_held == 2'd1 && w_held == 2'd1 && s_axil_bvalid);
          c_read_held : cover (ar_held == 2'd1 && s_axil_rvalid);
          c_write_every_two : cover (reg_wr_en && f_prev2_wr_en);
          c_read_every_two : cover (reg_rd_en && f_prev2_rd_en);
        end
      end
    end else begin : g_cover_one
      always @(*) begin
        if (f_live) begin
          c_write_every_three : cover (reg_wr_en && f_prev3_wr_en);
          c_read_every_three : cover (reg_rd_en && f_prev3_rd_en);
        end
      end
    end
  endgenerate

endmodule
