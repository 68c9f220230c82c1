// Checker of cic_integrator: only the addressed channel's state word changes, to the old word
// plus the input, and only on advance with a valid input; the clear zeroes every word; the
// stage output carries the new word and holds while advance is low.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module cic_integrator_chk #(
    parameter int ORDER = 5,
    parameter int D     = 1,
    parameter int RMAX  = 64,
    parameter int BIN   = 4,
    parameter int BOUT  = 24,
    parameter int NCH   = 1
) (
    clk,
    rst_n,
    frm_advance,
    frm_clear,
    in_valid_s0,
    in_chan_s0,
    in_data_s0,
    intg_valid_s1,
    intg_chan_s1,
    intg_data_s1,
    intg_state
);

  `include "cic_params.vh"

  input logic clk;
  input logic rst_n;
  input logic frm_advance;
  input logic frm_clear;
  input logic in_valid_s0;
  input logic [CIC_CW-1:0] in_chan_s0;
  input logic [CIC_BREG-1:0] in_data_s0;
  input logic intg_valid_s1;
  input logic [CIC_CW-1:0] intg_chan_s1;
  input logic [CIC_BREG-1:0] intg_data_s1;
  input logic [NCH*CIC_BREG-1:0] intg_state;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  wire load = frm_advance && in_valid_s0;
  // One load flag per channel, at module scope.
  logic [NCH-1:0] chan_load;
  always_comb begin
    for (int chan = 0; chan < NCH; chan++) begin
      chan_load[chan] = load && int'(in_chan_s0) == chan;
    end
  end

  a_chan_range :
  assert property (in_valid_s0 |-> int'(in_chan_s0) < NCH)
  else $error("cic_integrator: input channel not below NCH");

  a_no_load_on_clear :
  assert property (frm_clear |-> !in_valid_s0)
  else $error("cic_integrator: a sample arrived during the clear");

  genvar chan_idx;
  generate
    for (chan_idx = 0; chan_idx < NCH; chan_idx++) begin : g_word
      // The state word is named by its slice in every sampled-value function: Verilator
      // samples a generate-local net wrongly, so none is used.

      a_word_hold :
      assert property (!(chan_load[chan_idx]) && !frm_clear |=> $stable(
          intg_state[chan_idx*CIC_BREG+:CIC_BREG]
      ))
      else $error("cic_integrator: word of channel %0d changed alone", chan_idx);

      a_word_add :
      assert property (chan_load[chan_idx] && !frm_clear |=> intg_state[chan_idx*CIC_BREG+:CIC_BREG] ==
          CIC_BREG'($past(
          intg_state[chan_idx*CIC_BREG+:CIC_BREG]
      ) + $past(
          in_data_s0
      )))
      else $error("cic_integrator: state word of channel %0d is not old word + input", chan_idx);

      a_word_clear :
      assert property (frm_clear |=> intg_state[chan_idx*CIC_BREG+:CIC_BREG] == '0)
      else $error("cic_integrator: clear did not zero channel %0d", chan_idx);
    end
  endgenerate

  a_out_hold :
  assert property (!frm_advance |=> $stable(
      intg_valid_s1
  ) && $stable(
      intg_data_s1
  ) && $stable(
      intg_chan_s1
  ))
  else $error("cic_integrator: stage output changed while advance was low");

  a_out_follows :
  assert property (load |=> intg_valid_s1 && intg_chan_s1 == $past(
      in_chan_s0
  ) && intg_data_s1 == intg_state[int'(intg_chan_s1)*CIC_BREG+:CIC_BREG])
  else $error("cic_integrator: stage output is not the new state word of its channel");

  a_payload_hold :
  assert property (!load |=> $stable(intg_data_s1) && $stable(intg_chan_s1))
  else $error("cic_integrator: output payload loaded without a sample");

  c_wrap :
  cover property (load && in_data_s0[CIC_BREG-1] == 1'b0 && intg_data_s1[CIC_BREG-1] == 1'b0 ##1
      intg_data_s1[CIC_BREG-1] == 1'b1);

  c_same_chan_back_to_back :
  cover property (load ##1 load && in_chan_s0 == intg_chan_s1);

endmodule

bind cic_integrator cic_integrator_chk #(
    .ORDER(ORDER),
    .D    (D),
    .RMAX (RMAX),
    .BIN  (BIN),
    .BOUT (BOUT),
    .NCH  (NCH)
) u_cic_integrator_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frm_advance  (frm_advance),
    .frm_clear    (frm_clear),
    .in_valid_s0  (in_valid_s0),
    .in_chan_s0   (in_chan_s0),
    .in_data_s0   (in_data_s0),
    .intg_valid_s1(intg_valid_s1),
    .intg_chan_s1 (intg_chan_s1),
    .intg_data_s1 (intg_data_s1),
    .intg_state   (intg_state)
);

`default_nettype wire
