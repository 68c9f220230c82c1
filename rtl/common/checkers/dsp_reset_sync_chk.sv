// Checker of dsp_reset_sync: the internal reset follows an asserted arst_n at once, and
// releases only on a clock edge, on the second rising edge after arst_n rises.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module dsp_reset_sync_chk (
    input logic clk,
    input logic arst_n,
    input logic rst_n_sync
);

  // Both resets as plain nets, so that lint does not take the sampled uses below for a
  // synchronous use of the asynchronous resets.
  wire  chk_arst_low = !arst_n;
  wire  chk_sync_low = !rst_n_sync;

  // The synchronised reset as seen on the last falling edge: a release between a falling and
  // the next rising edge would be a release without a rising edge.
  logic chk_sync_low_at_fall;

  always_ff @(negedge clk) begin
    chk_sync_low_at_fall <= chk_sync_low;
  end

  // arst_n was low at some time since the previous rising edge, short pulses between two
  // edges included (a sampled value alone misses them).
  logic chk_arst_dip;

  always_ff @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      chk_arst_dip <= 1'b1;
    end else begin
      chk_arst_dip <= 1'b0;
    end
  end

  wire chk_arst_any = chk_arst_low || chk_arst_dip;

  a_assert_follows :
  assert property (@(posedge clk) chk_arst_low |-> chk_sync_low)
  else $error("dsp_reset_sync: internal reset released while arst_n is low");

  a_assert_follows_low_phase :
  assert property (@(negedge clk) chk_arst_low |-> chk_sync_low)
  else $error("dsp_reset_sync: internal reset released while arst_n is low");

  a_release_on_rising_edge :
  assert property (@(posedge clk) disable iff (chk_arst_any) $fell(
      chk_sync_low
  ) |-> !chk_sync_low_at_fall)
  else $error("dsp_reset_sync: internal reset released between clock edges");

  // The first edge of a cycle in which arst_n stayed high clocks the second flop: the
  // internal reset is high from the next edge on.
  a_release_two_edges :
  assert property (@(posedge clk) disable iff (chk_arst_any) $fell(
      chk_arst_any
  ) |-> chk_sync_low ##1 !chk_sync_low)
  else $error("dsp_reset_sync: internal reset not released on the second edge after arst_n");

  a_release_needs_arst_n :
  assert property (@(posedge clk) disable iff (chk_arst_any) $fell(
      chk_sync_low
  ) |-> !$past(
      chk_arst_any
  ))
  else $error("dsp_reset_sync: internal reset released less than two edges after arst_n");

  a_known :
  assert property (@(posedge clk) disable iff (chk_arst_low) !$isunknown(chk_sync_low))
  else $error("dsp_reset_sync: internal reset is X or Z");

  c_release :
  cover property (@(posedge clk) $fell(chk_sync_low));

  c_short_pulse :
  cover property (@(posedge clk) chk_arst_dip && !chk_arst_low);

endmodule

bind dsp_reset_sync dsp_reset_sync_chk u_dsp_reset_sync_chk (
    .clk       (clk),
    .arst_n    (arst_n),
    .rst_n_sync(rst_n_sync)
);

`default_nettype wire
