// Checker of lat_coeff_bank: the swap wave loads K[1..M] in order, one stage at a time, two
// advancing cycles apart, only with advance and BUSY; an active word changes only with its
// load enable and takes the shadow word; BUSY rises only on a start and falls only with the
// load of K[M]; each engine's read port gives k of the stage it issues.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module lat_coeff_bank_chk #(
    parameter int M     = 8,
    parameter int BIN   = 16,
    parameter int BK    = 16,
    parameter int GUARD = 3,
    parameter int BOUT  = 16,
    parameter int E     = 1
) (
    clk,
    rst_n,
    regs_commit_start,
    regs_shadow_k,
    seq_advance,
    seq_stage_s0,
    bank_busy,
    bank_k_s0,
    bank_k_load,
    bank_k_active
);

  `include "lat_params.vh"

  input logic clk;
  input logic rst_n;
  input logic regs_commit_start;
  input logic [M*BK-1:0] regs_shadow_k;
  input logic seq_advance;
  input logic [LAT_EU*LAT_JW-1:0] seq_stage_s0;
  input logic bank_busy;
  input logic [LAT_EU*BK-1:0] bank_k_s0;
  input logic [M-1:0] bank_k_load;
  input logic [M*BK-1:0] bank_k_active;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // Reference wave: the stage expected to load next and the advancing cycles since the last
  // load.
  logic [7:0] chk_next;
  logic [1:0] chk_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_next <= '0;
      chk_gap  <= '0;
    end else if (regs_commit_start) begin
      chk_next <= '0;
      chk_gap  <= 2'd2;
    end else if (|bank_k_load) begin
      chk_next <= chk_next + 8'd1;
      chk_gap  <= 2'd1;
    end else if (seq_advance && chk_gap != 2'd3) begin
      chk_gap <= chk_gap + 2'd1;
    end
  end

  a_load_onehot :
  assert property ($onehot0(bank_k_load))
  else $error("lat_coeff_bank: more than one coefficient loads in one cycle");

  a_load_with_advance :
  assert property (|bank_k_load |-> seq_advance && bank_busy)
  else $error("lat_coeff_bank: coefficient load without advance or outside a wave");

  a_load_order :
  assert property (|bank_k_load |-> bank_k_load[chk_next[LAT_MIW-1:0]] && int'(chk_next) < M)
  else $error("lat_coeff_bank: the wave skipped or repeated a stage");

  a_load_pace :
  assert property (|bank_k_load && chk_next != 0 |-> chk_gap == 2'd2)
  else $error("lat_coeff_bank: two wave loads not two advancing cycles apart");

  a_busy_rise :
  assert property ($rose(bank_busy) |-> $past(regs_commit_start))
  else $error("lat_coeff_bank: BUSY rose without a commit start");

  a_busy_fall :
  assert property ($fell(bank_busy) |-> $past(bank_k_load[M-1]))
  else $error("lat_coeff_bank: BUSY fell before K[M] loaded");

  a_no_start_while_busy :
  assert property (regs_commit_start |-> !bank_busy)
  else $error("lat_coeff_bank: commit start during a wave");

  genvar stage_idx;
  generate
    for (stage_idx = 0; stage_idx < M; stage_idx++) begin : g_stage
      a_word_hold :
      assert property (!bank_k_load[stage_idx] |=> $stable(bank_k_active[stage_idx*BK+:BK]))
      else $error("lat_coeff_bank: active K changed without its load enable");

      a_word_load :
      assert property (bank_k_load[stage_idx] |=> bank_k_active[stage_idx*BK+:BK] == $past(
          regs_shadow_k[stage_idx*BK+:BK]
      ))
      else $error("lat_coeff_bank: active K did not take the shadow word");
    end
  endgenerate

  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < LAT_EU; eng_idx++) begin : g_eng
      localparam int STAGES = (eng_idx == LAT_EU - 1) ? LAT_R : LAT_S;
      wire [LAT_JW-1:0] stage = seq_stage_s0[eng_idx*LAT_JW+:LAT_JW];
      a_read_port :
      assert property (int'(stage) < STAGES |-> bank_k_s0[eng_idx*BK+:BK] ==
          bank_k_active[(eng_idx*LAT_S+int'(stage))*BK+:BK])
      else $error("lat_coeff_bank: read port does not give k of the issued stage");
    end
  endgenerate

  c_wave_stalled :
  cover property (bank_busy && !seq_advance);

  c_wave_done :
  cover property ($fell(bank_busy));

endmodule

bind lat_coeff_bank lat_coeff_bank_chk #(
    .M    (M),
    .BIN  (BIN),
    .BK   (BK),
    .GUARD(GUARD),
    .BOUT (BOUT),
    .E    (E)
) u_lat_coeff_bank_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_commit_start(regs_commit_start),
    .regs_shadow_k    (regs_shadow_k),
    .seq_advance      (seq_advance),
    .seq_stage_s0     (seq_stage_s0),
    .bank_busy        (bank_busy),
    .bank_k_s0        (bank_k_s0),
    .bank_k_load      (bank_k_load),
    .bank_k_active    (bank_k_active)
);

`default_nettype wire
