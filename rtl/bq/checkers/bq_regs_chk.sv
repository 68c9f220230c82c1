// Checker of bq_regs: AXI4-Lite protocol on its slave port; the shadow bank changes only by an
// accepted write, never while BUSY; a commit starts only when not BUSY; SAT rises only on a
// saturation event and falls only on a clearing STATUS write; error answers for the map.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module bq_regs_chk #(
    parameter int NSEC   = 4,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BDATA  = 24,
    parameter int BACC   = 48,
    parameter int BOUT   = 16,
    parameter int L      = 1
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
    regs_commit_start,
    regs_shadow_coeff,
    regs_shadow_shift,
    regs_shadow_sections,
    regs_wr_en,
    regs_wr_err,
    regs_wr_status,
    regs_wr_locked_reg,
    regs_locked,
    regs_sat,
    regs_sat_set,
    regs_sat_clear,
    regs_rd_en,
    regs_rd_err
);

  `include "bq_params.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axil_awvalid;
  input logic s_axil_awready;
  input logic [11:0] s_axil_awaddr;
  input logic [2:0] s_axil_awprot;
  input logic s_axil_wvalid;
  input logic s_axil_wready;
  input logic [31:0] s_axil_wdata;
  input logic [3:0] s_axil_wstrb;
  input logic s_axil_bvalid;
  input logic s_axil_bready;
  input logic [1:0] s_axil_bresp;
  input logic s_axil_arvalid;
  input logic s_axil_arready;
  input logic [11:0] s_axil_araddr;
  input logic [2:0] s_axil_arprot;
  input logic s_axil_rvalid;
  input logic s_axil_rready;
  input logic [31:0] s_axil_rdata;
  input logic [1:0] s_axil_rresp;
  input logic cc_busy;
  input logic regs_commit_start;
  input logic [NSEC*BQ_NCOEF*BCOEFF-1:0] regs_shadow_coeff;
  input logic [NSEC*BQ_SHW-1:0] regs_shadow_shift;
  input logic [3:0] regs_shadow_sections;
  input logic regs_wr_en;
  input logic regs_wr_err;
  input logic regs_wr_status;
  input logic regs_wr_locked_reg;
  input logic regs_locked;
  input logic regs_sat;
  input logic regs_sat_set;
  input logic regs_sat_clear;
  input logic regs_rd_en;
  input logic regs_rd_err;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  dsp_axil_chk #(
      .ADDR_W(12),
      .DATA_W(32)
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

  wire accepted = regs_wr_en && !regs_wr_err;
  wire [NSEC*BQ_NCOEF*BCOEFF+NSEC*BQ_SHW+3:0] shadow = {
    regs_shadow_coeff, regs_shadow_shift, regs_shadow_sections
  };

  a_shadow_only_by_write :
  assert property (!accepted |=> $stable(shadow))
  else $error("bq_regs: shadow bank changed without an accepted write");

  a_shadow_locked :
  assert property (regs_locked |=> $stable(shadow))
  else $error("bq_regs: shadow bank changed while BUSY");

  a_locked_write_refused :
  assert property (regs_wr_en && regs_wr_locked_reg && regs_locked |-> regs_wr_err)
  else $error("bq_regs: a shadow or COMMIT write was accepted while BUSY");

  a_lock_is_busy :
  assert property (regs_locked == (cc_busy || regs_commit_start))
  else $error("bq_regs: lock differs from BUSY");

  a_commit_when_idle :
  assert property ($rose(regs_commit_start) |-> !$past(regs_locked))
  else $error("bq_regs: commit started while BUSY");

  a_commit_pulse :
  assert property (regs_commit_start |=> !regs_commit_start)
  else $error("bq_regs: commit start longer than one cycle");

  a_status_write_ok :
  assert property (regs_wr_en && regs_wr_status |-> !regs_wr_err)
  else $error("bq_regs: a STATUS write was refused");

  a_sections_legal :
  assert property (regs_shadow_sections >= 4'd1 && int'(regs_shadow_sections) <= NSEC)
  else $error("bq_regs: shadow SECTIONS out of 1..NSEC");

  a_sat_rise :
  assert property ($rose(regs_sat) |-> $past(regs_sat_set))
  else $error("bq_regs: SAT set without a saturation event");

  a_sat_fall :
  assert property ($fell(regs_sat) |-> $past(regs_sat_clear && !regs_sat_set))
  else $error("bq_regs: SAT cleared without a W1C write, or against a saturation");

  a_sat_sticky :
  assert property (regs_sat_set |=> regs_sat)
  else $error("bq_regs: a saturation event did not set SAT");

  a_sat_clear_by_accepted :
  assert property (regs_sat_clear |-> accepted && regs_wr_status)
  else $error("bq_regs: SAT cleared by something other than an accepted STATUS write");

  c_locked_refused :
  cover property (regs_wr_en && regs_wr_locked_reg && regs_locked);

  c_read_error :
  cover property (regs_rd_en && regs_rd_err);

  c_sat_clear_and_set :
  cover property (regs_sat_clear && regs_sat_set);

endmodule

bind bq_regs bq_regs_chk #(
    .NSEC  (NSEC),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BDATA (BDATA),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_bq_regs_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axil_awvalid      (s_axil_awvalid),
    .s_axil_awready      (s_axil_awready),
    .s_axil_awaddr       (s_axil_awaddr),
    .s_axil_awprot       (s_axil_awprot),
    .s_axil_wvalid       (s_axil_wvalid),
    .s_axil_wready       (s_axil_wready),
    .s_axil_wdata        (s_axil_wdata),
    .s_axil_wstrb        (s_axil_wstrb),
    .s_axil_bvalid       (s_axil_bvalid),
    .s_axil_bready       (s_axil_bready),
    .s_axil_bresp        (s_axil_bresp),
    .s_axil_arvalid      (s_axil_arvalid),
    .s_axil_arready      (s_axil_arready),
    .s_axil_araddr       (s_axil_araddr),
    .s_axil_arprot       (s_axil_arprot),
    .s_axil_rvalid       (s_axil_rvalid),
    .s_axil_rready       (s_axil_rready),
    .s_axil_rdata        (s_axil_rdata),
    .s_axil_rresp        (s_axil_rresp),
    .cc_busy             (cc_busy),
    .regs_commit_start   (regs_commit_start),
    .regs_shadow_coeff   (regs_shadow_coeff),
    .regs_shadow_shift   (regs_shadow_shift),
    .regs_shadow_sections(regs_shadow_sections),
    .regs_wr_en          (regs_wr_en),
    .regs_wr_err         (regs_wr_err),
    .regs_wr_status      (regs_wr_status),
    .regs_wr_locked_reg  (regs_wr_locked_reg),
    .regs_locked         (regs_locked),
    .regs_sat            (regs_sat),
    .regs_sat_set        (regs_sat_set),
    .regs_sat_clear      (regs_sat_clear),
    .regs_rd_en          (regs_rd_en),
    .regs_rd_err         (regs_rd_err)
);

`default_nettype wire
