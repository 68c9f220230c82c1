// Formal harness of lat_seq, the lattice wavefront scheduler, with lat_coeff_bank, whose swap
// wave follows that schedule: advance and admission, the issue of every engine against a
// history of the issues two advancing cycles back, stage indices in range, the hold of every
// register while advance is low, the samples in flight, the final-result and waited flags,
// and the swap wave (K[1..M] in order, two advancing cycles apart) with the rule that every
// stage of a sample reads k from the set that was active when the sample was admitted. The
// stream side is free (any input-buffer head, any out_push_valid and outbuf_ready); the
// commit start obeys the register file's guarantee. Each assertion mirrors one in
// lat_seq_chk, lat_coeff_bank_chk or lat_top_chk.
module lat_seq_formal #(
    parameter M         = 8,   // lattice stages
    parameter BIN       = 16,  // input sample width, signed
    parameter BK        = 16,  // reflection coefficient width, signed
    parameter GUARD     = 3,   // integer headroom bits of the internal word
    parameter BOUT      = 16,  // output sample width, signed
    parameter E         = 1,   // stage engines
    parameter F_EPOCH_W = 1    // set-epoch counters, modulo 2 (lat_top_chk counts modulo 256)
) (
    input wire            clk,
    input wire            rst_n,
    input wire            inbuf_valid,
    input wire [ BIN-1:0] inbuf_data,
    input wire            out_push_valid,
    input wire            outbuf_ready,
    input wire            regs_commit_start,
    input wire [M*BK-1:0] regs_shadow_k
);

  `include "lat_params.vh"

  localparam HIST = 2 * M + 1;  // advancing cycles from admission to the final-result flag
  localparam CNT_W = 8;
  localparam ENGINE_MAX = 2 * LAT_EU + 2;  // lat_seq_chk's bound
  localparam EW = F_EPOCH_W;

  wire                     seq_inbuf_pop;
  wire                     seq_advance;
  wire [          BIN-1:0] seq_x_s0;
  wire [       LAT_EU-1:0] seq_valid_s0;
  wire [LAT_EU*LAT_JW-1:0] seq_stage_s0;
  wire [       LAT_EU-1:0] seq_mul_en_s0;
  wire [       LAT_EU-1:0] seq_add_en_s1;
  wire                     seq_out_en_s2;
  wire                     seq_out_waited_s2;
  wire                     bank_busy;
  wire [    LAT_EU*BK-1:0] bank_k_s0;

  lat_seq #(
      .M    (M),
      .BIN  (BIN),
      .BK   (BK),
      .GUARD(GUARD),
      .BOUT (BOUT),
      .E    (E)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .inbuf_valid      (inbuf_valid),
      .inbuf_data       (inbuf_data),
      .out_push_valid   (out_push_valid),
      .outbuf_ready     (outbuf_ready),
      .seq_inbuf_pop    (seq_inbuf_pop),
      .seq_advance      (seq_advance),
      .seq_x_s0         (seq_x_s0),
      .seq_valid_s0     (seq_valid_s0),
      .seq_stage_s0     (seq_stage_s0),
      .seq_mul_en_s0    (seq_mul_en_s0),
      .seq_add_en_s1    (seq_add_en_s1),
      .seq_out_en_s2    (seq_out_en_s2),
      .seq_out_waited_s2(seq_out_waited_s2)
  );

  lat_coeff_bank #(
      .M    (M),
      .BIN  (BIN),
      .BK   (BK),
      .GUARD(GUARD),
      .BOUT (BOUT),
      .E    (E)
  ) u_bank (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_commit_start(regs_commit_start),
      .regs_shadow_k    (regs_shadow_k),
      .seq_advance      (seq_advance),
      .seq_stage_s0     (seq_stage_s0),
      .bank_busy        (bank_busy),
      .bank_k_s0        (bank_k_s0)
  );

  // Internal registers the checkers are bound to, by hierarchical reference.
  wire [       LAT_EU-1:0] seq_valid_s1 = dut.seq_valid_s1;
  wire [LAT_EU*LAT_JW-1:0] seq_stage_s1 = dut.seq_stage_s1;
  wire [       LAT_EU-1:0] seq_waited_s0 = dut.seq_waited_s0;
  wire [       LAT_EU-1:0] seq_waited_s1 = dut.seq_waited_s1;
  wire [       LAT_EU-1:0] seq_cont = dut.seq_cont;
  wire [       LAT_EU-1:0] seq_enter = dut.seq_enter;
  wire                     seq_admit = dut.seq_admit;
  wire                     seq_head_waited = dut.seq_head_waited;
  wire                     seq_final_s2 = dut.seq_final_s2;
  wire [            M-1:0] bank_k_load = u_bank.bank_k_load;
  wire [         M*BK-1:0] bank_k_active = u_bank.bank_k_active;

  // Reset is asserted in the first cycle; afterwards it is free.
  reg                      f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past.
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg f_prev_advance;
  reg f_prev_inbuf_valid;
  reg f_prev_admit;
  reg f_prev_start;
  reg f_prev_busy;
  reg [M-1:0] f_prev_load;
  reg [M*BK-1:0] f_prev_active;
  reg [M*BK-1:0] f_prev_shadow;
  reg [LAT_EU-1:0] f_prev_valid_s0;
  reg [LAT_EU*LAT_JW-1:0] f_prev_stage_s0;
  reg [LAT_EU-1:0] f_prev_valid_s1;
  reg [LAT_EU*LAT_JW-1:0] f_prev_stage_s1;
  reg [LAT_EU-1:0] f_prev_waited_s0;
  reg [LAT_EU-1:0] f_prev_waited_s1;
  reg f_prev_final_s2;
  reg f_prev_out_waited_s2;
  reg f_prev_head_waited;
  reg [BIN-1:0] f_prev_x_s0;

  always @(posedge clk) begin
    f_prev_rst_n         <= rst_n;
    f_prev_advance       <= seq_advance;
    f_prev_inbuf_valid   <= inbuf_valid;
    f_prev_admit         <= seq_admit;
    f_prev_start         <= regs_commit_start;
    f_prev_busy          <= bank_busy;
    f_prev_load          <= bank_k_load;
    f_prev_active        <= bank_k_active;
    f_prev_shadow        <= regs_shadow_k;
    f_prev_valid_s0      <= seq_valid_s0;
    f_prev_stage_s0      <= seq_stage_s0;
    f_prev_valid_s1      <= seq_valid_s1;
    f_prev_stage_s1      <= seq_stage_s1;
    f_prev_waited_s0     <= seq_waited_s0;
    f_prev_waited_s1     <= seq_waited_s1;
    f_prev_final_s2      <= seq_final_s2;
    f_prev_out_waited_s2 <= seq_out_waited_s2;
    f_prev_head_waited   <= seq_head_waited;
    f_prev_x_s0          <= seq_x_s0;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;

  // Environment. The register file raises the commit start only in the cycle after one with
  // neither BUSY nor a start (lat_regs: start only while not BUSY, BUSY = start | bank_busy),
  // and never in the first cycle out of reset, since it is a flop reset with the bank.
  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
    if (rst_n && regs_commit_start) begin
      assume (f_prev_rst_n && !f_prev_start && !f_prev_busy);
    end
  end

  // ---------------------------------------------------------------------------
  // History of the issues one and two advancing cycles back and of the admission one back
  // (lat_seq_chk), of the admissions over the last HIST advancing cycles with their waited
  // flag and set epoch (lat_top_chk), and the samples between admission and final result.
  // ---------------------------------------------------------------------------
  reg [LAT_EU-1:0] f_h1_valid;
  reg [LAT_EU*LAT_JW-1:0] f_h1_stage;
  reg [LAT_EU-1:0] f_h2_valid;
  reg [LAT_EU*LAT_JW-1:0] f_h2_stage;
  reg f_adm1;
  reg [HIST:1] f_hist_valid;
  reg [HIST:1] f_hist_waited;
  reg [HIST*EW-1:0] f_hist_epoch;  // entry a at bits [(a-1)*EW +: EW]
  reg [CNT_W-1:0] f_in_engines;
  reg [EW-1:0] f_swaps;  // swap edges seen: loads of K[1]
  reg [M*EW-1:0] f_k_epoch;  // loads seen per stage
  wire [EW-1:0] adm_epoch = f_swaps + {{(EW - 1) {1'b0}}, bank_k_load[0]};
  integer f_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_h1_valid    <= {LAT_EU{1'b0}};
      f_h1_stage    <= {LAT_EU * LAT_JW{1'b0}};
      f_h2_valid    <= {LAT_EU{1'b0}};
      f_h2_stage    <= {LAT_EU * LAT_JW{1'b0}};
      f_adm1        <= 1'b0;
      f_hist_valid  <= {HIST{1'b0}};
      f_hist_waited <= {HIST{1'b0}};
      f_hist_epoch  <= {HIST * EW{1'b0}};
    end else if (seq_advance) begin
      f_h1_valid    <= seq_valid_s0;
      f_h1_stage    <= seq_stage_s0;
      f_h2_valid    <= f_h1_valid;
      f_h2_stage    <= f_h1_stage;
      f_adm1        <= seq_admit;
      f_hist_valid  <= {f_hist_valid[HIST-1:1], seq_admit};
      f_hist_waited <= {f_hist_waited[HIST-1:1], seq_head_waited};
      f_hist_epoch  <= {f_hist_epoch[(HIST-1)*EW-1:0], adm_epoch};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_in_engines <= {CNT_W{1'b0}};
      f_swaps      <= {EW{1'b0}};
      f_k_epoch    <= {M * EW{1'b0}};
    end else begin
      f_in_engines <= f_in_engines + {{(CNT_W - 1) {1'b0}}, seq_admit} -
          {{(CNT_W - 1) {1'b0}}, seq_out_en_s2};
      if (bank_k_load[0]) begin
        f_swaps <= f_swaps + 1'b1;
      end
      for (f_i = 0; f_i < M; f_i = f_i + 1) begin
        if (bank_k_load[f_i]) begin
          f_k_epoch[f_i*EW+:EW] <= f_k_epoch[f_i*EW+:EW] + 1'b1;
        end
      end
    end
  end

  // Samples in the schedule: one per valid issue, per valid multiply stage and per final
  // result waiting in the last engine's result registers.
  reg [CNT_W-1:0] f_occupancy;
  integer f_j;

  always @(*) begin
    f_occupancy = {{(CNT_W - 1) {1'b0}}, seq_final_s2};
    for (f_j = 0; f_j < LAT_EU; f_j = f_j + 1) begin
      f_occupancy = f_occupancy + {{(CNT_W - 1) {1'b0}}, seq_valid_s0[f_j]} +
          {{(CNT_W - 1) {1'b0}}, seq_valid_s1[f_j]};
    end
  end

  // Reference swap wave (lat_coeff_bank_chk): the stage expected to load next and the
  // advancing cycles since the last load.
  reg [7:0] f_next;
  reg [1:0] f_gap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_next <= 8'd0;
      f_gap  <= 2'd0;
    end else if (regs_commit_start) begin
      f_next <= 8'd0;
      f_gap  <= 2'd2;
    end else if (|bank_k_load) begin
      f_next <= f_next + 8'd1;
      f_gap  <= 2'd1;
    end else if (seq_advance && f_gap != 2'd3) begin
      f_gap <= f_gap + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Schedule properties of the whole unit.
  // ---------------------------------------------------------------------------
  wire [LAT_JW-1:0] last_h2_stage = f_h2_stage[(LAT_EU-1)*LAT_JW+:LAT_JW];
  localparam [LAT_JW-1:0] LAST_STAGE = LAT_R - 1;

  always @(*) begin
    if (f_live) begin
      f_advance : assert (seq_advance == !(out_push_valid && !outbuf_ready));
      f_admit :
      assert (seq_admit == (seq_advance && inbuf_valid && !seq_cont[0]) &&
              seq_admit == (seq_inbuf_pop && inbuf_valid));
      f_enables :
      assert (seq_mul_en_s0 == ({LAT_EU{seq_advance}} & seq_valid_s0) &&
                          seq_add_en_s1 == ({LAT_EU{seq_advance}} & seq_valid_s1) &&
                          seq_out_en_s2 == (seq_advance && seq_final_s2));
      f_final_push_after_admit : assert (!seq_out_en_s2 || f_in_engines != {CNT_W{1'b0}});
      f_engine_bound : assert (f_in_engines <= ENGINE_MAX);
      f_in_flight : assert (f_in_engines == f_occupancy);
      f_final : assert (seq_final_s2 == (f_h2_valid[LAT_EU-1] && last_h2_stage == LAST_STAGE));
      f_out_waited : assert (!seq_out_en_s2 || seq_out_waited_s2 == f_hist_waited[HIST]);
    end
    if (f_live2) begin
      if (!f_prev_advance) begin
        f_hold :
        assert (seq_valid_s0 == f_prev_valid_s0 && seq_stage_s0 == f_prev_stage_s0 &&
                seq_valid_s1 == f_prev_valid_s1 && seq_stage_s1 == f_prev_stage_s1 &&
                seq_waited_s0 == f_prev_waited_s0 && seq_waited_s1 == f_prev_waited_s1 &&
                seq_final_s2 == f_prev_final_s2 && seq_out_waited_s2 == f_prev_out_waited_s2 &&
                seq_head_waited == f_prev_head_waited && seq_x_s0 == f_prev_x_s0);
      end
      if (seq_head_waited && !f_prev_head_waited) begin
        f_waited_after_refusal : assert (f_prev_advance && f_prev_inbuf_valid && !f_prev_admit);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per engine: range, collision, issue order, no lost stage, and the admission 2m-1
  // advancing cycles before every issue of stage m with the sample's set epoch.
  // ---------------------------------------------------------------------------
  wire [M-1:0] f_old_after_swap;
  genvar eng_idx;
  genvar cand_idx;
  generate
    for (eng_idx = 0; eng_idx < LAT_EU; eng_idx = eng_idx + 1) begin : g_eng
      localparam STAGES = (eng_idx == LAT_EU - 1) ? LAT_R : LAT_S;
      localparam PREV_STAGES = (eng_idx == 0) ? 1 : LAT_S;
      localparam [LAT_JW:0] STAGES_W = STAGES;
      localparam [LAT_JW:0] PREV_LAST_W = PREV_STAGES - 1;
      wire [LAT_JW-1:0] stage = seq_stage_s0[eng_idx*LAT_JW+:LAT_JW];
      wire [LAT_JW-1:0] stage_s1 = seq_stage_s1[eng_idx*LAT_JW+:LAT_JW];
      wire [LAT_JW-1:0] h1_stage = f_h1_stage[eng_idx*LAT_JW+:LAT_JW];
      wire [LAT_JW-1:0] h2_stage = f_h2_stage[eng_idx*LAT_JW+:LAT_JW];
      wire issue = seq_valid_s0[eng_idx];
      wire h2 = f_h2_valid[eng_idx];
      wire h2_cont = h2 && ({1'b0, h2_stage} + 1'b1 < STAGES_W);
      wire entering;
      if (eng_idx == 0) begin : g_first
        assign entering = f_adm1;
      end else begin : g_next
        wire [LAT_JW-1:0] prev_stage = f_h2_stage[(eng_idx-1)*LAT_JW+:LAT_JW];
        assign entering = f_h2_valid[eng_idx-1] && {1'b0, prev_stage} == PREV_LAST_W;
      end

      always @(*) begin
        if (f_live) begin
          f_s1_is_history :
          assert (seq_valid_s1[eng_idx] == f_h1_valid[eng_idx] &&
                  (!f_h1_valid[eng_idx] || stage_s1 == h1_stage));
          f_stage_in_range : assert (!issue || {1'b0, stage} < STAGES_W);
          f_stage_s1_in_range : assert (!seq_valid_s1[eng_idx] || {1'b0, stage_s1} < STAGES_W);
          f_no_collision : assert (!(seq_cont[eng_idx] && seq_enter[eng_idx]));
          f_issue_follows :
          assert (!issue || (stage != 0 && h2 && {1'b0, h2_stage} + 1'b1 == {1'b0, stage} &&
                             !entering) || (stage == 0 && entering && !h2_cont));
          f_no_lost_stage : assert (!(h2_cont || entering) || issue);
        end
      end

      // Stage j of this engine is stage m = eng_idx*S + j + 1 of the lattice: issued 2m-1
      // advancing cycles after its sample's admission, reading K[m] of the sample's set.
      for (cand_idx = 0; cand_idx < STAGES; cand_idx = cand_idx + 1) begin : g_stage
        localparam GLOBAL = eng_idx * LAT_S + cand_idx;
        localparam AGE = 2 * GLOBAL + 1;
        always @(*) begin
          if (f_live && issue && stage == cand_idx) begin
            f_issue_admitted : assert (f_hist_valid[AGE]);
            f_one_set_per_sample :
            assert (f_k_epoch[GLOBAL*EW+:EW] == f_hist_epoch[(AGE-1)*EW+:EW]);
            f_read_port : assert (bank_k_s0[eng_idx*BK+:BK] == bank_k_active[GLOBAL*BK+:BK]);
          end
        end
        // A sample of the old set issues this stage after the swap edge (for the cover task).
        assign f_old_after_swap[GLOBAL] = issue && stage == cand_idx &&
            f_k_epoch[GLOBAL*EW+:EW] != f_swaps;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Swap wave (lat_coeff_bank_chk).
  // ---------------------------------------------------------------------------
  genvar stage_idx;
  generate
    for (stage_idx = 0; stage_idx < M; stage_idx = stage_idx + 1) begin : g_wave
      always @(*) begin
        if (f_live && bank_k_load[stage_idx]) begin
          f_load_order : assert (f_next == stage_idx);
        end
        if (f_live2) begin
          if (!f_prev_load[stage_idx]) begin
            f_word_hold :
            assert (bank_k_active[stage_idx*BK+:BK] == f_prev_active[stage_idx*BK+:BK]);
          end else begin
            f_word_load :
            assert (bank_k_active[stage_idx*BK+:BK] == f_prev_shadow[stage_idx*BK+:BK]);
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (f_live) begin
      f_load_onehot : assert ((bank_k_load & (bank_k_load - 1'b1)) == {M{1'b0}});
      f_load_with_advance : assert (!(|bank_k_load) || (seq_advance && bank_busy));
      f_load_pace : assert (!(|bank_k_load && f_next != 8'd0) || f_gap == 2'd2);
    end
    if (f_live2) begin
      if (bank_busy && !f_prev_busy) begin
        f_busy_rise : assert (f_prev_start);
      end
      if (!bank_busy && f_prev_busy) begin
        f_busy_fall : assert (f_prev_load[M-1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability (cover task): a stall in the middle of a wavefront, a refused admission,
  // back-to-back admissions, a final result of a sample that waited and of one that did
  // not, a sample entering the last engine, a swap while samples are in flight, a stalled
  // wave, a sample of the old set issuing stage M after the swap edge, and the end of a wave.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      c_stall_mid_wavefront :
      cover (!seq_advance && seq_valid_s0[LAT_EU-1] &&
             (LAT_EU > 1 || seq_stage_s0[LAT_JW-1:0] != 0));
      c_refused : cover (seq_advance && inbuf_valid && !seq_admit);
      c_admit_back_to_back : cover (f_live2 && seq_admit && f_prev_admit);
      c_final_waited : cover (seq_out_en_s2 && seq_out_waited_s2);
      c_final_not_waited : cover (seq_out_en_s2 && !seq_out_waited_s2);
      c_enter_last : cover (seq_enter[LAT_EU-1] && seq_advance && (LAT_EU > 1 || seq_admit));
      c_swap_streaming : cover (bank_k_load[0] && |seq_valid_s0);
      c_wave_stalled : cover (bank_busy && !seq_advance && |seq_valid_s0);
      c_old_after_swap : cover (f_old_after_swap[M-1]);
    end
    if (f_live2) begin
      c_wave_done : cover (!bank_busy && f_prev_busy);
    end
  end

endmodule
