// Formal harness of lat_regs, the lattice register map on the dsp_axil_slave register port
// (whose channel rules formal/common/dsp_axil_slave proves): the error answer of every write
// and read from a decode on byte offsets, a reference model of the shadow K[1..M] built from
// the accepted writes (byte merge of the sign-extended image), the read data, the lock while
// BUSY, a refused write changing nothing, the commit start pulse, and the sticky SAT bit
// (set by any saturation pulse, cleared by a STATUS write of one, the pulse winning). The
// AXI master, bank_busy and the saturation pulses are free: no assumption but reset in the
// first cycle. Each assertion mirrors one in lat_regs_chk.
module lat_regs_formal #(
    parameter M     = 8,   // lattice stages
    parameter BIN   = 16,  // input sample width, signed
    parameter BK    = 16,  // reflection coefficient width, signed
    parameter GUARD = 3,   // integer headroom bits of the internal word
    parameter BOUT  = 16,  // output sample width, signed
    parameter E     = 1    // stage engines
) (
    input wire                                                       clk,
    input wire                                                       rst_n,
    input wire                                                       s_axil_awvalid,
    input wire [                                               11:0] s_axil_awaddr,
    input wire [                                                2:0] s_axil_awprot,
    input wire                                                       s_axil_wvalid,
    input wire [                                               31:0] s_axil_wdata,
    input wire [                                                3:0] s_axil_wstrb,
    input wire                                                       s_axil_bready,
    input wire                                                       s_axil_arvalid,
    input wire [                                               11:0] s_axil_araddr,
    input wire [                                                2:0] s_axil_arprot,
    input wire                                                       s_axil_rready,
    input wire                                                       bank_busy,
    input wire [(((M + E - 1) / E + M - 1) / ((M + E - 1) / E))-1:0] eng_sat_s2,
    input wire                                                       out_sat_s3
);

  `include "lat_params.vh"
  `include "lat_regs.vh"

  localparam K_BASE = 'h100;  // byte offset of K[1]
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  wire            s_axil_awready;
  wire            s_axil_wready;
  wire            s_axil_bvalid;
  wire [     1:0] s_axil_bresp;
  wire            s_axil_arready;
  wire            s_axil_rvalid;
  wire [    31:0] s_axil_rdata;
  wire [     1:0] s_axil_rresp;
  wire            regs_commit_start;
  wire [M*BK-1:0] regs_shadow_k;

  lat_regs #(
      .M    (M),
      .BIN  (BIN),
      .BK   (BK),
      .GUARD(GUARD),
      .BOUT (BOUT),
      .E    (E)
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
      .bank_busy        (bank_busy),
      .eng_sat_s2       (eng_sat_s2),
      .out_sat_s3       (out_sat_s3),
      .regs_commit_start(regs_commit_start),
      .regs_shadow_k    (regs_shadow_k)
  );

  // The register port between the slave and the map, and the sticky SAT bit, by
  // hierarchical reference (the checker is bound to the same signals).
  wire                  wr_en = dut.reg_wr_en;
  wire [LAT_WORD_W-1:0] wr_word = dut.reg_wr_addr;
  wire [          31:0] wr_data = dut.reg_wr_data;
  wire [           3:0] wr_strb = dut.reg_wr_strb;
  wire                  wr_err = dut.reg_wr_err;
  wire                  rd_en = dut.reg_rd_en;
  wire [LAT_WORD_W-1:0] rd_word = dut.reg_rd_addr;
  wire [          31:0] rd_data = dut.reg_rd_data;
  wire                  rd_err = dut.reg_rd_err;
  wire                  regs_sat = dut.regs_sat;

  // Reset is asserted in the first cycle; afterwards it is free.
  reg                   f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Decode on byte offsets, as in lat_regs_chk.
  // ---------------------------------------------------------------------------
  wire [13:0] wr_byte = {2'b00, wr_word, 2'b00};
  wire [13:0] rd_byte = {2'b00, rd_word, 2'b00};
  wire wr_is_status = wr_byte == 14'h000;
  wire wr_is_commit = wr_byte == 14'h004;
  wire wr_is_k = wr_byte >= K_BASE && wr_byte < K_BASE + 4 * M;
  wire rd_is_status = rd_byte == 14'h000;
  wire rd_is_commit = rd_byte == 14'h004;
  wire rd_is_k = rd_byte >= K_BASE && rd_byte < K_BASE + 4 * M;
  wire [13:0] wr_k_idx = (wr_byte - K_BASE) >> 2;  // m - 1
  wire [13:0] rd_k_idx = (rd_byte - K_BASE) >> 2;

  wire busy = regs_commit_start || bank_busy;
  wire exp_wr_err = !(wr_is_status || wr_is_commit || wr_is_k) ||
      ((wr_is_commit || wr_is_k) && busy);
  wire wr_ok = wr_en && !wr_err;
  wire sat_set = (|eng_sat_s2) || out_sat_s3;
  wire sat_clear_write = wr_ok && wr_is_status && wr_strb[0] && wr_data[LAT_STATUS_SAT];
  wire commit_write = wr_ok && wr_is_commit && wr_strb[0] && wr_data[LAT_COMMIT_START];

  // ---------------------------------------------------------------------------
  // Reference shadow bank: the old sign-extended 32-bit image with the strobed bytes
  // replaced, cut to BK bits, on every accepted write to K[m].
  // ---------------------------------------------------------------------------
  reg [M*BK-1:0] f_k;
  reg [BK-1:0] old_k;
  reg [BK-1:0] rd_k;
  reg [31:0] new_image;
  integer f_sel;
  integer f_byte;
  integer f_wr;

  always @(*) begin
    old_k = {BK{1'b0}};
    rd_k  = {BK{1'b0}};
    for (f_sel = 0; f_sel < M; f_sel = f_sel + 1) begin
      if (wr_k_idx == f_sel) begin
        old_k = f_k[f_sel*BK+:BK];
      end
      if (rd_k_idx == f_sel) begin
        rd_k = f_k[f_sel*BK+:BK];
      end
    end
    new_image = {{(32 - BK) {old_k[BK-1]}}, old_k};
    for (f_byte = 0; f_byte < 4; f_byte = f_byte + 1) begin
      if (wr_strb[f_byte]) begin
        new_image[f_byte*8+:8] = wr_data[f_byte*8+:8];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_k <= {M * BK{1'b0}};
    end else if (wr_ok && wr_is_k) begin
      for (f_wr = 0; f_wr < M; f_wr = f_wr + 1) begin
        if (wr_k_idx == f_wr) begin
          f_k[f_wr*BK+:BK] <= new_image[BK-1:0];
        end
      end
    end
  end

  wire [31:0] rd_status = ({31'd0, busy} << LAT_STATUS_BUSY) |
      ({31'd0, regs_sat} << LAT_STATUS_SAT);
  wire [31:0] rd_k_image = {{(32 - BK) {rd_k[BK-1]}}, rd_k};

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past.
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg f_prev_wr_en;
  reg f_prev_wr_err;
  reg f_prev_wr_k_ok;
  reg f_prev_busy;
  reg f_prev_start;
  reg f_prev_commit_write;
  reg f_prev_sat;
  reg f_prev_sat_set;
  reg f_prev_sat_clear;
  reg f_prev_locked_wr;
  reg [M*BK-1:0] f_prev_k;

  always @(posedge clk) begin
    f_prev_rst_n        <= rst_n;
    f_prev_wr_en        <= wr_en;
    f_prev_wr_err       <= wr_err;
    f_prev_wr_k_ok      <= wr_ok && wr_is_k;
    f_prev_busy         <= busy;
    f_prev_start        <= regs_commit_start;
    f_prev_commit_write <= commit_write;
    f_prev_sat          <= regs_sat;
    f_prev_sat_set      <= sat_set;
    f_prev_sat_clear    <= sat_clear_write;
    f_prev_locked_wr    <= wr_en && busy && wr_is_k;
    f_prev_k            <= regs_shadow_k;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      f_wr_err : assert (!wr_en || wr_err == exp_wr_err);
      f_rd_err : assert (!rd_en || rd_err == !(rd_is_status || rd_is_commit || rd_is_k));
      f_rd_err_data_zero : assert (!(rd_en && rd_err) || rd_data == 32'd0);
      f_rd_status : assert (!(rd_en && rd_is_status) || rd_data == rd_status);
      f_rd_commit_zero : assert (!(rd_en && rd_is_commit) || rd_data == 32'd0);
      f_rd_k_sign_ext : assert (!(rd_en && rd_is_k) || rd_data == rd_k_image);
      f_shadow_model : assert (regs_shadow_k == f_k);
    end
    if (f_live2) begin
      if (!f_prev_wr_k_ok) begin
        f_shadow_only_by_write : assert (regs_shadow_k == f_prev_k);
      end
      if (f_prev_busy) begin
        f_shadow_locked_while_busy : assert (regs_shadow_k == f_prev_k);
      end
      if (f_prev_wr_en && f_prev_wr_err) begin
        f_err_changes_nothing :
        assert (regs_shadow_k == f_prev_k && !regs_commit_start && (regs_sat || !f_prev_sat));
      end
      f_commit_start : assert (regs_commit_start == f_prev_commit_write);
      if (regs_commit_start) begin
        f_commit_not_busy : assert (!f_prev_busy);
        f_commit_with_bvalid : assert (f_prev_wr_en && s_axil_bvalid && s_axil_bresp == RESP_OKAY);
      end
      if (f_prev_sat_set) begin
        f_sat_set : assert (regs_sat);
      end
      if (f_prev_sat && !f_prev_sat_clear) begin
        f_sat_hold : assert (regs_sat);
      end
      if (!f_prev_sat && !f_prev_sat_set) begin
        f_sat_rise : assert (!regs_sat);
      end
      if (f_prev_sat_clear && !f_prev_sat_set) begin
        f_sat_clear : assert (!regs_sat);
      end
    end
    if (f_live && !f_prev_rst_n) begin
      f_idle_at_release : assert (!regs_commit_start && !regs_sat);
    end
  end

  // Reachability (cover task): a commit start, a locked K write answered SLVERR on the bus,
  // a partial K write, SAT set and cleared in one cycle (SAT stays), SAT cleared, an unmapped
  // read, STATUS read while BUSY, and a write and a read waiting behind the ones in flight.
  always @(*) begin
    if (f_live) begin
      c_commit : cover (regs_commit_start);
      c_locked_slverr :
      cover (f_live2 && f_prev_locked_wr && s_axil_bvalid && s_axil_bresp == RESP_SLVERR);
      c_partial_k_write : cover (wr_ok && wr_is_k && wr_strb != 4'hF && wr_strb != 4'h0);
      c_sat_set_and_clear : cover (sat_set && sat_clear_write);
      c_sat_cleared : cover (f_live2 && f_prev_sat && !regs_sat);
      c_unmapped_read : cover (rd_en && rd_err);
      c_status_busy : cover (rd_en && rd_is_status && busy);
      c_aw_held : cover (dut.u_axil_slave.slv_aw_full && dut.u_axil_slave.slv_w_full);
      c_ar_held : cover (dut.u_axil_slave.slv_ar_full && s_axil_rvalid);
    end
  end

endmodule
