// Output stage of the CIC decimator: takes SHIFT at the channel-0 word of every output frame,
// adds 2^(SHIFT-1) one bit wider than the comb word (round half up, no wrap), then shifts
// arithmetically and saturates to BOUT bits, flagging every clamped word for the sticky SAT.
module cic_round #(
    parameter ORDER = 5,   // integrator and comb stages
    parameter D     = 1,   // differential delay of the combs
    parameter RMAX  = 64,  // largest decimation ratio
    parameter BIN   = 4,   // input width; 1 = one-bit modulator stream
    parameter BOUT  = 24,  // output width
    parameter NCH   = 1    // time-interleaved channels
) (
    clk,
    rst_n,
    frm_advance,
    regs_shift,
    in_valid_s0,
    in_chan_s0,
    in_data_s0,
    rnd_valid_r2,
    rnd_last_r2,
    rnd_data_r2,
    rnd_sat
);

  `include "cic_params.vh"

  input wire clk;
  input wire rst_n;
  input wire frm_advance;
  input wire [CIC_SHW-1:0] regs_shift;
  // the last comb's output
  input wire in_valid_s0;
  input wire [CIC_CW-1:0] in_chan_s0;
  input wire [CIC_BREG-1:0] in_data_s0;
  // result into the output buffer
  output reg rnd_valid_r2;
  output reg rnd_last_r2;
  output reg [CIC_MW-1:0] rnd_data_r2;
  output reg rnd_sat;

  localparam [CIC_CW-1:0] RND_CHAN_FIRST = {CIC_CW{1'b0}};
  localparam [CIC_CW-1:0] RND_CHAN_LAST = CIC_CHAN_LAST[CIC_CW-1:0];
  localparam [CIC_SHW-1:0] RND_SHIFT_ZERO = {CIC_SHW{1'b0}};
  localparam [CIC_SHW-1:0] RND_SHIFT_ONE = 1;
  localparam [CIC_SHW-1:0] RND_SHIFT_RST = CIC_SHIFT_RST[CIC_SHW-1:0];
  localparam [CIC_SUM_W-1:0] RND_SUM_ONE = 1;
  localparam [BOUT-1:0] RND_OUT_MAX = {1'b0, {(BOUT - 1) {1'b1}}};
  localparam [BOUT-1:0] RND_OUT_MIN = {1'b1, {(BOUT - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Round (_r1): SHIFT is taken from the register file at the first word of an
  // output frame and held for the rest of the frame.
  // ---------------------------------------------------------------------------
  reg rnd_valid_r1;
  reg rnd_last_r1;
  reg [CIC_SHW-1:0] rnd_shift_r1;
  reg [CIC_SUM_W-1:0] rnd_sum_r1;

  wire rnd_load_s0 = frm_advance && in_valid_s0;
  wire [CIC_SHW-1:0] rnd_shift_s0 = (in_chan_s0 == RND_CHAN_FIRST) ? regs_shift : rnd_shift_r1;
  wire [CIC_SUM_W-1:0] rnd_half_s0 = (rnd_shift_s0 == RND_SHIFT_ZERO) ? {CIC_SUM_W{1'b0}} :
      (RND_SUM_ONE << (rnd_shift_s0 - RND_SHIFT_ONE));
  wire [CIC_SUM_W-1:0] rnd_sum_s0 = {in_data_s0[CIC_BREG-1], in_data_s0} + rnd_half_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rnd_valid_r1 <= 1'b0;
      rnd_shift_r1 <= RND_SHIFT_RST;
    end else begin
      if (frm_advance) begin
        rnd_valid_r1 <= in_valid_s0;
      end
      if (rnd_load_s0) begin
        rnd_shift_r1 <= rnd_shift_s0;
      end
    end
  end

  always @(posedge clk) begin
    if (rnd_load_s0) begin
      rnd_last_r1 <= (in_chan_s0 == RND_CHAN_LAST);
      rnd_sum_r1  <= rnd_sum_s0;
    end
  end

  // ---------------------------------------------------------------------------
  // Shift and saturate (_r2): the shifted sum fits BOUT bits when every bit
  // from BOUT-1 up is a copy of the sign.
  // ---------------------------------------------------------------------------
  wire rnd_load_r1 = frm_advance && rnd_valid_r1;
  wire [CIC_SUM_W-1:0] rnd_shifted_r1 = $signed(rnd_sum_r1) >>> rnd_shift_r1;
  wire [CIC_SUM_W-BOUT:0] rnd_high_r1 = rnd_shifted_r1[CIC_SUM_W-1:BOUT-1];
  wire rnd_fits_r1 = (&rnd_high_r1) || !(|rnd_high_r1);
  wire [BOUT-1:0] rnd_clamp_r1 = rnd_shifted_r1[CIC_SUM_W-1] ? RND_OUT_MIN : RND_OUT_MAX;
  wire [BOUT-1:0] rnd_y_r1 = rnd_fits_r1 ? rnd_shifted_r1[BOUT-1:0] : rnd_clamp_r1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rnd_valid_r2 <= 1'b0;
      rnd_sat      <= 1'b0;
    end else begin
      rnd_sat <= rnd_load_r1 && !rnd_fits_r1;
      if (frm_advance) begin
        rnd_valid_r2 <= rnd_valid_r1;
      end
    end
  end

  generate
    if (CIC_MW > BOUT) begin : g_sign_ext
      always @(posedge clk) begin
        if (rnd_load_r1) begin
          rnd_last_r2 <= rnd_last_r1;
          rnd_data_r2 <= {{(CIC_MW - BOUT) {rnd_y_r1[BOUT-1]}}, rnd_y_r1};
        end
      end
    end else begin : g_no_ext
      always @(posedge clk) begin
        if (rnd_load_r1) begin
          rnd_last_r2 <= rnd_last_r1;
          rnd_data_r2 <= rnd_y_r1;
        end
      end
    end
  endgenerate

endmodule
