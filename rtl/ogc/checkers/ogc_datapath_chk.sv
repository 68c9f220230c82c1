// Checker of ogc_datapath: every stage holds while advance is low, each stage register is the
// exact arithmetic of the stage before (difference, product, rounded and saturated result,
// rebuilt here in wide integers), the valid bits shift with advance, and SAT flags exactly the
// clamped samples, one channel at a time.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module ogc_datapath_chk #(
    parameter int NCH   = 4,
    parameter int BIN   = 16,
    parameter int BGAIN = 18,
    parameter int BOUT  = 16
) (
    clk,
    rst_n,
    frm_admit,
    inbuf_x,
    frm_chan,
    frm_last,
    bank_offset,
    bank_gain,
    bank_bypass,
    outbuf_ready,
    dp_advance,
    dp_valid_s1,
    dp_valid_s2,
    dp_valid_s3,
    dp_diff_s1,
    dp_gain_s1,
    dp_chan_s1,
    dp_last_s1,
    dp_prod_s2,
    dp_chan_s2,
    dp_last_s2,
    dp_res_s3,
    dp_last_s3,
    dp_sat_set
);

  `include "ogc_params.vh"

  input logic clk;
  input logic rst_n;
  input logic frm_admit;
  input logic [BIN-1:0] inbuf_x;
  input logic [OGC_CHW-1:0] frm_chan;
  input logic frm_last;
  input logic [OGC_OW-1:0] bank_offset;
  input logic [BGAIN-1:0] bank_gain;
  input logic bank_bypass;
  input logic outbuf_ready;
  input logic dp_advance;
  input logic dp_valid_s1;
  input logic dp_valid_s2;
  input logic dp_valid_s3;
  input logic [OGC_DW-1:0] dp_diff_s1;
  input logic [BGAIN-1:0] dp_gain_s1;
  input logic [OGC_CHW-1:0] dp_chan_s1;
  input logic dp_last_s1;
  input logic [OGC_PW-1:0] dp_prod_s2;
  input logic [OGC_CHW-1:0] dp_chan_s2;
  input logic dp_last_s2;
  input logic [OGC_MW-1:0] dp_res_s3;
  input logic dp_last_s3;
  input logic [NCH-1:0] dp_sat_set;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int REF_W = 80;  // wide enough for every product, shifted either way
  localparam logic signed [REF_W-1:0] OUT_ONE = REF_W'(1);
  localparam logic signed [REF_W-1:0] OUT_MAX = (OUT_ONE <<< (BOUT - 1)) - OUT_ONE;
  localparam logic signed [REF_W-1:0] OUT_MIN = -(OUT_ONE <<< (BOUT - 1));

  // Reference arithmetic from the operands, in wide signed integers.
  wire signed [REF_W-1:0] ref_x = REF_W'($signed(inbuf_x));
  wire signed [REF_W-1:0] ref_offset = bank_bypass ? '0 : REF_W'($signed(bank_offset));
  wire signed [REF_W-1:0] ref_gain = bank_bypass ? REF_W'(OGC_UNITY) : REF_W'($signed(bank_gain));
  wire signed [REF_W-1:0] ref_diff = ref_x - ref_offset;
  wire signed [REF_W-1:0] ref_prod = REF_W'($signed(dp_diff_s1)) * REF_W'($signed(dp_gain_s1));
  wire signed [REF_W-1:0] ref_p2 = REF_W'($signed(dp_prod_s2));
  wire signed [REF_W-1:0] ref_round = (OGC_SH > 0) ?
      ((ref_p2 + (OUT_ONE <<< (OGC_SH - 1))) >>> OGC_SH) : (ref_p2 <<< (-OGC_SH));
  wire ref_clamp = (ref_round > OUT_MAX) || (ref_round < OUT_MIN);
  wire signed [REF_W-1:0] ref_sat = (ref_round > OUT_MAX) ? OUT_MAX :
      ((ref_round < OUT_MIN) ? OUT_MIN : ref_round);

  a_advance :
  assert property (dp_advance == !(dp_valid_s3 && !outbuf_ready))
  else $error("ogc_datapath: advance is not 'no result blocked by a full buffer'");

  a_hold :
  assert property (!dp_advance |=> $stable(
      {dp_valid_s1, dp_valid_s2, dp_valid_s3, dp_prod_s2, dp_res_s3, dp_last_s3}
  ))
  else $error("ogc_datapath: a stage moved while advance was low");

  a_s1_hold :
  assert property (!frm_admit |=> $stable({dp_diff_s1, dp_gain_s1, dp_chan_s1, dp_last_s1}))
  else $error("ogc_datapath: stage 1 loaded without an admission");

  a_valid_shift :
  assert property (dp_advance |=> dp_valid_s1 == $past(
      frm_admit
  ) && dp_valid_s2 == $past(
      dp_valid_s1
  ) && dp_valid_s3 == $past(
      dp_valid_s2
  ))
  else $error("ogc_datapath: valid bits did not shift with advance");

  a_diff :
  assert property (frm_admit |=> REF_W'($signed(
      dp_diff_s1
  )) == $past(
      ref_diff
  ) && REF_W'($signed(
      dp_gain_s1
  )) == $past(
      ref_gain
  ) && dp_chan_s1 == $past(
      frm_chan
  ) && dp_last_s1 == $past(
      frm_last
  ))
  else $error("ogc_datapath: stage 1 is not x - OFFSET with the channel's GAIN");

  a_prod :
  assert property (dp_advance && dp_valid_s1 |=> REF_W'($signed(
      dp_prod_s2
  )) == $past(
      ref_prod
  ) && dp_chan_s2 == $past(
      dp_chan_s1
  ) && dp_last_s2 == $past(
      dp_last_s1
  ))
  else $error("ogc_datapath: stage 2 is not the full product");

  a_result :
  assert property (dp_advance && dp_valid_s2 |=> REF_W'($signed(
      dp_res_s3
  )) == $past(
      ref_sat
  ) && dp_last_s3 == $past(
      dp_last_s2
  ))
  else $error("ogc_datapath: stage 3 is not the rounded, saturated, sign-extended product");

  a_sat_event :
  assert property (dp_sat_set == ((dp_advance && dp_valid_s2 && ref_clamp) ?
      NCH'(1) << dp_chan_s2 : '0))
  else $error("ogc_datapath: SAT event not exactly a clamp of the sample's channel");

  c_clamp_high :
  cover property (dp_advance && dp_valid_s2 && ref_round > OUT_MAX);

  c_clamp_low :
  cover property (dp_advance && dp_valid_s2 && ref_round < OUT_MIN);

  c_stall :
  cover property (!dp_advance && dp_valid_s1 && dp_valid_s2);

  c_bypass :
  cover property (frm_admit && bank_bypass);

endmodule

bind ogc_datapath ogc_datapath_chk #(
    .NCH  (NCH),
    .BIN  (BIN),
    .BGAIN(BGAIN),
    .BOUT (BOUT)
) u_ogc_datapath_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .frm_admit   (frm_admit),
    .inbuf_x     (inbuf_x),
    .frm_chan    (frm_chan),
    .frm_last    (frm_last),
    .bank_offset (bank_offset),
    .bank_gain   (bank_gain),
    .bank_bypass (bank_bypass),
    .outbuf_ready(outbuf_ready),
    .dp_advance  (dp_advance),
    .dp_valid_s1 (dp_valid_s1),
    .dp_valid_s2 (dp_valid_s2),
    .dp_valid_s3 (dp_valid_s3),
    .dp_diff_s1  (dp_diff_s1),
    .dp_gain_s1  (dp_gain_s1),
    .dp_chan_s1  (dp_chan_s1),
    .dp_last_s1  (dp_last_s1),
    .dp_prod_s2  (dp_prod_s2),
    .dp_chan_s2  (dp_chan_s2),
    .dp_last_s2  (dp_last_s2),
    .dp_res_s3   (dp_res_s3),
    .dp_last_s3  (dp_last_s3),
    .dp_sat_set  (dp_sat_set)
);

`default_nettype wire
