// Checker of cic_regs: the AXI4-Lite rules of its port, RATE written only while disabled and
// always legal, SHIFT always legal, the sticky bits set only by their events and cleared only
// by an accepted write, and SLVERR writes changing nothing.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module cic_regs_chk #(
    parameter int ORDER = 5,
    parameter int D     = 1,
    parameter int RMAX  = 64,
    parameter int BIN   = 4,
    parameter int BOUT  = 24,
    parameter int NCH   = 1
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
    frm_frame_err,
    rnd_sat,
    regs_enable,
    regs_rate,
    regs_shift,
    regs_sat,
    regs_frame_err,
    reg_wr_en,
    reg_wr_err
);

  `include "cic_params.vh"
  `include "cic_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [CIC_AXIL_AW-1:0] s_axil_awaddr;
  input logic [2:0] s_axil_awprot;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [CIC_AXIL_DW-1:0] s_axil_wdata;
  input logic [CIC_AXIL_DW/8-1:0] s_axil_wstrb;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [CIC_AXIL_AW-1:0] s_axil_araddr;
  input logic [2:0] s_axil_arprot;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic [CIC_AXIL_DW-1:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic frm_frame_err;
  input logic rnd_sat;
  input logic regs_enable;
  input logic [CIC_RW-1:0] regs_rate;
  input logic [CIC_SHW-1:0] regs_shift;
  input logic regs_sat;
  input logic regs_frame_err;
  input logic reg_wr_en;
  input logic reg_wr_err;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  dsp_axil_chk #(
      .ADDR_W(CIC_AXIL_AW),
      .DATA_W(CIC_AXIL_DW)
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

  wire wr_ok = reg_wr_en && !reg_wr_err;

  a_rate_legal :
  assert property (int'(regs_rate) >= CIC_RATE_MIN && int'(regs_rate) <= RMAX)
  else $error("cic_regs: RATE outside 2..RMAX");

  a_shift_legal :
  assert property (int'(regs_shift) <= CIC_BREG - 1)
  else $error("cic_regs: SHIFT above BREG-1");

  a_rate_only_disabled :
  assert property (!$stable(regs_rate) |-> !$past(regs_enable) && $past(wr_ok))
  else $error("cic_regs: RATE changed while enabled or without an accepted write");

  a_shift_only_by_write :
  assert property (!$stable(regs_shift) |-> $past(wr_ok))
  else $error("cic_regs: SHIFT changed without an accepted write");

  a_enable_only_by_write :
  assert property (!$stable(regs_enable) |-> $past(wr_ok))
  else $error("cic_regs: ENABLE changed without an accepted write");

  a_sat_set_by_event :
  assert property ($rose(regs_sat) |-> $past(rnd_sat))
  else $error("cic_regs: SAT set without a saturated word");

  a_sat_cleared_by_write :
  assert property ($fell(regs_sat) |-> $past(wr_ok) && !$past(rnd_sat))
  else $error("cic_regs: SAT cleared without an accepted write, or an event was lost");

  a_sat_event_sticks :
  assert property (rnd_sat |=> regs_sat)
  else $error("cic_regs: a saturation did not set SAT");

  a_frame_err_set_by_event :
  assert property ($rose(regs_frame_err) |-> $past(frm_frame_err))
  else $error("cic_regs: FRAME_ERR set without a framing error");

  a_frame_err_cleared_by_write :
  assert property ($fell(regs_frame_err) |-> $past(wr_ok) && !$past(frm_frame_err))
  else $error("cic_regs: FRAME_ERR cleared without an accepted write, or an event was lost");

  a_frame_err_event_sticks :
  assert property (frm_frame_err |=> regs_frame_err)
  else $error("cic_regs: a framing error did not set FRAME_ERR");

  c_write_error :
  cover property (reg_wr_en && reg_wr_err);

  c_rate_write :
  cover property (wr_ok && !$stable(regs_rate));

  c_sat_clear :
  cover property ($fell(regs_sat));

endmodule

bind cic_regs cic_regs_chk #(
    .ORDER(ORDER),
    .D    (D),
    .RMAX (RMAX),
    .BIN  (BIN),
    .BOUT (BOUT),
    .NCH  (NCH)
) u_cic_regs_chk (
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
    .frm_frame_err (frm_frame_err),
    .rnd_sat       (rnd_sat),
    .regs_enable   (regs_enable),
    .regs_rate     (regs_rate),
    .regs_shift    (regs_shift),
    .regs_sat      (regs_sat),
    .regs_frame_err(regs_frame_err),
    .reg_wr_en     (reg_wr_en),
    .reg_wr_err    (reg_wr_err)
);

`default_nettype wire
