// Checker of lat_seq: stage indices in range; continue and enter never in one engine at once;
// against the checker's own history of the issues two advancing cycles back, every issue of
// stage j > 0 follows stage j-1 of the same engine, stage 0 of engine e > 0 follows the last
// stage of engine e-1 and stage 0 of engine 0 follows an admission, and no due stage is lost;
// stage m issues 2m-1 advancing cycles after its sample's admission; admission only with
// engine 0 free; the load enables; every register holds without advance; admissions and
// final results balance, with the samples in flight equal to the valid schedule entries; the
// waited flag of every final result is its sample's at admission.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module lat_seq_chk #(
    parameter int M     = 8,
    parameter int BIN   = 16,
    parameter int BK    = 16,
    parameter int GUARD = 3,
    parameter int BOUT  = 16,
    parameter int E     = 1
) (
    clk,
    rst_n,
    inbuf_valid,
    out_push_valid,
    outbuf_ready,
    seq_inbuf_pop,
    seq_advance,
    seq_x_s0,
    seq_valid_s0,
    seq_stage_s0,
    seq_mul_en_s0,
    seq_add_en_s1,
    seq_valid_s1,
    seq_stage_s1,
    seq_waited_s0,
    seq_waited_s1,
    seq_cont,
    seq_enter,
    seq_admit,
    seq_head_waited,
    seq_final_s2,
    seq_out_en_s2,
    seq_out_waited_s2
);

  `include "lat_params.vh"

  input logic clk;
  input logic rst_n;
  input logic inbuf_valid;
  input logic out_push_valid;
  input logic outbuf_ready;
  input logic seq_inbuf_pop;
  input logic seq_advance;
  input logic [BIN-1:0] seq_x_s0;
  input logic [LAT_EU-1:0] seq_valid_s0;
  input logic [LAT_EU*LAT_JW-1:0] seq_stage_s0;
  input logic [LAT_EU-1:0] seq_mul_en_s0;
  input logic [LAT_EU-1:0] seq_add_en_s1;
  input logic [LAT_EU-1:0] seq_valid_s1;
  input logic [LAT_EU*LAT_JW-1:0] seq_stage_s1;
  input logic [LAT_EU-1:0] seq_waited_s0;
  input logic [LAT_EU-1:0] seq_waited_s1;
  input logic [LAT_EU-1:0] seq_cont;
  input logic [LAT_EU-1:0] seq_enter;
  input logic seq_admit;
  input logic seq_head_waited;
  input logic seq_final_s2;
  input logic seq_out_en_s2;
  input logic seq_out_waited_s2;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int CNT_W = 8;
  localparam int ENGINE_MAX = 2 * LAT_EU + 2;  // per cycle parity, one per 2S cycles of 2M+1
  localparam int HIST = 2 * M + 1;  // advancing cycles from admission to the final-result flag

  // ---------------------------------------------------------------------------
  // History of the issues one and two advancing cycles back, of the admissions
  // one back and over the last HIST advancing cycles with their waited flag.
  // ---------------------------------------------------------------------------
  logic [LAT_EU-1:0] chk_h1_valid;
  logic [LAT_EU*LAT_JW-1:0] chk_h1_stage;
  logic [LAT_EU-1:0] chk_h2_valid;
  logic [LAT_EU*LAT_JW-1:0] chk_h2_stage;
  logic chk_adm1;
  logic [HIST:1] chk_hist_valid;
  logic [HIST:1] chk_hist_waited;
  logic [CNT_W-1:0] chk_in_engines;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_h1_valid    <= '0;
      chk_h1_stage    <= '0;
      chk_h2_valid    <= '0;
      chk_h2_stage    <= '0;
      chk_adm1        <= 1'b0;
      chk_hist_valid  <= '0;
      chk_hist_waited <= '0;
    end else if (seq_advance) begin
      chk_h1_valid    <= seq_valid_s0;
      chk_h1_stage    <= seq_stage_s0;
      chk_h2_valid    <= chk_h1_valid;
      chk_h2_stage    <= chk_h1_stage;
      chk_adm1        <= seq_admit;
      chk_hist_valid  <= {chk_hist_valid[HIST-1:1], seq_admit};
      chk_hist_waited <= {chk_hist_waited[HIST-1:1], seq_head_waited};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_engines <= '0;
    end else begin
      chk_in_engines <= chk_in_engines + CNT_W'(seq_admit) - CNT_W'(seq_out_en_s2);
    end
  end

  // Samples in the schedule: one per valid issue, per valid multiply stage and per final
  // result in the last engine's result registers.
  wire [CNT_W-1:0] chk_occupancy = CNT_W'($countones(
      seq_valid_s0
  )) + CNT_W'($countones(
      seq_valid_s1
  )) + CNT_W'(seq_final_s2);

  a_advance :
  assert property (seq_advance == !(out_push_valid && !outbuf_ready))
  else $error("lat_seq: advance is not the output-side condition");

  a_admit :
  assert property (seq_admit == (seq_advance && inbuf_valid && !seq_cont[0]) &&
      seq_admit == (seq_inbuf_pop && inbuf_valid))
  else $error("lat_seq: admission while engine 0 is busy, or refused while free");

  a_enables :
  assert property (seq_mul_en_s0 == ({LAT_EU{seq_advance}} & seq_valid_s0) &&
      seq_add_en_s1 == ({LAT_EU{seq_advance}} & seq_valid_s1) &&
      seq_out_en_s2 == (seq_advance && seq_final_s2))
  else $error("lat_seq: a load enable is not its valid bit gated by advance");

  a_hold :
  assert property (!seq_advance |=> $stable(
      seq_valid_s0
  ) && $stable(
      seq_stage_s0
  ) && $stable(
      seq_valid_s1
  ) && $stable(
      seq_final_s2
  ) && $stable(
      seq_head_waited
  ))
  else $error("lat_seq: schedule moved without advance");

  a_hold_flags :
  assert property (!seq_advance |=> $stable(
      seq_stage_s1
  ) && $stable(
      seq_waited_s0
  ) && $stable(
      seq_waited_s1
  ) && $stable(
      seq_out_waited_s2
  ) && $stable(
      seq_x_s0
  ))
  else
    $error("lat_seq: a stage index, waited flag or the admission register moved without advance");

  a_waited_after_refusal :
  assert property ($rose(seq_head_waited) |-> $past(seq_advance && inbuf_valid && !seq_admit))
  else $error("lat_seq: waited flag without a refused admission");

  a_final_push_after_admit :
  assert property (seq_out_en_s2 |-> chk_in_engines != '0)
  else $error("lat_seq: a final result without an admitted sample");

  a_engine_bound :
  assert property (int'(chk_in_engines) <= ENGINE_MAX)
  else $error("lat_seq: more samples in the engines than two per engine");

  a_in_flight :
  assert property (chk_in_engines == chk_occupancy)
  else $error("lat_seq: admitted samples not equal to the valid schedule entries");

  a_out_waited :
  assert property (seq_out_en_s2 |-> seq_out_waited_s2 == chk_hist_waited[HIST])
  else $error("lat_seq: waited flag of a final result is not its sample's at admission");

  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < LAT_EU; eng_idx++) begin : g_eng
      localparam int STAGES = (eng_idx == LAT_EU - 1) ? LAT_R : LAT_S;
      localparam int PREV_STAGES = (eng_idx == 0) ? 1 : LAT_S;
      wire [LAT_JW-1:0] stage = seq_stage_s0[eng_idx*LAT_JW+:LAT_JW];
      wire [LAT_JW-1:0] stage_s1 = seq_stage_s1[eng_idx*LAT_JW+:LAT_JW];
      wire [LAT_JW-1:0] h2_stage = chk_h2_stage[eng_idx*LAT_JW+:LAT_JW];
      wire issue = seq_valid_s0[eng_idx];
      wire h2 = chk_h2_valid[eng_idx];
      wire h2_cont = h2 && int'(h2_stage) < STAGES - 1;
      // Advancing cycles since the admission of the sample that issues here: 2m - 1.
      wire [31:0] age = 32'(2 * (eng_idx * LAT_S + int'(stage)) + 1);
      wire entering;
      if (eng_idx == 0) begin : g_first
        assign entering = chk_adm1;
      end else begin : g_next
        wire [LAT_JW-1:0] prev_stage = chk_h2_stage[(eng_idx-1)*LAT_JW+:LAT_JW];
        assign entering = chk_h2_valid[eng_idx-1] && int'(prev_stage) == PREV_STAGES - 1;
      end

      a_s1_is_history :
      assert property (seq_valid_s1[eng_idx] == chk_h1_valid[eng_idx] &&
          (!chk_h1_valid[eng_idx] || seq_stage_s1[eng_idx*LAT_JW+:LAT_JW] ==
           chk_h1_stage[eng_idx*LAT_JW+:LAT_JW]))
      else $error("lat_seq: multiply-stage control is not the previous issue");

      a_stage_in_range :
      assert property (issue |-> int'(stage) < STAGES)
      else $error("lat_seq: stage index past the engine's group");

      a_stage_s1_in_range :
      assert property (seq_valid_s1[eng_idx] |-> int'(stage_s1) < STAGES)
      else $error("lat_seq: multiply-stage index past the engine's group");

      a_no_collision :
      assert property (!(seq_cont[eng_idx] && seq_enter[eng_idx]))
      else $error("lat_seq: a continuing and an entering sample meet in one engine");

      a_issue_follows :
      assert property (issue |-> (int'(stage) > 0 && h2 && int'(h2_stage) == int'(stage) - 1 &&
          !entering) || (int'(stage) == 0 && entering && !h2_cont))
      else $error("lat_seq: issue does not follow the previous stage two advancing cycles back");

      a_no_lost_stage :
      assert property (h2_cont || entering |-> issue)
      else $error("lat_seq: a due stage was not issued");

      a_issue_admitted :
      assert property (issue && int'(stage) < STAGES |-> age <= HIST && chk_hist_valid[age])
      else $error("lat_seq: an issue of stage m without an admission 2m-1 advancing cycles back");

      c_stall_mid_wavefront :
      cover property (!seq_advance && issue && int'(stage) > 0);
    end
  endgenerate

  // The last engine's last stage is a final result one advancing cycle after its multiply.
  wire [LAT_JW-1:0] last_h2_stage = chk_h2_stage[(LAT_EU-1)*LAT_JW+:LAT_JW];

  a_final :
  assert property (seq_final_s2 == (chk_h2_valid[LAT_EU-1] && int'(last_h2_stage) == LAT_R - 1))
  else $error("lat_seq: final-result flag does not follow the last stage");

  c_refused :
  cover property (seq_advance && inbuf_valid && !seq_admit);

  c_admit_back_to_back :
  cover property (seq_admit ##1 seq_admit);

endmodule

bind lat_seq lat_seq_chk #(
    .M    (M),
    .BIN  (BIN),
    .BK   (BK),
    .GUARD(GUARD),
    .BOUT (BOUT),
    .E    (E)
) u_lat_seq_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .inbuf_valid      (inbuf_valid),
    .out_push_valid   (out_push_valid),
    .outbuf_ready     (outbuf_ready),
    .seq_inbuf_pop    (seq_inbuf_pop),
    .seq_advance      (seq_advance),
    .seq_x_s0         (seq_x_s0),
    .seq_valid_s0     (seq_valid_s0),
    .seq_stage_s0     (seq_stage_s0),
    .seq_mul_en_s0    (seq_mul_en_s0),
    .seq_add_en_s1    (seq_add_en_s1),
    .seq_valid_s1     (seq_valid_s1),
    .seq_stage_s1     (seq_stage_s1),
    .seq_waited_s0    (seq_waited_s0),
    .seq_waited_s1    (seq_waited_s1),
    .seq_cont         (seq_cont),
    .seq_enter        (seq_enter),
    .seq_admit        (seq_admit),
    .seq_head_waited  (seq_head_waited),
    .seq_final_s2     (seq_final_s2),
    .seq_out_en_s2    (seq_out_en_s2),
    .seq_out_waited_s2(seq_out_waited_s2)
);

`default_nettype wire
