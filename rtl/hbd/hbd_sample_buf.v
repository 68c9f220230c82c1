// Sample memory of the half-band decimator: the even phase in a circular buffer of 2K slots
// with two read ports per lane (a: e(m-k), b: e(m-2K+1+k)), and the odd phase in a delay line
// of K slots whose write slot is also the centre read (the oldest odd sample). Flop arrays,
// written only on admission; the read multiplexers take their addresses from the registers of
// hbd_stream_ctl.
module hbd_sample_buf #(
    parameter NT     = 23,  // half-band taps, NT = 4K - 1
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // tap width, signed
    parameter BACC   = 40,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 3    // lanes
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
    sbuf_centre_s1
);

  `include "hbd_params.vh"

  input wire clk;
  input wire rst_n;
  // admission: an even sample to slot ctl_even_wr_addr, or an odd one to slot ctl_odd_ptr
  input wire ctl_even_wr_en;
  input wire [HBD_EW-1:0] ctl_even_wr_addr;
  input wire ctl_odd_wr_en;
  input wire [HBD_OW-1:0] ctl_odd_ptr;
  input wire [BIN-1:0] ctl_wr_data;
  // registered read addresses of the issued pass, lane j at [j*EW +: EW]
  input wire [L*HBD_EW-1:0] ctl_rd_addr_a_s1;
  input wire [L*HBD_EW-1:0] ctl_rd_addr_b_s1;
  // the two samples of every lane and the centre sample, lane j at [j*BIN +: BIN]
  output wire [L*BIN-1:0] sbuf_rd_a_s1;
  output wire [L*BIN-1:0] sbuf_rd_b_s1;
  output wire [BIN-1:0] sbuf_centre_s1;

  localparam [HBD_EW-1:0] SBUF_EVEN_LAST = HBD_EVEN_N[HBD_EW-1:0] - 1'b1;  // highest even slot
  localparam [HBD_OW-1:0] SBUF_ODD_LAST = HBD_KC[HBD_OW-1:0] - 1'b1;  // highest odd slot
  localparam SBUF_EVEN_FULL = (HBD_EVEN_N == (1 << HBD_EW));  // every address is a slot
  localparam SBUF_ODD_FULL = (HBD_KC == (1 << HBD_OW));
  localparam [BIN-1:0] SBUF_ZERO = {BIN{1'b0}};

  reg     [BIN-1:0] sbuf_even_mem [0:HBD_EVEN_N-1];
  reg     [BIN-1:0] sbuf_odd_mem  [    0:HBD_KC-1];
  integer           sbuf_even_idx;
  integer           sbuf_odd_idx;

  // Reset to zero: the history before x(0) is zero. Each array is written only on its
  // phase's admission, one slot a cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (sbuf_even_idx = 0; sbuf_even_idx < HBD_EVEN_N; sbuf_even_idx = sbuf_even_idx + 1) begin
        sbuf_even_mem[sbuf_even_idx] <= SBUF_ZERO;
      end
    end else if (ctl_even_wr_en) begin
      sbuf_even_mem[ctl_even_wr_addr] <= ctl_wr_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (sbuf_odd_idx = 0; sbuf_odd_idx < HBD_KC; sbuf_odd_idx = sbuf_odd_idx + 1) begin
        sbuf_odd_mem[sbuf_odd_idx] <= SBUF_ZERO;
      end
    end else if (ctl_odd_wr_en) begin
      sbuf_odd_mem[ctl_odd_ptr] <= ctl_wr_data;
    end
  end

  // 2L even read ports. When 2K is not a power of two an address of 2K or more cannot occur;
  // it reads zero so that no unknown value can leave the buffer.
  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx = lane_idx + 1) begin : g_rd_port
      wire [HBD_EW-1:0] sbuf_addr_a;
      wire [HBD_EW-1:0] sbuf_addr_b;

      assign sbuf_addr_a = ctl_rd_addr_a_s1[lane_idx*HBD_EW+:HBD_EW];
      assign sbuf_addr_b = ctl_rd_addr_b_s1[lane_idx*HBD_EW+:HBD_EW];

      if (SBUF_EVEN_FULL) begin : g_full_range
        assign sbuf_rd_a_s1[lane_idx*BIN+:BIN] = sbuf_even_mem[sbuf_addr_a];
        assign sbuf_rd_b_s1[lane_idx*BIN+:BIN] = sbuf_even_mem[sbuf_addr_b];
      end else begin : g_guarded
        assign sbuf_rd_a_s1[lane_idx*BIN+:BIN] = (sbuf_addr_a <= SBUF_EVEN_LAST) ?
                                                 sbuf_even_mem[sbuf_addr_a] : SBUF_ZERO;
        assign sbuf_rd_b_s1[lane_idx*BIN+:BIN] = (sbuf_addr_b <= SBUF_EVEN_LAST) ?
                                                 sbuf_even_mem[sbuf_addr_b] : SBUF_ZERO;
      end
    end
  endgenerate

  // Centre port: the slot the odd pointer names holds o(m-K), the oldest odd sample. On an
  // edge that writes o(m) there, the centre fetch takes the old value.
  generate
    if (SBUF_ODD_FULL) begin : g_centre_full_range
      assign sbuf_centre_s1 = sbuf_odd_mem[ctl_odd_ptr];
    end else begin : g_centre_guarded
      assign sbuf_centre_s1 = (ctl_odd_ptr <= SBUF_ODD_LAST) ? sbuf_odd_mem[ctl_odd_ptr] : SBUF_ZERO;
    end
  endgenerate

endmodule
