// Checker of dsp_axil_slave: the AXI4-Lite rules of its port (dsp_axil_chk), and the register
// port against reference queues of the accepted requests: one strobe per request, in order, with
// its address, data and strobes, at the first edge the request is complete and its response slot
// free; the response from the strobe cycle's answer; the readies from the holding registers.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module dsp_axil_slave_chk #(
    parameter int ADDR_W      = 12,
    parameter int OUTSTANDING = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_axil_awvalid,
    input logic              s_axil_awready,
    input logic [ADDR_W-1:0] s_axil_awaddr,
    input logic [       2:0] s_axil_awprot,
    input logic              s_axil_wvalid,
    input logic              s_axil_wready,
    input logic [      31:0] s_axil_wdata,
    input logic [       3:0] s_axil_wstrb,
    input logic              s_axil_bvalid,
    input logic              s_axil_bready,
    input logic [       1:0] s_axil_bresp,
    input logic              s_axil_arvalid,
    input logic              s_axil_arready,
    input logic [ADDR_W-1:0] s_axil_araddr,
    input logic [       2:0] s_axil_arprot,
    input logic              s_axil_rvalid,
    input logic              s_axil_rready,
    input logic [      31:0] s_axil_rdata,
    input logic [       1:0] s_axil_rresp,
    input logic              reg_wr_en,
    input logic [ADDR_W-3:0] reg_wr_addr,
    input logic [      31:0] reg_wr_data,
    input logic [       3:0] reg_wr_strb,
    input logic              reg_wr_err,
    input logic              reg_rd_en,
    input logic [ADDR_W-3:0] reg_rd_addr,
    input logic [      31:0] reg_rd_data,
    input logic              reg_rd_err
);

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int WORD_W = ADDR_W - 2;
  localparam int WDATA_W = 32 + 4;  // WDATA and WSTRB
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic HOLD_BEHIND = OUTSTANDING > 1;

  // ---------------------------------------------------------------------------
  // Protocol rules of the port.
  // ---------------------------------------------------------------------------
  dsp_axil_chk #(
      .ADDR_W     (ADDR_W),
      .DATA_W     (32),
      .OUTSTANDING(OUTSTANDING)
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

  wire                aw_hs = s_axil_awvalid && s_axil_awready;
  wire                w_hs = s_axil_wvalid && s_axil_wready;
  wire                ar_hs = s_axil_arvalid && s_axil_arready;

  // ---------------------------------------------------------------------------
  // Reference queues of the accepted, not yet strobed requests, oldest first. A strobe takes
  // the head at the end of its cycle.
  // ---------------------------------------------------------------------------
  logic [        1:0] chk_aw_cnt;
  logic [ WORD_W-1:0] chk_aw_head;
  logic [ WORD_W-1:0] unused_chk_aw_second;
  logic [        1:0] chk_w_cnt;
  logic [WDATA_W-1:0] chk_w_head;
  logic [WDATA_W-1:0] unused_chk_w_second;
  logic [        1:0] chk_ar_cnt;
  logic [ WORD_W-1:0] chk_ar_head;
  logic [ WORD_W-1:0] unused_chk_ar_second;

  dsp_skid_ref #(
      .WIDTH(WORD_W)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (aw_hs),
      .pop       (reg_wr_en),
      .in_data   (s_axil_awaddr[ADDR_W-1:2]),
      .ref_count (chk_aw_cnt),
      .ref_entry0(chk_aw_head),
      .ref_entry1(unused_chk_aw_second)
  );

  dsp_skid_ref #(
      .WIDTH(WDATA_W)
  ) u_w_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (w_hs),
      .pop       (reg_wr_en),
      .in_data   ({s_axil_wstrb, s_axil_wdata}),
      .ref_count (chk_w_cnt),
      .ref_entry0(chk_w_head),
      .ref_entry1(unused_chk_w_second)
  );

  dsp_skid_ref #(
      .WIDTH(WORD_W)
  ) u_ar_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ar_hs),
      .pop       (reg_rd_en),
      .in_data   (s_axil_araddr[ADDR_W-1:2]),
      .ref_count (chk_ar_cnt),
      .ref_entry0(chk_ar_head),
      .ref_entry1(unused_chk_ar_second)
  );

  // Requests waiting in the holding registers: accepted, not strobed, not being strobed now.
  wire [1:0] aw_held = chk_aw_cnt - 2'(reg_wr_en);
  wire [1:0] w_held = chk_w_cnt - 2'(reg_wr_en);
  wire [1:0] ar_held = chk_ar_cnt - 2'(reg_rd_en);

  // A strobe is due after this edge: the request is complete after the edge and the response
  // register is free after it (no strobe now, no response that stays).
  wire wr_due = (chk_aw_cnt != 2'd0 || aw_hs) && (chk_w_cnt != 2'd0 || w_hs) && !reg_wr_en &&
      !(s_axil_bvalid && !s_axil_bready);
  wire rd_due = (chk_ar_cnt != 2'd0 || ar_hs) && !reg_rd_en && !(s_axil_rvalid && !s_axil_rready);

  wire [WDATA_W-1:0] wr_payload = {reg_wr_strb, reg_wr_data};

  logic chk_wr_due_d;
  logic chk_rd_due_d;
  logic chk_released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wr_due_d <= 1'b0;
      chk_rd_due_d <= 1'b0;
      chk_released <= 1'b0;
    end else begin
      chk_wr_due_d <= wr_due;
      chk_rd_due_d <= rd_due;
      chk_released <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write strobe and response.
  // ---------------------------------------------------------------------------
  a_wr_held_max :
  assert property (aw_held <= 2'd1 && w_held <= 2'd1 && chk_aw_cnt <= 2'd2 && chk_w_cnt <= 2'd2)
  else $error("dsp_axil_slave: more than one write held behind the one awaiting its response");

  a_wr_strobe_timing :
  assert property (reg_wr_en == chk_wr_due_d)
  else
    $error("dsp_axil_slave: write strobe not on the first edge its write is complete and B free");

  a_wr_strobe_request :
  assert property (reg_wr_en |-> chk_aw_cnt != 2'd0 && chk_w_cnt != 2'd0)
  else $error("dsp_axil_slave: write strobe without an accepted AW and W");

  a_wr_strobe_payload :
  assert property (reg_wr_en |-> reg_wr_addr == chk_aw_head && wr_payload == chk_w_head)
  else $error("dsp_axil_slave: write strobe address, data or strobes are not the oldest write's");

  a_wr_strobe_no_pending :
  assert property (reg_wr_en |-> !s_axil_bvalid)
  else $error("dsp_axil_slave: write strobe while a write response is pending");

  a_wr_strobe_pulse :
  assert property (reg_wr_en |=> !reg_wr_en)
  else $error("dsp_axil_slave: write strobes in two consecutive cycles");

  a_bvalid :
  assert property (s_axil_bvalid == ($past(reg_wr_en) || $past(s_axil_bvalid && !s_axil_bready)))
  else $error("dsp_axil_slave: BVALID does not rise on the edge after a strobe or fall on B");

  a_bresp :
  assert property (reg_wr_en |=> s_axil_bresp == ($past(reg_wr_err) ? RESP_SLVERR : RESP_OKAY))
  else $error("dsp_axil_slave: BRESP does not follow the write error flag of the strobe cycle");

  // ---------------------------------------------------------------------------
  // Read strobe and response.
  // ---------------------------------------------------------------------------
  a_rd_held_max :
  assert property (ar_held <= 2'd1 && chk_ar_cnt <= 2'd2)
  else $error("dsp_axil_slave: more than one read held behind the one awaiting its response");

  a_rd_strobe_timing :
  assert property (reg_rd_en == chk_rd_due_d)
  else $error("dsp_axil_slave: read strobe not on the first edge its read is pending and R free");

  a_rd_strobe_request :
  assert property (reg_rd_en |-> chk_ar_cnt != 2'd0)
  else $error("dsp_axil_slave: read strobe without an accepted AR");

  a_rd_strobe_payload :
  assert property (reg_rd_en |-> reg_rd_addr == chk_ar_head)
  else $error("dsp_axil_slave: read strobe address is not the oldest read's");

  a_rd_strobe_no_pending :
  assert property (reg_rd_en |-> !s_axil_rvalid)
  else $error("dsp_axil_slave: read strobe while read data are pending");

  a_rd_strobe_pulse :
  assert property (reg_rd_en |=> !reg_rd_en)
  else $error("dsp_axil_slave: read strobes in two consecutive cycles");

  a_rvalid :
  assert property (s_axil_rvalid == ($past(reg_rd_en) || $past(s_axil_rvalid && !s_axil_rready)))
  else $error("dsp_axil_slave: RVALID does not rise on the edge after a strobe or fall on R");

  a_rdata :
  assert property (reg_rd_en |=> s_axil_rdata == $past(
      reg_rd_data
  ) && s_axil_rresp == ($past(
      reg_rd_err
  ) ? RESP_SLVERR : RESP_OKAY))
  else $error("dsp_axil_slave: RDATA/RRESP do not follow the answer of the strobe cycle");

  // ---------------------------------------------------------------------------
  // Readies: a holding register free after the edge; with one request in flight, also no
  // request strobed or answered. Checked from the edge after the release (low in reset).
  // ---------------------------------------------------------------------------
  wire wr_busy = reg_wr_en || s_axil_bvalid;
  wire rd_busy = reg_rd_en || s_axil_rvalid;
  wire aw_free = aw_held == 2'd0 && (HOLD_BEHIND || !wr_busy);
  wire w_free = w_held == 2'd0 && (HOLD_BEHIND || !wr_busy);
  wire ar_free = ar_held == 2'd0 && (HOLD_BEHIND || !rd_busy);

  a_awready :
  assert property (chk_released |-> s_axil_awready == aw_free)
  else $error("dsp_axil_slave: AWREADY does not match a free AW holding register");

  a_wready :
  assert property (chk_released |-> s_axil_wready == w_free)
  else $error("dsp_axil_slave: WREADY does not match a free W holding register");

  a_arready :
  assert property (chk_released |-> s_axil_arready == ar_free)
  else $error("dsp_axil_slave: ARREADY does not match a free AR holding register");

  a_idle_at_release :
  assert property ($fell(
      chk_in_reset
  ) |-> !reg_wr_en && !reg_rd_en && !s_axil_bvalid && !s_axil_rvalid && !s_axil_awready &&
      !s_axil_wready && !s_axil_arready)
  else $error("dsp_axil_slave: not idle when reset releases");

  a_known :
  assert property (!$isunknown({reg_wr_en, reg_rd_en}))
  else $error("dsp_axil_slave: a strobe is X or Z");

  a_wr_payload_known :
  assert property (reg_wr_en |-> !$isunknown({reg_wr_addr, reg_wr_data, reg_wr_strb, reg_wr_err}))
  else $error("dsp_axil_slave: write strobe payload or error flag is X or Z");

  a_rd_payload_known :
  assert property (reg_rd_en |-> !$isunknown({reg_rd_addr, reg_rd_data, reg_rd_err}))
  else $error("dsp_axil_slave: read strobe address or answer is X or Z");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_write_held :
  cover property (aw_held == 2'd1 && w_held == 2'd1 && s_axil_bvalid);

  c_read_held :
  cover property (ar_held == 2'd1 && s_axil_rvalid);

  c_write_every_two :
  cover property (reg_wr_en ##2 reg_wr_en);

  c_read_every_two :
  cover property (reg_rd_en ##2 reg_rd_en);

  c_both_strobes :
  cover property (reg_wr_en && reg_rd_en);

  c_wr_err :
  cover property (reg_wr_en && reg_wr_err);

  c_rd_err :
  cover property (reg_rd_en && reg_rd_err);

endmodule

bind dsp_axil_slave dsp_axil_slave_chk #(
    .ADDR_W     (ADDR_W),
    .OUTSTANDING(OUTSTANDING)
) u_dsp_axil_slave_chk (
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

`default_nettype wire
