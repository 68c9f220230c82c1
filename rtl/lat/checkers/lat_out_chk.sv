// Checker of lat_out: the output alignment, rounding and saturation of f_M against 64-bit
// integer arithmetic, the saturation pulse, the equalizing register taking exactly the
// results whose sample did not wait, one result per push, and every register holding without
// advance.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module lat_out_chk #(
    parameter int M     = 8,
    parameter int BIN   = 16,
    parameter int BK    = 16,
    parameter int GUARD = 3,
    parameter int BOUT  = 16,
    parameter int E     = 1
) (
    clk,
    rst_n,
    seq_advance,
    seq_out_en_s2,
    seq_out_waited_s2,
    eng_f_s2,
    out_push_valid,
    out_push_data,
    out_sat_s3,
    out_y_s3,
    out_valid_s3,
    out_waited_s3,
    out_y_s4,
    out_valid_s4
);

  `include "lat_params.vh"

  input logic clk;
  input logic rst_n;
  input logic seq_advance;
  input logic seq_out_en_s2;
  input logic seq_out_waited_s2;
  input logic [LAT_W-1:0] eng_f_s2;
  input logic out_push_valid;
  input logic [LAT_MW-1:0] out_push_data;
  input logic out_sat_s3;
  input logic [BOUT-1:0] out_y_s3;
  input logic out_valid_s3;
  input logic out_waited_s3;
  input logic [BOUT-1:0] out_y_s4;
  input logic out_valid_s4;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam longint Y_MAX = (64'sd1 <<< (BOUT - 1)) - 1;
  localparam longint Y_MIN = -(64'sd1 <<< (BOUT - 1));

  wire signed [63:0] f = 64'($signed(eng_f_s2));
  wire signed [63:0] aligned = (BOUT >= BIN) ? (f <<< (BOUT - BIN)) :
      ((f + (64'sd1 <<< (BIN - BOUT - 1))) >>> (BIN - BOUT));
  wire exp_ovf = aligned > Y_MAX || aligned < Y_MIN;
  wire [BOUT-1:0] exp_y = BOUT'((aligned > Y_MAX) ? Y_MAX : ((aligned < Y_MIN) ? Y_MIN : aligned));

  a_round :
  assert property (seq_out_en_s2 |=> out_valid_s3 && out_y_s3 == $past(
      exp_y
  ) && out_waited_s3 == $past(
      seq_out_waited_s2
  ))
  else $error("lat_out: output rounding or saturation differs from the reference");

  a_sat_pulse :
  assert property (out_sat_s3 == $past(seq_out_en_s2 && exp_ovf))
  else $error("lat_out: saturation pulse differs from the reference");

  a_equalize :
  assert property (seq_advance && out_valid_s3 && !out_waited_s3 |=> out_valid_s4 &&
      out_y_s4 == $past(
      out_y_s3
  ))
  else $error("lat_out: a sample that did not wait skipped the equalizing register");

  a_no_double_push :
  assert property (!(out_valid_s4 && out_valid_s3 && out_waited_s3))
  else $error("lat_out: two results due for one push");

  a_push_data :
  assert property (out_push_valid |-> $signed(
      out_push_data
  ) == LAT_MW'($signed(
      out_valid_s4 ? out_y_s4 : out_y_s3
  )))
  else $error("lat_out: pushed data is not the due result sign-extended");

  a_hold :
  assert property (!seq_advance |=> $stable(
      out_valid_s3
  ) && $stable(
      out_valid_s4
  ) && $stable(
      out_y_s3
  ) && $stable(
      out_y_s4
  ) && $stable(
      out_waited_s3
  ))
  else $error("lat_out: output registers moved without advance");

  c_waited_push :
  cover property (out_push_valid && !out_valid_s4);

  c_sat :
  cover property (out_sat_s3);

  c_stalled :
  cover property (!seq_advance && out_push_valid);

endmodule

bind lat_out lat_out_chk #(
    .M    (M),
    .BIN  (BIN),
    .BK   (BK),
    .GUARD(GUARD),
    .BOUT (BOUT),
    .E    (E)
) u_lat_out_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_advance      (seq_advance),
    .seq_out_en_s2    (seq_out_en_s2),
    .seq_out_waited_s2(seq_out_waited_s2),
    .eng_f_s2         (eng_f_s2),
    .out_push_valid   (out_push_valid),
    .out_push_data    (out_push_data),
    .out_sat_s3       (out_sat_s3),
    .out_y_s3         (out_y_s3),
    .out_valid_s3     (out_valid_s3),
    .out_waited_s3    (out_waited_s3),
    .out_y_s4         (out_y_s4),
    .out_valid_s4     (out_valid_s4)
);

`default_nettype wire
