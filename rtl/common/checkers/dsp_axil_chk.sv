// AXI4-Lite protocol checker seen from a slave port: channel handshake rules for both sides,
// response ordering, at most OUTSTANDING writes and OUTSTANDING reads in flight (the slave's
// limit), legal response codes.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module dsp_axil_chk #(
    parameter int ADDR_W      = 12,
    parameter int DATA_W      = 32,
    parameter int OUTSTANDING = 2    // writes (and reads) the slave may have in flight
) (
    input logic                clk,
    input logic                rst_n,
    input logic                awvalid,
    input logic                awready,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         2:0] awprot,
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                bvalid,
    input logic                bready,
    input logic [         1:0] bresp,
    input logic                arvalid,
    input logic                arready,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         2:0] arprot,
    input logic                rvalid,
    input logic                rready,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp
);

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int OPEN_W = 3;  // counts to 7: an excess over OUTSTANDING shows before it wraps
  localparam logic [OPEN_W-1:0] OPEN_MAX = OPEN_W'(OUTSTANDING);

  wire aw_hs = awvalid && awready;
  wire w_hs = wvalid && wready;
  wire b_hs = bvalid && bready;
  wire ar_hs = arvalid && arready;
  wire r_hs = rvalid && rready;

  // Accepted requests whose response has not completed yet, counted per channel.
  logic [OPEN_W-1:0] chk_aw_open;
  logic [OPEN_W-1:0] chk_w_open;
  logic [OPEN_W-1:0] chk_ar_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_aw_open <= '0;
      chk_w_open  <= '0;
      chk_ar_open <= '0;
    end else begin
      chk_aw_open <= chk_aw_open + OPEN_W'(aw_hs) - OPEN_W'(b_hs);
      chk_w_open  <= chk_w_open + OPEN_W'(w_hs) - OPEN_W'(b_hs);
      chk_ar_open <= chk_ar_open + OPEN_W'(ar_hs) - OPEN_W'(r_hs);
    end
  end

  // ---------------------------------------------------------------------------
  // Each channel: VALID held and payload stable until READY.
  // ---------------------------------------------------------------------------
  a_aw_valid_held :
  assert property (awvalid && !awready |=> awvalid)
  else $error("AXI4-Lite: AWVALID dropped before AWREADY");

  a_aw_stable :
  assert property (awvalid && !awready |=> $stable(awaddr) && $stable(awprot))
  else $error("AXI4-Lite: AWADDR/AWPROT changed while AWVALID waited for AWREADY");

  a_w_valid_held :
  assert property (wvalid && !wready |=> wvalid)
  else $error("AXI4-Lite: WVALID dropped before WREADY");

  a_w_stable :
  assert property (wvalid && !wready |=> $stable(wdata) && $stable(wstrb))
  else $error("AXI4-Lite: WDATA/WSTRB changed while WVALID waited for WREADY");

  a_b_valid_held :
  assert property (bvalid && !bready |=> bvalid)
  else $error("AXI4-Lite: BVALID dropped before BREADY");

  a_b_stable :
  assert property (bvalid && !bready |=> $stable(bresp))
  else $error("AXI4-Lite: BRESP changed while BVALID waited for BREADY");

  a_ar_valid_held :
  assert property (arvalid && !arready |=> arvalid)
  else $error("AXI4-Lite: ARVALID dropped before ARREADY");

  a_ar_stable :
  assert property (arvalid && !arready |=> $stable(araddr) && $stable(arprot))
  else $error("AXI4-Lite: ARADDR/ARPROT changed while ARVALID waited for ARREADY");

  a_r_valid_held :
  assert property (rvalid && !rready |=> rvalid)
  else $error("AXI4-Lite: RVALID dropped before RREADY");

  a_r_stable :
  assert property (rvalid && !rready |=> $stable(rdata) && $stable(rresp))
  else $error("AXI4-Lite: RDATA/RRESP changed while RVALID waited for RREADY");

  // ---------------------------------------------------------------------------
  // Response ordering and outstanding transactions.
  // ---------------------------------------------------------------------------
  a_b_after_aw_w :
  assert property (bvalid |-> chk_aw_open != '0 && chk_w_open != '0)
  else $error("AXI4-Lite: BVALID before both AW and W were accepted");

  a_r_after_ar :
  assert property (rvalid |-> chk_ar_open != '0)
  else $error("AXI4-Lite: RVALID before AR was accepted");

  a_aw_limit :
  assert property (aw_hs |-> chk_aw_open < OPEN_MAX || b_hs)
  else $error("AXI4-Lite: a write address accepted beyond the writes the slave may hold");

  a_w_limit :
  assert property (w_hs |-> chk_w_open < OPEN_MAX || b_hs)
  else $error("AXI4-Lite: a write data beat accepted beyond the writes the slave may hold");

  a_ar_limit :
  assert property (ar_hs |-> chk_ar_open < OPEN_MAX || r_hs)
  else $error("AXI4-Lite: a read address accepted beyond the reads the slave may hold");

  a_open_range :
  assert property (chk_aw_open <= OPEN_MAX && chk_w_open <= OPEN_MAX && chk_ar_open <= OPEN_MAX)
  else $error("AXI4-Lite: more writes or reads outstanding than the slave may hold");

  a_bresp_legal :
  assert property (bvalid |-> bresp == RESP_OKAY || bresp == RESP_SLVERR)
  else $error("AXI4-Lite: BRESP is neither OKAY nor SLVERR");

  a_rresp_legal :
  assert property (rvalid |-> rresp == RESP_OKAY || rresp == RESP_SLVERR)
  else $error("AXI4-Lite: RRESP is neither OKAY nor SLVERR");

  // ---------------------------------------------------------------------------
  // Known values out of reset; both response channels idle when reset releases.
  // ---------------------------------------------------------------------------
  a_slave_ctrl_known :
  assert property (!$isunknown({awready, wready, bvalid, arready, rvalid}))
  else $error("AXI4-Lite: a slave VALID/READY output is X or Z out of reset");

  a_master_ctrl_known :
  assert property (!$isunknown({awvalid, wvalid, bready, arvalid, rready}))
  else $error("AXI4-Lite: a master VALID/READY input is X or Z out of reset");

  a_bresp_known :
  assert property (bvalid |-> !$isunknown(bresp))
  else $error("AXI4-Lite: BRESP is X or Z while BVALID is high");

  a_rdata_known :
  assert property (rvalid |-> !$isunknown({rdata, rresp}))
  else $error("AXI4-Lite: RDATA/RRESP is X or Z while RVALID is high");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> !bvalid && !rvalid)
  else $error("AXI4-Lite: a response is pending when reset releases");

  c_aw_before_w :
  cover property (aw_hs && !w_hs && chk_w_open == chk_aw_open);

  c_w_before_aw :
  cover property (w_hs && !aw_hs && chk_aw_open == chk_w_open);

  c_aw_w_together :
  cover property (aw_hs && w_hs);

  c_b_stalled :
  cover property (bvalid && !bready);

  c_r_stalled :
  cover property (rvalid && !rready);

  c_b_slverr :
  cover property (b_hs && bresp == RESP_SLVERR);

  c_r_slverr :
  cover property (r_hs && rresp == RESP_SLVERR);

  c_write_behind :
  cover property (aw_hs && chk_aw_open != '0 && !b_hs);

  c_read_behind :
  cover property (ar_hs && chk_ar_open != '0 && !r_hs);

endmodule

`default_nettype wire
