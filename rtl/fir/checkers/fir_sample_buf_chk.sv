// Checker of fir_sample_buf: the array is zero after reset and changes only in the written
// slot, and every lane reads the slot its registered address names (old data on a write).
`default_nettype none  // a misspelt bind connection must not become an implicit net
module fir_sample_buf_chk #(
    parameter int N      = 32,
    parameter int BIN    = 8,
    parameter int BCOEFF = 12,
    parameter int BACC   = 24,
    parameter int BOUT   = 12,
    parameter int L      = 4
) (
    clk,
    rst_n,
    ctl_buf_wr_en,
    ctl_buf_wr_addr,
    ctl_buf_wr_data,
    ctl_buf_rd_addr_s1,
    sbuf_rd_data_s1,
    sbuf_mem
);

  `include "fir_params.vh"

  input logic clk;
  input logic rst_n;
  input logic ctl_buf_wr_en;
  input logic [FIR_AW-1:0] ctl_buf_wr_addr;
  input logic [BIN-1:0] ctl_buf_wr_data;
  input logic [L*FIR_AW-1:0] ctl_buf_rd_addr_s1;
  input logic [L*BIN-1:0] sbuf_rd_data_s1;
  input logic [BIN-1:0] sbuf_mem[0:N-1];

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // Reference sample history.
  logic [BIN-1:0] chk_mem[0:N-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < N; slot++) begin
        chk_mem[slot] <= '0;
      end
    end else if (ctl_buf_wr_en && int'(ctl_buf_wr_addr) < N) begin
      chk_mem[ctl_buf_wr_addr] <= ctl_buf_wr_data;
    end
  end

  // Per-slot write strobes and a flat copy of the array, at module level: Verilator samples
  // nets declared inside generate blocks wrongly in concurrent assertions.
  logic [N-1:0] chk_slot_written;
  logic [N*BIN-1:0] chk_mem_flat;

  always_comb begin
    for (int slot = 0; slot < N; slot++) begin
      chk_slot_written[slot] = ctl_buf_wr_en && int'(ctl_buf_wr_addr) == slot;
      chk_mem_flat[slot*BIN+:BIN] = sbuf_mem[slot];
    end
  end

  genvar slot_idx;
  generate
    for (slot_idx = 0; slot_idx < N; slot_idx++) begin : g_slot
      a_slot_hold :
      assert property (!chk_slot_written[slot_idx] |=> $stable(chk_mem_flat[slot_idx*BIN+:BIN]))
      else $error("fir_sample_buf: slot %0d changed without a write to it", slot_idx);

      a_slot_write :
      assert property (chk_slot_written[slot_idx] |=> chk_mem_flat[slot_idx*BIN+:BIN] == $past(
          ctl_buf_wr_data
      ))
      else $error("fir_sample_buf: slot %0d does not hold the written sample", slot_idx);

      a_slot_reset :
      assert property ($fell(chk_in_reset) |-> chk_mem_flat[slot_idx*BIN+:BIN] == '0)
      else $error("fir_sample_buf: slot %0d not zero after reset", slot_idx);
    end
  endgenerate

  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx++) begin : g_lane
      a_read :
      assert property (int'(ctl_buf_rd_addr_s1[lane_idx*FIR_AW+:FIR_AW]) < N |->
              sbuf_rd_data_s1[lane_idx*BIN+:BIN] == chk_mem[ctl_buf_rd_addr_s1[lane_idx*FIR_AW+:FIR_AW]])
      else $error("fir_sample_buf: lane %0d read data is not the addressed slot", lane_idx);

      c_read_during_write :
      cover property (ctl_buf_wr_en && ctl_buf_rd_addr_s1[lane_idx*FIR_AW+:FIR_AW] == ctl_buf_wr_addr);
    end
  endgenerate

  c_write_last_slot :
  cover property (ctl_buf_wr_en && int'(ctl_buf_wr_addr) == N - 1);

endmodule

bind fir_sample_buf fir_sample_buf_chk #(
    .N     (N),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_fir_sample_buf_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_buf_wr_en     (ctl_buf_wr_en),
    .ctl_buf_wr_addr   (ctl_buf_wr_addr),
    .ctl_buf_wr_data   (ctl_buf_wr_data),
    .ctl_buf_rd_addr_s1(ctl_buf_rd_addr_s1),
    .sbuf_rd_data_s1   (sbuf_rd_data_s1),
    .sbuf_mem          (sbuf_mem)
);

`default_nettype wire
