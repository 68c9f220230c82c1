// Two-entry skid buffer for a valid/ready stream. in_ready, out_valid and out_data come
// straight from flops, so no path runs combinationally from one side to the other, and
// one push and one pop per cycle are sustained. The data registers load only on a push
// or on a pop that moves the second entry forward.
module dsp_skid_buf #(
    parameter WIDTH = 8  // payload width
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  // Occupancy, encoded as {out_valid, in_ready} so both handshake outputs are state bits.
  // SKID_RESET is left on the first edge after reset: in_ready rises one edge after the
  // internal reset releases.
  localparam [1:0] SKID_RESET = 2'b00;  // empty, not yet ready
  localparam [1:0] SKID_EMPTY = 2'b01;  // no entry
  localparam [1:0] SKID_ONE = 2'b11;  // head entry valid
  localparam [1:0] SKID_TWO = 2'b10;  // head and second entry valid, full

  reg  [      1:0] skid_state;
  reg  [      1:0] skid_state_nxt;
  reg  [WIDTH-1:0] skid_head_data;  // oldest entry
  reg  [WIDTH-1:0] skid_second_data;  // entry behind the head, valid in SKID_TWO
  wire             skid_push;
  wire             skid_pop;
  wire             skid_head_load;
  wire             skid_second_load;
  wire [WIDTH-1:0] skid_head_nxt;

  assign in_ready  = skid_state[0];
  assign out_valid = skid_state[1];
  assign out_data  = skid_head_data;

  assign skid_push = in_valid && in_ready;
  assign skid_pop  = out_valid && out_ready;

  always @(*) begin
    skid_state_nxt = skid_state;
    case (skid_state)
      SKID_RESET: skid_state_nxt = SKID_EMPTY;
      SKID_EMPTY: begin
        if (skid_push) begin
          skid_state_nxt = SKID_ONE;
        end
      end
      SKID_ONE: begin
        if (skid_push && !skid_pop) begin
          skid_state_nxt = SKID_TWO;
        end else if (skid_pop && !skid_push) begin
          skid_state_nxt = SKID_EMPTY;
        end
      end
      default: begin  // SKID_TWO: no push possible while full
        if (skid_pop) begin
          skid_state_nxt = SKID_ONE;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_state <= SKID_RESET;
    end else begin
      skid_state <= skid_state_nxt;
    end
  end

  // The head takes the incoming word when the buffer is empty or the head leaves in the
  // same cycle; it takes the second entry when a pop leaves the buffer with one entry.
  assign skid_head_load = (skid_push && (skid_state == SKID_EMPTY || skid_pop)) ||
                          (skid_pop && skid_state == SKID_TWO);
  assign skid_head_nxt = (skid_state == SKID_TWO) ? skid_second_data : in_data;
  assign skid_second_load = skid_push && !skid_pop && skid_state == SKID_ONE;

  // Datapath registers: no reset, qualified by the state.
  always @(posedge clk) begin
    if (skid_head_load) begin
      skid_head_data <= skid_head_nxt;
    end
    if (skid_second_load) begin
      skid_second_data <= in_data;
    end
  end

endmodule
