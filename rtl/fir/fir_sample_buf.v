// Sample buffer, the RAM wrapper of the core: the circular history of the last N input
// samples, one write port and L read ports. A flop array on purpose: L reads a cycle
// rule out a one-port macro, and it holds at most 4,096 bits. The read multiplexers take
// their addresses straight from the registers of fir_stream_ctl.
module fir_sample_buf #(
    parameter N      = 32,  // taps
    parameter BIN    = 8,   // input sample width, signed
    parameter BCOEFF = 12,  // tap width, signed
    parameter BACC   = 24,  // accumulator width
    parameter BOUT   = 12,  // output sample width, signed
    parameter L      = 4    // MAC lanes
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   ctl_buf_wr_en,
    input  wire [  $clog2(N)-1:0] ctl_buf_wr_addr,
    input  wire [        BIN-1:0] ctl_buf_wr_data,
    input  wire [L*$clog2(N)-1:0] ctl_buf_rd_addr_s1,
    output wire [      L*BIN-1:0] sbuf_rd_data_s1
);

  `include "fir_params.vh"

  localparam [FIR_AW-1:0] SBUF_SLOT_LAST = N[FIR_AW-1:0] - 1'b1;  // highest valid slot
  localparam [BIN-1:0] SBUF_ZERO = {BIN{1'b0}};

  reg     [BIN-1:0] sbuf_mem  [0:N-1];
  integer           sbuf_slot;

  // Reset to zero: after reset the filter history is zero. Written only on admission.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (sbuf_slot = 0; sbuf_slot < N; sbuf_slot = sbuf_slot + 1) begin
        sbuf_mem[sbuf_slot] <= SBUF_ZERO;
      end
    end else if (ctl_buf_wr_en) begin
      sbuf_mem[ctl_buf_wr_addr] <= ctl_buf_wr_data;
    end
  end

  // L read ports. When N is not a power of two, an address of N or more cannot occur; it
  // reads zero so that no unknown value can leave the buffer.
  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx = lane_idx + 1) begin : g_rd_port
      wire [FIR_AW-1:0] sbuf_rd_addr;
      reg  [   BIN-1:0] sbuf_rd_word;

      assign sbuf_rd_addr = ctl_buf_rd_addr_s1[lane_idx*FIR_AW+:FIR_AW];

      if (N == (1 << FIR_AW)) begin : g_full_range
        always @(*) begin
          sbuf_rd_word = sbuf_mem[sbuf_rd_addr];
        end
      end else begin : g_guarded
        always @(*) begin
          sbuf_rd_word = SBUF_ZERO;
          if (sbuf_rd_addr <= SBUF_SLOT_LAST) begin
            sbuf_rd_word = sbuf_mem[sbuf_rd_addr];
          end
        end
      end

      assign sbuf_rd_data_s1[lane_idx*BIN+:BIN] = sbuf_rd_word;
    end
  endgenerate

endmodule
