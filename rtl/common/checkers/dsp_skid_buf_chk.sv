// Checker of dsp_skid_buf: a two-entry FIFO whose occupancy is rebuilt from the handshakes.
// in_ready and out_valid must follow the occupancy, and out_data must be the oldest entry.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module dsp_skid_buf_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [1:0] DEPTH = 2'd2;

  wire              push = in_valid && in_ready;
  wire              pop = out_valid && out_ready;

  // Reference FIFO: occupancy and the two entries, oldest in slot 0.
  logic [      1:0] chk_count;
  logic [WIDTH-1:0] chk_entry0;
  // The properties look at the head entry only; the second feeds the head on a pop.
  logic [WIDTH-1:0] unused_chk_entry1;

  dsp_skid_ref #(
      .WIDTH(WIDTH)
  ) u_ref (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .pop       (pop),
      .in_data   (in_data),
      .ref_count (chk_count),
      .ref_entry0(chk_entry0),
      .ref_entry1(unused_chk_entry1)
  );

  a_count_range :
  assert property (chk_count <= DEPTH)
  else $error("dsp_skid_buf: more than two entries");

  // in_ready comes from a flop that is low in reset, so it may rise one edge after the release.
  a_in_ready :
  assert property (!$fell(chk_in_reset) |-> in_ready == (chk_count < DEPTH))
  else $error("dsp_skid_buf: in_ready does not match fewer than two entries");

  a_no_push_when_full :
  assert property (in_ready |-> chk_count < DEPTH)
  else $error("dsp_skid_buf: in_ready high with two entries");

  a_out_valid :
  assert property (out_valid == (chk_count != 2'd0))
  else $error("dsp_skid_buf: out_valid does not match at least one entry");

  a_out_data :
  assert property (out_valid |-> out_data == chk_entry0)
  else $error("dsp_skid_buf: out_data is not the oldest entry");

  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("dsp_skid_buf: output changed while stalled");

  // Low-power contract: the head entry loads only on a push or when a pop moves the queue.
  a_head_gated :
  assert property (!push && !pop |=> $stable(out_data))
  else $error("dsp_skid_buf: output data changed without a push or a pop");

  a_empty_at_release :
  assert property ($fell(chk_in_reset) |-> !out_valid)
  else $error("dsp_skid_buf: not empty when reset releases");

  a_known :
  assert property (!$isunknown({in_ready, out_valid}))
  else $error("dsp_skid_buf: in_ready or out_valid is X or Z");

  c_full :
  cover property (chk_count == DEPTH);

  c_push_pop_one :
  cover property (chk_count == 2'd1 && push && pop);

  c_pop_full :
  cover property (chk_count == DEPTH && pop);

  c_push_blocked :
  cover property (in_valid && !in_ready);

endmodule

bind dsp_skid_buf dsp_skid_buf_chk #(
    .WIDTH(WIDTH)
) u_dsp_skid_buf_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

`default_nettype wire
