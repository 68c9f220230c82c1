// Checker of lat_regs: the AXI4-Lite channel rules on its ports, the error answer of every
// write and read from an independent decode of the byte offsets, the shadow bank against a
// model of the accepted writes, the shadow lock while BUSY, a refused write changing nothing,
// commit start only when not BUSY and with its OKAY response, sticky SAT (set by a pulse,
// cleared only and always by a write of one without a pulse) and the STATUS read data.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module lat_regs_chk #(
    parameter int M     = 8,
    parameter int BIN   = 16,
    parameter int BK    = 16,
    parameter int GUARD = 3,
    parameter int BOUT  = 16,
    parameter int E     = 1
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
    bank_busy,
    eng_sat_s2,
    out_sat_s3,
    regs_commit_start,
    regs_shadow_k,
    regs_sat,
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

  `include "lat_params.vh"
  `include "lat_regs.vh"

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
  input logic bank_busy;
  input logic [LAT_EU-1:0] eng_sat_s2;
  input logic out_sat_s3;
  input logic regs_commit_start;
  input logic [M*BK-1:0] regs_shadow_k;
  input logic regs_sat;
  input logic reg_wr_en;
  input logic [LAT_WORD_W-1:0] reg_wr_addr;
  input logic [31:0] reg_wr_data;
  input logic [3:0] reg_wr_strb;
  input logic reg_wr_err;
  input logic reg_rd_en;
  input logic [LAT_WORD_W-1:0] reg_rd_addr;
  input logic [31:0] reg_rd_data;
  input logic reg_rd_err;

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

  // ---------------------------------------------------------------------------
  // Independent decode, on byte offsets.
  // ---------------------------------------------------------------------------
  localparam int KIND_UNMAPPED = 0;
  localparam int KIND_STATUS = 1;
  localparam int KIND_COMMIT = 2;
  localparam int KIND_K = 3;
  localparam int K_BASE = 'h100;

  function automatic int kind_of(input logic [LAT_WORD_W-1:0] word);
    int byte_addr;
    byte_addr = int'(word) * 4;
    if (byte_addr == 'h000) return KIND_STATUS;
    if (byte_addr == 'h004) return KIND_COMMIT;
    if (byte_addr >= K_BASE && byte_addr < K_BASE + 4 * M) return KIND_K;
    return KIND_UNMAPPED;
  endfunction

  wire [31:0] wr_kind = 32'(kind_of(reg_wr_addr));
  wire [31:0] rd_kind = 32'(kind_of(reg_rd_addr));
  wire busy = regs_commit_start || bank_busy;
  wire exp_wr_err = (wr_kind == KIND_UNMAPPED) ||
      ((wr_kind == KIND_COMMIT || wr_kind == KIND_K) && busy);
  wire wr_ok = reg_wr_en && !reg_wr_err;
  wire sat_set = (|eng_sat_s2) || out_sat_s3;
  wire sat_clear_write = wr_ok && wr_kind == KIND_STATUS && reg_wr_strb[0] && reg_wr_data[2];

  // ---------------------------------------------------------------------------
  // Model of the shadow bank: on an accepted write to K[m], the old sign-extended 32-bit
  // image with the strobed bytes replaced, cut to BK bits.
  // ---------------------------------------------------------------------------
  wire [31:0] wr_k_idx = 32'(int'(reg_wr_addr) - K_BASE / 4);  // m - 1 of a K write
  logic [M*BK-1:0] chk_k_model;
  logic [31:0] chk_old_image;
  logic [31:0] chk_new_image;

  always_comb begin
    chk_old_image = '0;
    for (int i = 0; i < M; i++) begin
      if (wr_k_idx == 32'(i)) chk_old_image = 32'($signed(chk_k_model[i*BK+:BK]));
    end
    chk_new_image = chk_old_image;
    for (int b = 0; b < 4; b++) begin
      if (reg_wr_strb[b]) chk_new_image[b*8+:8] = reg_wr_data[b*8+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_k_model <= '0;
    end else if (wr_ok && wr_kind == KIND_K) begin
      for (int i = 0; i < M; i++) begin
        if (wr_k_idx == 32'(i)) chk_k_model[i*BK+:BK] <= chk_new_image[BK-1:0];
      end
    end
  end

  // The image bytes above bit BK-1 are cut off, as in the unit.
  wire unused_new_image = &{1'b0, chk_new_image};

  a_shadow_model :
  assert property (regs_shadow_k == chk_k_model)
  else $error("lat_regs: shadow bank differs from the model of the accepted writes");

  a_wr_err :
  assert property (reg_wr_en |-> reg_wr_err == exp_wr_err)
  else $error("lat_regs: write error answer differs from the map");

  a_rd_err :
  assert property (reg_rd_en |-> reg_rd_err == (rd_kind == KIND_UNMAPPED))
  else $error("lat_regs: read error answer differs from the map");

  a_rd_err_data_zero :
  assert property (reg_rd_en && reg_rd_err |-> reg_rd_data == '0)
  else $error("lat_regs: refused read does not answer 0");

  a_rd_status :
  assert property (reg_rd_en && rd_kind == KIND_STATUS |->
      reg_rd_data == (32'(busy) | (32'(regs_sat) << 2)))
  else $error("lat_regs: STATUS read data wrong");

  a_rd_commit_zero :
  assert property (reg_rd_en && rd_kind == KIND_COMMIT |-> reg_rd_data == '0)
  else $error("lat_regs: COMMIT does not read 0");

  a_rd_k_sign_ext :
  assert property (reg_rd_en && rd_kind == KIND_K |-> $signed(
      reg_rd_data
  ) == 32'($signed(
      regs_shadow_k[(int'(reg_rd_addr)-K_BASE/4)*BK+:BK]
  )))
  else $error("lat_regs: K[m] does not read sign-extended from the shadow");

  // ---------------------------------------------------------------------------
  // Shadow lock and commit start.
  // ---------------------------------------------------------------------------
  a_shadow_only_by_write :
  assert property (!(wr_ok && wr_kind == KIND_K) |=> $stable(regs_shadow_k))
  else $error("lat_regs: shadow bank changed without an accepted write");

  a_shadow_locked_while_busy :
  assert property (busy |=> $stable(regs_shadow_k))
  else $error("lat_regs: shadow write accepted while BUSY");

  a_commit_start :
  assert property (regs_commit_start == $past(
      wr_ok && wr_kind == KIND_COMMIT && reg_wr_strb[0] && reg_wr_data[0]
  ))
  else $error("lat_regs: commit start without an accepted COMMIT.START write");

  a_commit_not_busy :
  assert property (regs_commit_start |-> $past(!busy))
  else $error("lat_regs: commit started while BUSY");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> !regs_commit_start && !regs_sat)
  else $error("lat_regs: commit start or SAT set when reset releases");

  a_commit_with_bvalid :
  assert property (regs_commit_start |-> $past(reg_wr_en) && s_axil_bvalid && s_axil_bresp == 2'b00)
  else $error("lat_regs: commit start not on the edge its OKAY response loads");

  a_err_changes_nothing :
  assert property (reg_wr_en && reg_wr_err |=> $stable(
      regs_shadow_k
  ) && !regs_commit_start && (regs_sat || !$past(
      regs_sat
  )))
  else $error("lat_regs: a write answered SLVERR changed a register");

  // ---------------------------------------------------------------------------
  // Sticky SAT.
  // ---------------------------------------------------------------------------
  a_sat_set :
  assert property (sat_set |=> regs_sat)
  else $error("lat_regs: SAT not set by a saturation pulse");

  a_sat_hold :
  assert property (regs_sat && !sat_clear_write |=> regs_sat)
  else $error("lat_regs: SAT fell without a write of one");

  a_sat_rise :
  assert property (!regs_sat && !sat_set |=> !regs_sat)
  else $error("lat_regs: SAT rose without a saturation pulse");

  a_sat_clear :
  assert property (sat_clear_write && !sat_set |=> !regs_sat)
  else $error("lat_regs: a STATUS write of one without a pulse did not clear SAT");

  c_sat_set_and_clear :
  cover property (sat_set && sat_clear_write);

  c_locked_write :
  cover property (reg_wr_en && busy && wr_kind == KIND_K);

  c_partial_k_write :
  cover property (wr_ok && wr_kind == KIND_K && reg_wr_strb != 4'hF && reg_wr_strb != 4'h0);

endmodule

bind lat_regs lat_regs_chk #(
    .M    (M),
    .BIN  (BIN),
    .BK   (BK),
    .GUARD(GUARD),
    .BOUT (BOUT),
    .E    (E)
) u_lat_regs_chk (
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
    .bank_busy        (bank_busy),
    .eng_sat_s2       (eng_sat_s2),
    .out_sat_s3       (out_sat_s3),
    .regs_commit_start(regs_commit_start),
    .regs_shadow_k    (regs_shadow_k),
    .regs_sat         (regs_sat),
    .reg_wr_en        (reg_wr_en),
    .reg_wr_addr      (reg_wr_addr),
    .reg_wr_data      (reg_wr_data),
    .reg_wr_strb      (reg_wr_strb),
    .reg_wr_err       (reg_wr_err),
    .reg_rd_en        (reg_rd_en),
    .reg_rd_addr      (reg_rd_addr),
    .reg_rd_data      (reg_rd_data),
    .reg_rd_err       (reg_rd_err)
);

`default_nettype wire
