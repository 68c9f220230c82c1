// Checker of ogc_frame: the channel counter stays below NCH and follows the framing table, holds
// while the pipeline does not advance, the admission and the frame boundary follow their
// definitions and a boundary leaves no frame open, FRAME_ERR marks exactly the beats that break
// the framing.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module ogc_frame_chk #(
    parameter int NCH   = 4,
    parameter int BIN   = 16,
    parameter int BGAIN = 18,
    parameter int BOUT  = 16
) (
    clk,
    rst_n,
    inbuf_valid,
    inbuf_last,
    dp_advance,
    frm_admit,
    frm_chan,
    frm_last,
    frm_open,
    frm_swap_ok,
    frm_err_set
);

  `include "ogc_params.vh"

  input logic clk;
  input logic rst_n;
  input logic inbuf_valid;
  input logic inbuf_last;
  input logic dp_advance;
  input logic frm_admit;
  input logic [OGC_CHW-1:0] frm_chan;
  input logic frm_last;
  input logic frm_open;
  input logic frm_swap_ok;
  input logic frm_err_set;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [OGC_CHW-1:0] CHAN_LAST = OGC_CHW'(NCH - 1);

  a_chan_range :
  assert property (int'(frm_chan) < NCH)
  else $error("ogc_frame: channel counter at or above NCH");

  a_admit :
  assert property (frm_admit == (inbuf_valid && dp_advance))
  else $error("ogc_frame: admission is not a waiting sample with advance");

  a_last :
  assert property (frm_last == (frm_chan == CHAN_LAST))
  else $error("ogc_frame: last-channel flag does not match the counter");

  a_restart_after_tlast :
  assert property (frm_admit && inbuf_last |=> frm_chan == '0 && !frm_open)
  else $error("ogc_frame: counter not at channel 0 after a TLAST beat");

  a_step :
  assert property (frm_admit && !inbuf_last && !frm_last |=> frm_chan == $past(frm_chan) + 1'b1)
  else $error("ogc_frame: counter did not step on a beat without TLAST");

  a_hold_missing_tlast :
  assert property (frm_admit && !inbuf_last && frm_last |=> frm_chan == CHAN_LAST && frm_open)
  else $error("ogc_frame: counter left channel NCH-1 without a TLAST");

  a_hold_idle :
  assert property (!frm_admit |=> $stable(frm_chan) && $stable(frm_open))
  else $error("ogc_frame: counter moved without an admission");

  a_frame_err :
  assert property (frm_err_set == (frm_admit && (inbuf_last != (frm_chan == CHAN_LAST))))
  else $error("ogc_frame: FRAME_ERR event does not match the framing rule");

  a_swap_ok :
  assert property (frm_swap_ok == (frm_admit ? inbuf_last : !frm_open))
  else $error("ogc_frame: frame boundary does not follow its definition");

  // With more than one channel a frame is open exactly off channel 0.
  a_open_is_off_chan0 :
  assert property (NCH == 1 || frm_open == (frm_chan != '0))
  else $error("ogc_frame: open-frame flag disagrees with the counter");

  a_stall_holds :
  assert property (!dp_advance |=> $stable(frm_chan) && $stable(frm_open))
  else $error("ogc_frame: counter moved while the pipeline did not advance");

  a_boundary_closes :
  assert property (frm_swap_ok |=> !frm_open && frm_chan == '0)
  else $error("ogc_frame: a frame is open after a frame boundary edge");

  // The edge admitting the first beat of a frame is not a boundary, unless that beat carries
  // TLAST and so ends its frame at once.
  a_first_beat_not_boundary :
  assert property (frm_admit && !frm_open && !inbuf_last |-> !frm_swap_ok)
  else $error("ogc_frame: the first beat of a frame taken as a frame boundary");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> frm_chan == '0 && !frm_open)
  else $error("ogc_frame: counter not at channel 0 with no frame open when reset releases");

  c_early_tlast :
  cover property (frm_admit && inbuf_last && !frm_last);

  c_missing_tlast :
  cover property (frm_admit && !inbuf_last && frm_last);

  c_boundary_admit :
  cover property (frm_admit && inbuf_last && frm_last);

  c_boundary_idle :
  cover property (!frm_admit && frm_swap_ok);

endmodule

bind ogc_frame ogc_frame_chk #(
    .NCH  (NCH),
    .BIN  (BIN),
    .BGAIN(BGAIN),
    .BOUT (BOUT)
) u_ogc_frame_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .inbuf_valid(inbuf_valid),
    .inbuf_last (inbuf_last),
    .dp_advance (dp_advance),
    .frm_admit  (frm_admit),
    .frm_chan   (frm_chan),
    .frm_last   (frm_last),
    .frm_open   (frm_open),
    .frm_swap_ok(frm_swap_ok),
    .frm_err_set(frm_err_set)
);

`default_nettype wire
