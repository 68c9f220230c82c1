// Wavefront scheduler of the lattice FIR: admits samples from the input buffer, decides in
// every cycle which stage each engine issues (stage j+1 of a sample two cycles after its stage
// j; an engine alternates between two samples on even and odd cycles), tells lat_out which
// results are final and whether their sample waited, and drives the global advance.
module lat_seq (
    clk,
    rst_n,
    inbuf_valid,
    inbuf_data,
    out_push_valid,
    outbuf_ready,
    seq_inbuf_pop,
    seq_advance,
    seq_x_s0,
    seq_valid_s0,
    seq_stage_s0,
    seq_mul_en_s0,
    seq_add_en_s1,
    seq_out_en_s2,
    seq_out_waited_s2
);

  parameter M = 8;  // lattice stages
  parameter BIN = 16;  // input sample width, signed
  parameter BK = 16;  // reflection coefficient width, signed
  parameter GUARD = 3;  // integer headroom bits of the internal word
  parameter BOUT = 16;  // output sample width, signed
  parameter E = 1;  // stage engines

  `include "lat_params.vh"

  input wire clk;
  input wire rst_n;
  // head of the input buffer
  input wire inbuf_valid;
  input wire [BIN-1:0] inbuf_data;
  // flow control from the output side
  input wire out_push_valid;
  input wire outbuf_ready;
  // admission
  output wire seq_inbuf_pop;
  output wire seq_advance;
  output reg [BIN-1:0] seq_x_s0;
  // issue of every engine: valid and stage index of the stage issued in this cycle
  output reg [LAT_EU-1:0] seq_valid_s0;
  output reg [LAT_EU*LAT_JW-1:0] seq_stage_s0;
  // load enables of the engines, already ANDed with advance
  output wire [LAT_EU-1:0] seq_mul_en_s0;
  output wire [LAT_EU-1:0] seq_add_en_s1;
  // final result of the last engine in its result registers
  output wire seq_out_en_s2;
  output reg seq_out_waited_s2;

  localparam [LAT_JW-1:0] SEQ_STAGE_FIRST = 0;

  // ---------------------------------------------------------------------------
  // Advance, from registered state only: lat_out holds a result that the full
  // output buffer cannot take.
  // ---------------------------------------------------------------------------
  assign seq_advance = !(out_push_valid && !outbuf_ready);

  // ---------------------------------------------------------------------------
  // The issue two cycles back: _s1 holds the stage each engine issued in the
  // previous cycle, now in its multiply stage. It decides this engine's next
  // issue: continue in the same engine, or enter the next one.
  // ---------------------------------------------------------------------------
  reg [LAT_EU-1:0] seq_valid_s1;
  reg [LAT_EU*LAT_JW-1:0] seq_stage_s1;
  reg [LAT_EU-1:0] seq_waited_s0;
  reg [LAT_EU-1:0] seq_waited_s1;
  reg seq_final_s2;  // the last engine's result registers hold f_M
  reg seq_head_waited;  // the head of the input buffer was refused once

  wire [LAT_EU-1:0] seq_cont;  // the issue of the previous cycle continues in this engine
  wire [LAT_EU-1:0] seq_leave;  // the issue of the previous cycle was its engine's last stage
  wire [LAT_EU-1:0] seq_enter;  // a sample enters this engine at stage 0
  wire seq_admit;

  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < LAT_EU; eng_idx = eng_idx + 1) begin : g_eng
      localparam ENG_STAGES = (eng_idx == LAT_EU - 1) ? LAT_R : LAT_S;
      localparam ENG_LAST_I = ENG_STAGES - 1;
      localparam [LAT_JW-1:0] ENG_LAST = ENG_LAST_I[LAT_JW-1:0];

      wire [LAT_JW-1:0] seq_stage_prev = seq_stage_s1[eng_idx*LAT_JW+:LAT_JW];

      assign seq_cont[eng_idx]  = seq_valid_s1[eng_idx] && (seq_stage_prev != ENG_LAST);
      assign seq_leave[eng_idx] = seq_valid_s1[eng_idx] && (seq_stage_prev == ENG_LAST);

      if (eng_idx == 0) begin : g_first
        assign seq_enter[eng_idx] = seq_admit;
      end else begin : g_next
        assign seq_enter[eng_idx] = seq_leave[eng_idx-1];
      end

      // Waited flag of the entering sample: the admission's for engine 0, else the flag that
      // the previous engine's sample carries.
      wire seq_waited_in;
      if (eng_idx == 0) begin : g_waited_first
        assign seq_waited_in = seq_head_waited;
      end else begin : g_waited_next
        assign seq_waited_in = seq_waited_s1[eng_idx-1];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_valid_s0[eng_idx] <= 1'b0;
          seq_valid_s1[eng_idx] <= 1'b0;
        end else if (seq_advance) begin
          seq_valid_s0[eng_idx] <= seq_cont[eng_idx] || seq_enter[eng_idx];
          seq_valid_s1[eng_idx] <= seq_valid_s0[eng_idx];
        end
      end

      // Stage index and waited flag load only with an issue behind them.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_stage_s0[eng_idx*LAT_JW+:LAT_JW] <= SEQ_STAGE_FIRST;
          seq_waited_s0[eng_idx]               <= 1'b0;
        end else if (seq_advance && seq_cont[eng_idx]) begin
          seq_stage_s0[eng_idx*LAT_JW+:LAT_JW] <= seq_stage_prev + 1'b1;
          seq_waited_s0[eng_idx]               <= seq_waited_s1[eng_idx];
        end else if (seq_advance && seq_enter[eng_idx]) begin
          seq_stage_s0[eng_idx*LAT_JW+:LAT_JW] <= SEQ_STAGE_FIRST;
          seq_waited_s0[eng_idx]               <= seq_waited_in;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_stage_s1[eng_idx*LAT_JW+:LAT_JW] <= SEQ_STAGE_FIRST;
          seq_waited_s1[eng_idx]               <= 1'b0;
        end else if (seq_advance && seq_valid_s0[eng_idx]) begin
          seq_stage_s1[eng_idx*LAT_JW+:LAT_JW] <= seq_stage_s0[eng_idx*LAT_JW+:LAT_JW];
          seq_waited_s1[eng_idx]               <= seq_waited_s0[eng_idx];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Admission: engine 0 must be free for the first stage in the next cycle,
  // that is the sample it issued in this cycle's predecessor must not continue
  // there. The admitted sample moves into seq_x_s0 for its first issue.
  // ---------------------------------------------------------------------------
  assign seq_inbuf_pop = seq_advance && !seq_cont[0];
  assign seq_admit     = seq_inbuf_pop && inbuf_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_head_waited <= 1'b0;
    end else if (seq_admit) begin
      seq_head_waited <= 1'b0;
    end else if (seq_advance && inbuf_valid) begin
      seq_head_waited <= 1'b1;
    end
  end

  // Datapath: the admitted sample, qualified by seq_valid_s0 of engine 0, so no reset.
  always @(posedge clk) begin
    if (seq_admit) begin
      seq_x_s0 <= inbuf_data;
    end
  end

  assign seq_mul_en_s0 = {LAT_EU{seq_advance}} & seq_valid_s0;
  assign seq_add_en_s1 = {LAT_EU{seq_advance}} & seq_valid_s1;

  // ---------------------------------------------------------------------------
  // Final results: the last engine's last stage, one cycle after its multiply
  // stage, sits in the engine's result registers.
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_final_s2 <= 1'b0;
    end else if (seq_advance) begin
      seq_final_s2 <= seq_leave[LAT_EU-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_out_waited_s2 <= 1'b0;
    end else if (seq_advance && seq_leave[LAT_EU-1]) begin
      seq_out_waited_s2 <= seq_waited_s1[LAT_EU-1];
    end
  end

  assign seq_out_en_s2 = seq_advance && seq_final_s2;

endmodule
