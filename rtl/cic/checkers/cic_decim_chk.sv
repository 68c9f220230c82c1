// Checker of cic_decim: the snapshot loads only on the strobe, the readout walks channels
// 0..NCH-1 one word per advancing cycle, and every readout word is the snapshot's word of its
// channel; no word leaves without a snapshot.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module cic_decim_chk #(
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
    frm_snap_en,
    intg_state,
    dec_valid_d1,
    dec_chan_d1,
    dec_data_d1,
    dec_snap,
    dec_busy,
    dec_idx
);

  `include "cic_params.vh"

  input logic clk;
  input logic rst_n;
  input logic frm_advance;
  input logic frm_snap_en;
  input logic [NCH*CIC_BREG-1:0] intg_state;
  input logic dec_valid_d1;
  input logic [CIC_CW-1:0] dec_chan_d1;
  input logic [CIC_BREG-1:0] dec_data_d1;
  input logic [NCH*CIC_BREG-1:0] dec_snap;
  input logic dec_busy;
  input logic [CIC_CW-1:0] dec_idx;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int CNT_W = 8;
  wire out_en = frm_advance && dec_busy;

  // The expected readout word, captured when it is read (no sampled-value function on a
  // variable part-select).
  logic [CIC_BREG-1:0] chk_exp_word;
  logic [CIC_CW-1:0] chk_exp_chan;
  always_ff @(posedge clk) begin
    if (out_en) begin
      chk_exp_word <= dec_snap[int'(dec_idx)*CIC_BREG+:CIC_BREG];
      chk_exp_chan <= dec_idx;
    end
  end

  a_snap_hold :
  assert property (!frm_snap_en |=> $stable(dec_snap))
  else $error("cic_decim: snapshot changed without the strobe");

  a_snap_load :
  assert property (frm_snap_en |=> dec_snap == $past(intg_state))
  else $error("cic_decim: snapshot is not the last integrator's state");

  a_idx_range :
  assert property (int'(dec_idx) < NCH)
  else $error("cic_decim: readout index not below NCH");

  a_readout_word :
  assert property (out_en |=> dec_valid_d1 && dec_chan_d1 == chk_exp_chan &&
      dec_data_d1 == chk_exp_word)
  else $error("cic_decim: readout word is not the snapshot word of its channel");

  a_idle_no_word :
  assert property (frm_advance && !dec_busy |=> !dec_valid_d1)
  else $error("cic_decim: a readout word without a snapshot");

  a_hold :
  assert property (!frm_advance |=> $stable(
      dec_valid_d1
  ) && $stable(
      dec_data_d1
  ) && $stable(
      dec_idx
  ) && $stable(
      dec_busy
  ))
  else $error("cic_decim: readout moved while advance was low");

  // Words read out since reset never outnumber NCH per snapshot.
  logic [CNT_W-1:0] chk_credit;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_credit <= '0;
    end else begin
      chk_credit <= chk_credit + (frm_snap_en ? CNT_W'(NCH) : '0) - CNT_W'(out_en);
    end
  end

  a_readout_credit :
  assert property (out_en |-> chk_credit != '0 || frm_snap_en)
  else $error("cic_decim: more words read out than NCH per snapshot");

  c_snap_at_last_word :
  cover property (frm_snap_en && out_en);

endmodule

bind cic_decim cic_decim_chk #(
    .ORDER(ORDER),
    .D    (D),
    .RMAX (RMAX),
    .BIN  (BIN),
    .BOUT (BOUT),
    .NCH  (NCH)
) u_cic_decim_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .frm_advance (frm_advance),
    .frm_snap_en (frm_snap_en),
    .intg_state  (intg_state),
    .dec_valid_d1(dec_valid_d1),
    .dec_chan_d1 (dec_chan_d1),
    .dec_data_d1 (dec_data_d1),
    .dec_snap    (dec_snap),
    .dec_busy    (dec_busy),
    .dec_idx     (dec_idx)
);

`default_nettype wire
