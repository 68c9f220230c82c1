// AXI4-Stream protocol checker for one VALID/READY/DATA channel. Instantiated by the bound
// checkers on every stream port; checks whichever side drives the channel.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module dsp_axis_chk #(
    parameter int DATA_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              valid,
    input logic              ready,
    input logic [DATA_W-1:0] data
);

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // A transfer once offered stays offered, unchanged, until it is taken.
  a_valid_held :
  assert property (valid && !ready |=> valid)
  else $error("AXI4-Stream: VALID dropped before the handshake");

  a_data_stable :
  assert property (valid && !ready |=> $stable(data))
  else $error("AXI4-Stream: DATA changed while VALID was high and READY low");

  a_valid_known :
  assert property (!$isunknown(valid))
  else $error("AXI4-Stream: VALID is X or Z out of reset");

  a_ready_known :
  assert property (!$isunknown(ready))
  else $error("AXI4-Stream: READY is X or Z out of reset");

  a_data_known :
  assert property (valid |-> !$isunknown(data))
  else $error("AXI4-Stream: DATA is X or Z while VALID is high");

  c_handshake :
  cover property (valid && ready);

  c_stall :
  cover property (valid && !ready);

  c_back_to_back :
  cover property ((valid && ready) ##1 (valid && ready));

endmodule

`default_nettype wire
