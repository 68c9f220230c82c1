// Checker of bq_out: at most one engine offers the final output; the result and its valid hold
// while frozen; the result is the final section output rounded half up to BOUT and saturated.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module bq_out_chk #(
    parameter int NSEC   = 4,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BDATA  = 24,
    parameter int BACC   = 48,
    parameter int BOUT   = 16,
    parameter int L      = 1
) (
    clk,
    rst_n,
    seq_advance,
    eng_final_s6,
    eng_y_s6,
    out_res_valid_s7,
    out_res_data_s7,
    out_sat,
    out_sat_s7
);

  `include "bq_params.vh"

  input logic clk;
  input logic rst_n;
  input logic seq_advance;
  input logic [L-1:0] eng_final_s6;
  input logic [L*BDATA-1:0] eng_y_s6;
  input logic out_res_valid_s7;
  input logic [BQ_MW-1:0] out_res_data_s7;
  input logic out_sat;
  input logic out_sat_s7;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // Expected result, from the selected engine, in integers.
  logic signed [BDATA-1:0] chk_y;
  always_comb begin
    chk_y = '0;
    for (int eng = 0; eng < L; eng++) begin
      if (eng_final_s6[eng]) begin
        chk_y = eng_y_s6[eng*BDATA+:BDATA];
      end
    end
  end

  localparam int DROP = BQ_ODROP;
  localparam longint OUT_MAX = (64'sd1 <<< (BOUT - 1)) - 1;
  localparam longint OUT_MIN = -(64'sd1 <<< (BOUT - 1));
  wire signed [63:0] chk_y_wide = 64'(chk_y);
  wire signed [63:0] chk_rounded = (DROP > 0) ? ((chk_y_wide + (64'sd1 <<< (DROP - 1))) >>> DROP) :
      chk_y_wide;
  wire signed [63:0] chk_value = (chk_rounded > OUT_MAX) ? OUT_MAX :
      ((chk_rounded < OUT_MIN) ? OUT_MIN : chk_rounded);
  wire chk_sat = (chk_rounded > OUT_MAX) || (chk_rounded < OUT_MIN);

  a_one_final :
  assert property ($onehot0(eng_final_s6))
  else $error("bq_out: more than one engine offers the final output");

  a_hold :
  assert property (!seq_advance |=> $stable(out_res_valid_s7) && $stable(out_res_data_s7))
  else $error("bq_out: result moved while advance was low");

  a_valid :
  assert property (seq_advance |=> out_res_valid_s7 == $past(|eng_final_s6))
  else $error("bq_out: result valid does not follow the final section output");

  a_value :
  assert property (seq_advance && (|eng_final_s6) |=> out_res_data_s7 == BQ_MW'($past(chk_value)))
  else $error("bq_out: result is not the rounded, saturated, sign-extended final output");

  a_sat :
  assert property (out_sat |-> out_res_valid_s7 && seq_advance)
  else $error("bq_out: saturation event without a result moving on");

  a_sat_value :
  assert property (seq_advance |=> out_sat_s7 == $past((|eng_final_s6) && chk_sat))
  else $error("bq_out: saturation flag does not match the result");

  a_sat_event :
  assert property (out_sat == (out_sat_s7 && seq_advance))
  else $error("bq_out: saturation event is not one cycle per saturating result");

  c_sat :
  cover property (out_sat);

  c_stalled :
  cover property (out_res_valid_s7 && !seq_advance);

endmodule

bind bq_out bq_out_chk #(
    .NSEC  (NSEC),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BDATA (BDATA),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_bq_out_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_advance     (seq_advance),
    .eng_final_s6    (eng_final_s6),
    .eng_y_s6        (eng_y_s6),
    .out_res_valid_s7(out_res_valid_s7),
    .out_res_data_s7 (out_res_data_s7),
    .out_sat         (out_sat),
    .out_sat_s7      (out_sat_s7)
);

`default_nettype wire
