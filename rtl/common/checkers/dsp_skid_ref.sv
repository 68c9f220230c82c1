// Reference model of a two-entry FIFO rebuilt from its handshakes: the occupancy and the two
// entries, oldest in entry 0. Shared by dsp_skid_buf_chk and its formal harness, and used by
// dsp_axil_slave_chk for the queues of accepted requests.
`default_nettype none  // a misspelt connection must not become an implicit net
module dsp_skid_ref #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic             pop,
    input  logic [WIDTH-1:0] in_data,
    output logic [      1:0] ref_count,
    output logic [WIDTH-1:0] ref_entry0,
    output logic [WIDTH-1:0] ref_entry1
);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_count <= 2'd0;
    end else begin
      ref_count <= ref_count + {1'b0, push} - {1'b0, pop};
    end
  end

  // Entries carry no reset: the occupancy qualifies them.
  always @(posedge clk) begin
    if (pop) begin
      ref_entry0 <= ref_entry1;
    end
    if (push) begin
      if (ref_count == 2'd0 || (ref_count == 2'd1 && pop)) begin
        ref_entry0 <= in_data;
      end else begin
        ref_entry1 <= in_data;
      end
    end
  end

endmodule

`default_nettype wire
