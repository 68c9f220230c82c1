// Checker of hbd_sample_buf: both arrays are zero after reset and change only in the written
// slot on an admission; admissions alternate even, odd from reset; the even writes walk the 2K
// slots in order and the odd pointer the K slots; every port reads the slot its address names
// and the centre port reads the oldest odd sample, o(m-K) (old data on a write).
`default_nettype none  // a misspelt bind connection must not become an implicit net
module hbd_sample_buf_chk #(
    parameter int NT     = 23,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BACC   = 40,
    parameter int BOUT   = 16,
    parameter int L      = 3
) (
    clk,
    rst_n,
    ctl_even_wr_en,
    ctl_even_wr_addr,
    ctl_odd_wr_en,
    ctl_odd_ptr,
    ctl_wr_data,
    ctl_rd_addr_a_s1,
    ctl_rd_addr_b_s1,
    sbuf_rd_a_s1,
    sbuf_rd_b_s1,
    sbuf_centre_s1,
    sbuf_even_mem,
    sbuf_odd_mem
);

  `include "hbd_params.vh"

  input logic clk;
  input logic rst_n;
  input logic ctl_even_wr_en;
  input logic [HBD_EW-1:0] ctl_even_wr_addr;
  input logic ctl_odd_wr_en;
  input logic [HBD_OW-1:0] ctl_odd_ptr;
  input logic [BIN-1:0] ctl_wr_data;
  input logic [L*HBD_EW-1:0] ctl_rd_addr_a_s1;
  input logic [L*HBD_EW-1:0] ctl_rd_addr_b_s1;
  input logic [L*BIN-1:0] sbuf_rd_a_s1;
  input logic [L*BIN-1:0] sbuf_rd_b_s1;
  input logic [BIN-1:0] sbuf_centre_s1;
  input logic [BIN-1:0] sbuf_even_mem[0:HBD_EVEN_N-1];
  input logic [BIN-1:0] sbuf_odd_mem[0:HBD_KC-1];

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int EVEN_N = HBD_EVEN_N;
  localparam int ODD_N = HBD_KC;

  // Reference arrays, the expected write slots, the phase of the next admission and the odd
  // history as a shift register (index 0 the newest): its last word is o(m-K).
  logic [BIN-1:0] chk_even[0:EVEN_N-1];
  logic [BIN-1:0] chk_odd[0:ODD_N-1];
  logic [BIN-1:0] chk_odd_hist[0:ODD_N-1];
  logic [HBD_EW-1:0] chk_even_next;
  logic [HBD_OW-1:0] chk_odd_next;
  logic chk_phase_odd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < EVEN_N; slot++) begin
        chk_even[slot] <= '0;
      end
      for (int slot = 0; slot < ODD_N; slot++) begin
        chk_odd[slot] <= '0;
        chk_odd_hist[slot] <= '0;
      end
      chk_even_next <= '0;
      chk_odd_next  <= '0;
      chk_phase_odd <= 1'b0;
    end else begin
      if (ctl_even_wr_en) begin
        if (int'(ctl_even_wr_addr) < EVEN_N) begin
          chk_even[ctl_even_wr_addr] <= ctl_wr_data;
        end
        chk_even_next <= (int'(chk_even_next) == EVEN_N - 1) ? '0 : chk_even_next + 1'b1;
        chk_phase_odd <= 1'b1;
      end
      if (ctl_odd_wr_en) begin
        if (int'(ctl_odd_ptr) < ODD_N) begin
          chk_odd[ctl_odd_ptr] <= ctl_wr_data;
        end
        chk_odd_hist[0] <= ctl_wr_data;
        for (int slot = 1; slot < ODD_N; slot++) begin
          chk_odd_hist[slot] <= chk_odd_hist[slot-1];
        end
        chk_odd_next  <= (int'(chk_odd_next) == ODD_N - 1) ? '0 : chk_odd_next + 1'b1;
        chk_phase_odd <= 1'b0;
      end
    end
  end

  // Per-slot write strobes and flat copies of the arrays, at module level: Verilator samples
  // nets declared inside generate blocks wrongly in concurrent assertions.
  logic [EVEN_N-1:0] chk_even_written;
  logic [ODD_N-1:0] chk_odd_written;
  logic [EVEN_N*BIN-1:0] chk_even_flat;
  logic [ODD_N*BIN-1:0] chk_odd_flat;

  always_comb begin
    for (int slot = 0; slot < EVEN_N; slot++) begin
      chk_even_written[slot] = ctl_even_wr_en && int'(ctl_even_wr_addr) == slot;
      chk_even_flat[slot*BIN+:BIN] = sbuf_even_mem[slot];
    end
    for (int slot = 0; slot < ODD_N; slot++) begin
      chk_odd_written[slot] = ctl_odd_wr_en && int'(ctl_odd_ptr) == slot;
      chk_odd_flat[slot*BIN+:BIN] = sbuf_odd_mem[slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Admission: one sample an edge, even first after reset, then strictly
  // alternating (the phase survives any stall or gap); writes in slot order.
  // ---------------------------------------------------------------------------
  a_one_write :
  assert property (!(ctl_even_wr_en && ctl_odd_wr_en))
  else $error("hbd_sample_buf: even and odd write on the same edge");

  a_even_in_phase :
  assert property (ctl_even_wr_en |-> !chk_phase_odd)
  else $error("hbd_sample_buf: even write where the next admission is odd");

  a_odd_in_phase :
  assert property (ctl_odd_wr_en |-> chk_phase_odd)
  else $error("hbd_sample_buf: odd write where the next admission is even");

  a_even_order :
  assert property (ctl_even_wr_en |-> ctl_even_wr_addr == chk_even_next)
  else $error("hbd_sample_buf: even write not at the next slot of the 2K-slot ring");

  a_odd_ptr :
  assert property (ctl_odd_ptr == chk_odd_next)
  else $error("hbd_sample_buf: odd pointer is not the count of odd writes modulo K");

  // ---------------------------------------------------------------------------
  // Arrays: zero after reset, a slot changes only when written, and takes the
  // admitted sample.
  // ---------------------------------------------------------------------------
  genvar slot_idx;
  generate
    for (slot_idx = 0; slot_idx < EVEN_N; slot_idx++) begin : g_even_slot
      a_hold :
      assert property (!chk_even_written[slot_idx] |=> $stable(chk_even_flat[slot_idx*BIN+:BIN]))
      else $error("hbd_sample_buf: even slot %0d changed without a write to it", slot_idx);

      a_write :
      assert property (chk_even_written[slot_idx] |=> chk_even_flat[slot_idx*BIN+:BIN] == $past(
          ctl_wr_data
      ))
      else $error("hbd_sample_buf: even slot %0d does not hold the written sample", slot_idx);

      a_reset :
      assert property ($fell(chk_in_reset) |-> chk_even_flat[slot_idx*BIN+:BIN] == '0)
      else $error("hbd_sample_buf: even slot %0d not zero after reset", slot_idx);
    end

    for (slot_idx = 0; slot_idx < ODD_N; slot_idx++) begin : g_odd_slot
      a_hold :
      assert property (!chk_odd_written[slot_idx] |=> $stable(chk_odd_flat[slot_idx*BIN+:BIN]))
      else $error("hbd_sample_buf: odd slot %0d changed without a write to it", slot_idx);

      a_write :
      assert property (chk_odd_written[slot_idx] |=> chk_odd_flat[slot_idx*BIN+:BIN] == $past(
          ctl_wr_data
      ))
      else $error("hbd_sample_buf: odd slot %0d does not hold the written sample", slot_idx);

      a_reset :
      assert property ($fell(chk_in_reset) |-> chk_odd_flat[slot_idx*BIN+:BIN] == '0)
      else $error("hbd_sample_buf: odd slot %0d not zero after reset", slot_idx);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read ports: registered addresses stay inside the ring, each port returns the
  // slot it names, and the centre port returns o(m-K) whatever the pointer's
  // implementation (zero while fewer than K odd samples have arrived).
  // ---------------------------------------------------------------------------
  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx++) begin : g_lane
      a_addr_a_range :
      assert property (int'(ctl_rd_addr_a_s1[lane_idx*HBD_EW+:HBD_EW]) < EVEN_N)
      else $error("hbd_sample_buf: lane %0d port a address outside the even ring", lane_idx);

      a_addr_b_range :
      assert property (int'(ctl_rd_addr_b_s1[lane_idx*HBD_EW+:HBD_EW]) < EVEN_N)
      else $error("hbd_sample_buf: lane %0d port b address outside the even ring", lane_idx);

      a_read_a :
      assert property (int'(ctl_rd_addr_a_s1[lane_idx*HBD_EW+:HBD_EW]) < EVEN_N |->
              sbuf_rd_a_s1[lane_idx*BIN+:BIN] == chk_even[ctl_rd_addr_a_s1[lane_idx*HBD_EW+:HBD_EW]])
      else $error("hbd_sample_buf: lane %0d port a data is not the addressed slot", lane_idx);

      a_read_b :
      assert property (int'(ctl_rd_addr_b_s1[lane_idx*HBD_EW+:HBD_EW]) < EVEN_N |->
              sbuf_rd_b_s1[lane_idx*BIN+:BIN] == chk_even[ctl_rd_addr_b_s1[lane_idx*HBD_EW+:HBD_EW]])
      else $error("hbd_sample_buf: lane %0d port b data is not the addressed slot", lane_idx);
    end
  endgenerate

  a_even_wr_range :
  assert property (ctl_even_wr_en |-> int'(ctl_even_wr_addr) < EVEN_N)
  else $error("hbd_sample_buf: even write address outside the ring");

  a_odd_ptr_range :
  assert property (int'(ctl_odd_ptr) < ODD_N)
  else $error("hbd_sample_buf: odd pointer outside the K-slot line");

  a_read_centre :
  assert property (int'(ctl_odd_ptr) < ODD_N |-> sbuf_centre_s1 == chk_odd[ctl_odd_ptr])
  else $error("hbd_sample_buf: centre data is not the slot the odd pointer names");

  a_centre_oldest :
  assert property (sbuf_centre_s1 == chk_odd_hist[ODD_N-1])
  else $error("hbd_sample_buf: centre data is not the odd sample K odd samples back");

  c_even_wrap :
  cover property (ctl_even_wr_en && int'(ctl_even_wr_addr) == EVEN_N - 1);

  c_odd_wrap :
  cover property (ctl_odd_wr_en && int'(ctl_odd_ptr) == ODD_N - 1);

  // The centre port reads the slot being written: the old sample must come out.
  c_centre_read_during_write :
  cover property (ctl_odd_wr_en && sbuf_centre_s1 != ctl_wr_data);

  // A gap with the odd sample pending: the phase is held across it.
  c_gap_before_odd :
  cover property (chk_phase_odd && !ctl_odd_wr_en);

endmodule

bind hbd_sample_buf hbd_sample_buf_chk #(
    .NT    (NT),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_hbd_sample_buf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctl_even_wr_en  (ctl_even_wr_en),
    .ctl_even_wr_addr(ctl_even_wr_addr),
    .ctl_odd_wr_en   (ctl_odd_wr_en),
    .ctl_odd_ptr     (ctl_odd_ptr),
    .ctl_wr_data     (ctl_wr_data),
    .ctl_rd_addr_a_s1(ctl_rd_addr_a_s1),
    .ctl_rd_addr_b_s1(ctl_rd_addr_b_s1),
    .sbuf_rd_a_s1    (sbuf_rd_a_s1),
    .sbuf_rd_b_s1    (sbuf_rd_b_s1),
    .sbuf_centre_s1  (sbuf_centre_s1),
    .sbuf_even_mem   (sbuf_even_mem),
    .sbuf_odd_mem    (sbuf_odd_mem)
);

`default_nettype wire
