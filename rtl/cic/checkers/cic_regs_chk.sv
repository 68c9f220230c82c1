// Checker of cic_regs: the AXI4-Lite rules of its port, the error answer of every write and read
// by the map's rules, the next values of ENABLE (and regs_enable_nxt), RATE and SHIFT from the
// accepted writes, RATE written only while disabled and always legal, SHIFT always legal, the
// sticky bits set only by their events and cleared only by an accepted write, and refused
// writes changing nothing.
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
    frm_enabled,
    frm_frame_err,
    rnd_sat,
    regs_enable,
    regs_enable_nxt,
    regs_rate,
    regs_shift,
    regs_sat,
    regs_frame_err,
    reg_wr_en,
    reg_wr_addr,
    reg_wr_data,
    reg_wr_strb,
    reg_wr_err,
    reg_rd_en,
    reg_rd_addr,
    reg_rd_data,
    reg_rd_err
);

  `include "cic_params.vh"
  `include "cic_regs.vh"

  localparam int WORD_W = CIC_AXIL_AW - 2;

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
  input logic frm_enabled;
  input logic frm_frame_err;
  input logic rnd_sat;
  input logic regs_enable;
  input logic regs_enable_nxt;
  input logic [CIC_RW-1:0] regs_rate;
  input logic [CIC_SHW-1:0] regs_shift;
  input logic regs_sat;
  input logic regs_frame_err;
  input logic reg_wr_en;
  input logic [WORD_W-1:0] reg_wr_addr;
  input logic [CIC_AXIL_DW-1:0] reg_wr_data;
  input logic [CIC_AXIL_DW/8-1:0] reg_wr_strb;
  input logic reg_wr_err;
  input logic reg_rd_en;
  input logic [WORD_W-1:0] reg_rd_addr;
  input logic [CIC_AXIL_DW-1:0] reg_rd_data;
  input logic reg_rd_err;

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

  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(CIC_REG_STATUS >> 2);
  localparam logic [WORD_W-1:0] WORD_CTRL = WORD_W'(CIC_REG_CTRL >> 2);
  localparam logic [WORD_W-1:0] WORD_RATE = WORD_W'(CIC_REG_RATE >> 2);
  localparam logic [WORD_W-1:0] WORD_SHIFT = WORD_W'(CIC_REG_SHIFT >> 2);
  localparam logic [CIC_RW-1:0] RATE_RST = CIC_RW'(RMAX);
  localparam logic [CIC_SHW-1:0] SHIFT_RST = CIC_SHW'(CIC_SHIFT_RST);

  // The old image of a register with the strobed bytes of the write data.
  function automatic logic [31:0] chk_merge(input logic [31:0] old_image,
                                            input logic [31:0] new_data, input logic [3:0] strb);
    chk_merge = old_image;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) begin
        chk_merge[lane*8+:8] = new_data[lane*8+:8];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // The map's rules, written from the register table.
  // ---------------------------------------------------------------------------
  wire chk_is_status = reg_wr_addr == WORD_STATUS;
  wire chk_is_ctrl = reg_wr_addr == WORD_CTRL;
  wire chk_is_rate = reg_wr_addr == WORD_RATE;
  wire chk_is_shift = reg_wr_addr == WORD_SHIFT;
  wire [31:0] chk_rate_image = 32'(regs_rate);
  wire [31:0] chk_shift_image = 32'(regs_shift);
  wire [31:0] chk_rate_merged = chk_merge(chk_rate_image, reg_wr_data, reg_wr_strb);
  wire [31:0] chk_shift_merged = chk_merge(chk_shift_image, reg_wr_data, reg_wr_strb);
  wire chk_byte0 = reg_wr_strb[0];
  wire chk_exp_wr_err = chk_is_status ? (chk_byte0 && reg_wr_data[CIC_STATUS_ENABLED]) :
      chk_is_ctrl ? 1'b0 :
      chk_is_rate ? (regs_enable || int'(chk_rate_merged) < CIC_RATE_MIN ||
      chk_rate_merged > 32'(RMAX)) :
      chk_is_shift ? (chk_shift_merged > 32'(CIC_BREG - 1)) : 1'b1;
  wire chk_exp_ok = reg_wr_en && !chk_exp_wr_err;
  wire chk_exp_enable_nxt = (reg_wr_en && chk_is_ctrl && chk_byte0) ?
      reg_wr_data[CIC_CTRL_ENABLE] : regs_enable;
  wire [CIC_RW-1:0] chk_exp_rate = (chk_exp_ok && chk_is_rate) ?
      chk_rate_merged[CIC_RW-1:0] : regs_rate;
  wire [CIC_SHW-1:0] chk_exp_shift = (chk_exp_ok && chk_is_shift) ?
      chk_shift_merged[CIC_SHW-1:0] : regs_shift;
  wire chk_clear_sat = chk_exp_ok && chk_is_status && chk_byte0 && reg_wr_data[CIC_STATUS_SAT];
  wire chk_clear_frame_err = chk_exp_ok && chk_is_status && chk_byte0 &&
      reg_wr_data[CIC_STATUS_FRAME_ERR];
  wire chk_exp_sat = rnd_sat || (regs_sat && !chk_clear_sat);
  wire chk_exp_frame_err = frm_frame_err || (regs_frame_err && !chk_clear_frame_err);

  // Read decode and the expected answer.
  wire chk_rd_status = reg_rd_addr == WORD_STATUS;
  wire chk_rd_ctrl = reg_rd_addr == WORD_CTRL;
  wire chk_rd_rate = reg_rd_addr == WORD_RATE;
  wire chk_rd_shift = reg_rd_addr == WORD_SHIFT;
  wire chk_rd_mapped = chk_rd_status || chk_rd_ctrl || chk_rd_rate || chk_rd_shift;
  wire [31:0] chk_status_image = (32'(frm_enabled) << CIC_STATUS_ENABLED) |
      (32'(regs_sat) << CIC_STATUS_SAT) | (32'(regs_frame_err) << CIC_STATUS_FRAME_ERR);
  wire [31:0] chk_rd_expect = chk_rd_status ? chk_status_image :
      chk_rd_ctrl ? 32'(regs_enable) :
      chk_rd_rate ? chk_rate_image :
      chk_rd_shift ? chk_shift_image : 32'd0;

  wire wr_ok = reg_wr_en && !reg_wr_err;

  // Out of reset at the previous edge as well: the two-cycle properties compare with it.
  logic chk_was_live;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_was_live <= 1'b0;
    end else begin
      chk_was_live <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Answers.
  // ---------------------------------------------------------------------------
  a_wr_err :
  assert property (reg_wr_en |-> reg_wr_err == chk_exp_wr_err)
  else $error("cic_regs: write answer differs from the register map's rules");

  a_rd_err :
  assert property (reg_rd_en |-> reg_rd_err == !chk_rd_mapped)
  else $error("cic_regs: read error other than exactly for an unmapped offset");

  a_rd_data :
  assert property (reg_rd_en |-> reg_rd_data == chk_rd_expect)
  else $error("cic_regs: read data differs from the register image");

  // ---------------------------------------------------------------------------
  // Fields and their next values.
  // ---------------------------------------------------------------------------
  a_rate_legal :
  assert property (int'(regs_rate) >= CIC_RATE_MIN && int'(regs_rate) <= RMAX)
  else $error("cic_regs: RATE outside 2..RMAX");

  a_shift_legal :
  assert property (int'(regs_shift) <= CIC_BREG - 1)
  else $error("cic_regs: SHIFT above BREG-1");

  a_reset_values :
  assert property (!chk_was_live |-> !regs_enable && regs_rate == RATE_RST &&
      regs_shift == SHIFT_RST && !regs_sat && !regs_frame_err)
  else $error("cic_regs: a register not at its reset value when reset releases");

  a_enable_nxt_decode :
  assert property (regs_enable_nxt == chk_exp_enable_nxt)
  else $error("cic_regs: regs_enable_nxt differs from the CTRL write decode");

  a_enable_follows_nxt :
  assert property (chk_was_live |-> regs_enable == $past(regs_enable_nxt))
  else $error("cic_regs: ENABLE did not take regs_enable_nxt");

  a_enable_next :
  assert property (chk_was_live |-> regs_enable == $past(chk_exp_enable_nxt))
  else $error("cic_regs: ENABLE differs from bit 0 of the last CTRL write");

  a_rate_next :
  assert property (chk_was_live |-> regs_rate == $past(chk_exp_rate))
  else $error("cic_regs: RATE differs from the merged image of the accepted writes");

  a_shift_next :
  assert property (chk_was_live |-> regs_shift == $past(chk_exp_shift))
  else $error("cic_regs: SHIFT differs from the merged image of the accepted writes");

  a_sat_next :
  assert property (chk_was_live |-> regs_sat == $past(chk_exp_sat))
  else $error("cic_regs: SAT differs from its events and W1C writes");

  a_frame_err_next :
  assert property (chk_was_live |-> regs_frame_err == $past(chk_exp_frame_err))
  else $error("cic_regs: FRAME_ERR differs from its events and W1C writes");

  a_rate_only_disabled :
  assert property (!$stable(regs_rate) |-> !$past(regs_enable) && $past(wr_ok))
  else $error("cic_regs: RATE changed while enabled or without an accepted write");

  a_shift_only_by_write :
  assert property (!$stable(regs_shift) |-> $past(wr_ok))
  else $error("cic_regs: SHIFT changed without an accepted write");

  a_enable_only_by_write :
  assert property (!$stable(regs_enable) |-> $past(wr_ok))
  else $error("cic_regs: ENABLE changed without an accepted write");

  a_refused_no_change :
  assert property (reg_wr_en && reg_wr_err |=> $stable(
      regs_enable
  ) && $stable(
      regs_rate
  ) && $stable(
      regs_shift
  ) && regs_sat == ($past(
      regs_sat
  ) || $past(
      rnd_sat
  )) && regs_frame_err == ($past(
      regs_frame_err
  ) || $past(
      frm_frame_err
  )))
  else $error("cic_regs: a refused write changed a register");

  // ---------------------------------------------------------------------------
  // Sticky bits.
  // ---------------------------------------------------------------------------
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
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awprot  (s_axil_awprot),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arprot  (s_axil_arprot),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .frm_enabled    (frm_enabled),
    .frm_frame_err  (frm_frame_err),
    .rnd_sat        (rnd_sat),
    .regs_enable    (regs_enable),
    .regs_enable_nxt(regs_enable_nxt),
    .regs_rate      (regs_rate),
    .regs_shift     (regs_shift),
    .regs_sat       (regs_sat),
    .regs_frame_err (regs_frame_err),
    .reg_wr_en      (reg_wr_en),
    .reg_wr_addr    (reg_wr_addr),
    .reg_wr_data    (reg_wr_data),
    .reg_wr_strb    (reg_wr_strb),
    .reg_wr_err     (reg_wr_err),
    .reg_rd_en      (reg_rd_en),
    .reg_rd_addr    (reg_rd_addr),
    .reg_rd_data    (reg_rd_data),
    .reg_rd_err     (reg_rd_err)
);

`default_nettype wire
