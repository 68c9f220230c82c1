// Checker of cic_comb: the output is the input minus the channel's oldest delay word; the
// delays of a channel move only with that channel's word of a decimated frame, or clear.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module cic_comb_chk #(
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
    comb_valid_s1,
    comb_chan_s1,
    comb_data_s1,
    comb_dly1_all,
    comb_dly2_all
);

  `include "cic_params.vh"

  input logic clk;
  input logic rst_n;
  input logic frm_advance;
  input logic frm_clear;
  input logic in_valid_s0;
  input logic [CIC_CW-1:0] in_chan_s0;
  input logic [CIC_BREG-1:0] in_data_s0;
  input logic comb_valid_s1;
  input logic [CIC_CW-1:0] comb_chan_s1;
  input logic [CIC_BREG-1:0] comb_data_s1;
  input logic [NCH*CIC_BREG-1:0] comb_dly1_all;
  input logic [NCH*CIC_BREG-1:0] comb_dly2_all;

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
  else $error("cic_comb: input channel not below NCH");

  genvar chan_idx;
  generate
    for (chan_idx = 0; chan_idx < NCH; chan_idx++) begin : g_chan
      // The delay words are named by their slices in every sampled-value function: Verilator
      // samples a generate-local net wrongly, so none is used.

      a_dly_hold :
      assert property (!(chan_load[chan_idx]) && !frm_clear |=> $stable(
          comb_dly1_all[chan_idx*CIC_BREG+:CIC_BREG]
      ) && $stable(
          comb_dly2_all[chan_idx*CIC_BREG+:CIC_BREG]
      ))
      else $error("cic_comb: delays of channel %0d moved alone", chan_idx);

      a_dly_shift :
      assert property (chan_load[chan_idx] && !frm_clear |=> comb_dly1_all[chan_idx*CIC_BREG+:CIC_BREG] == $past(
          in_data_s0
      ) && (D == 1 || comb_dly2_all[chan_idx*CIC_BREG+:CIC_BREG] == $past(
          comb_dly1_all[chan_idx*CIC_BREG+:CIC_BREG]
      )))
      else $error("cic_comb: delays of channel %0d did not shift in the input", chan_idx);

      a_diff :
      assert property (chan_load[chan_idx] |=> comb_data_s1 == CIC_BREG'($past(
          in_data_s0
      ) - $past(
          (D == 2) ? comb_dly2_all[chan_idx*CIC_BREG+:CIC_BREG] :
              comb_dly1_all[chan_idx*CIC_BREG+:CIC_BREG]
      )))
      else $error("cic_comb: output of channel %0d is not input minus the delayed word", chan_idx);

      a_dly_clear :
      assert property (frm_clear |=> comb_dly1_all[chan_idx*CIC_BREG+:CIC_BREG] == '0 &&
          (D == 1 || comb_dly2_all[chan_idx*CIC_BREG+:CIC_BREG] == '0))
      else $error("cic_comb: clear did not zero the delays of channel %0d", chan_idx);
    end
  endgenerate

  a_out_hold :
  assert property (!frm_advance |=> $stable(
      comb_valid_s1
  ) && $stable(
      comb_data_s1
  ) && $stable(
      comb_chan_s1
  ))
  else $error("cic_comb: output changed while advance was low");

  a_payload_hold :
  assert property (!load |=> $stable(comb_data_s1) && $stable(comb_chan_s1))
  else $error("cic_comb: output payload loaded without a decimated word");

  a_valid_follows :
  assert property (frm_advance |=> comb_valid_s1 == $past(in_valid_s0))
  else $error("cic_comb: output valid does not follow the input valid");

  c_load :
  cover property (load);

endmodule

bind cic_comb cic_comb_chk #(
    .ORDER(ORDER),
    .D    (D),
    .RMAX (RMAX),
    .BIN  (BIN),
    .BOUT (BOUT),
    .NCH  (NCH)
) u_cic_comb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .frm_advance  (frm_advance),
    .frm_clear    (frm_clear),
    .in_valid_s0  (in_valid_s0),
    .in_chan_s0   (in_chan_s0),
    .in_data_s0   (in_data_s0),
    .comb_valid_s1(comb_valid_s1),
    .comb_chan_s1 (comb_chan_s1),
    .comb_data_s1 (comb_data_s1),
    .comb_dly1_all(comb_dly1_all),
    .comb_dly2_all(comb_dly2_all)
);

`default_nettype wire
