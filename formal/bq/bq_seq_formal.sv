// Formal harness of bq_seq: advance, admission and the admission hold for a pending swap, the
// output boundary and swap_ok, per engine the slot order b2 b1 a2 a1 b0, the section order and
// the counter ranges, frame starts (engine 0 on admission, engine e on the frame end of e-1),
// no bubble inside a frame, the hold of every register while advance is low, the admitted
// sample, and seq_final_s1 on every slot of the cascade's last section. The stream inputs and
// cc_pending are free; the active configuration is that of a SECTIONS value in 1..NSEC, as the
// coefficient bank gives it, and changes only on a swap edge (or in reset). Each assertion
// mirrors one in bq_seq_chk.
module bq_seq_formal #(
    parameter NSEC   = 4,   // sections built
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // coefficient width, signed, two integer bits
    parameter BDATA  = 24,  // section data width
    parameter BACC   = 48,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 1    // MAC engines
) (
    input wire           clk,
    input wire           rst_n,
    input wire           inbuf_valid,
    input wire [BIN-1:0] inbuf_data,
    input wire           out_res_valid_s7,
    input wire           outbuf_ready,
    input wire           cc_pending,
    // SECTIONS of the set that the next swap installs
    input wire [    3:0] f_new_sections
);

  `include "bq_params.vh"

  localparam [7:0] F_NSEC = NSEC;
  localparam [7:0] F_ONE = 8'd1;

  wire                   seq_admit;
  wire                   seq_advance;
  wire                   seq_swap_ok;
  wire [      BDATA-1:0] seq_x_s1;
  wire [          L-1:0] seq_valid_s1;
  wire [    L*BQ_GW-1:0] seq_sec_s1;
  wire [L*BQ_SLOT_W-1:0] seq_slot_s1;
  wire [          L-1:0] seq_final_s1;

  reg  [          L-1:0] bank_eng_used;
  reg  [    L*BQ_GW-1:0] bank_eng_last_sec;
  reg  [          L-1:0] bank_eng_final;

  bq_seq #(
      .NSEC  (NSEC),
      .BIN   (BIN),
      .BCOEFF(BCOEFF),
      .BDATA (BDATA),
      .BACC  (BACC),
      .BOUT  (BOUT),
      .L     (L)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .inbuf_valid      (inbuf_valid),
      .inbuf_data       (inbuf_data),
      .seq_admit        (seq_admit),
      .out_res_valid_s7 (out_res_valid_s7),
      .outbuf_ready     (outbuf_ready),
      .seq_advance      (seq_advance),
      .cc_pending       (cc_pending),
      .seq_swap_ok      (seq_swap_ok),
      .bank_eng_used    (bank_eng_used),
      .bank_eng_last_sec(bank_eng_last_sec),
      .bank_eng_final   (bank_eng_final),
      .seq_x_s1         (seq_x_s1),
      .seq_valid_s1     (seq_valid_s1),
      .seq_sec_s1       (seq_sec_s1),
      .seq_slot_s1      (seq_slot_s1),
      .seq_final_s1     (seq_final_s1)
  );

  // Frame state of the unit (the checker is bound to the same registers and nets).
  wire [    L*BQ_GW-1:0] seq_sec_s0 = dut.seq_sec_s0;
  wire [L*BQ_SLOT_W-1:0] seq_slot_s0 = dut.seq_slot_s0;
  wire [          L-1:0] seq_last_s1 = dut.seq_last_s1;
  wire [          L-1:0] seq_issue = dut.seq_issue;
  wire [          L-1:0] seq_mid = dut.seq_mid;
  wire                   seq_all_idle = dut.seq_all_idle;

  // Reset is asserted in the first cycle; afterwards it is free.
  reg                    f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Active configuration: SECTIONS S, G = ceil(S/L); engine e owns sections e*G ..
  // min(S, (e+1)*G)-1. Loaded with a new S on a swap edge and in reset, held otherwise.
  // ---------------------------------------------------------------------------
  wire f_swap = cc_pending && seq_swap_ok;
  reg [3:0] f_sections;

  always @(posedge clk) begin
    if (!rst_n || f_swap) begin
      f_sections <= f_new_sections;
    end
  end

  reg [7:0] f_group;
  reg [7:0] f_own;
  integer f_k;
  integer f_e;

  always @(*) begin
    f_group = F_ONE;
    for (f_k = 2; f_k <= BQ_GMAX; f_k = f_k + 1) begin
      if ({4'd0, f_sections} > (f_k - 1) * L) begin
        f_group = f_k;
      end
    end
    for (f_e = 0; f_e < L; f_e = f_e + 1) begin
      if ({4'd0, f_sections} > f_e * f_group) begin
        f_own = {4'd0, f_sections} - f_e * f_group;
        if (f_own > f_group) begin
          f_own = f_group;
        end
        bank_eng_used[f_e] = 1'b1;
        bank_eng_last_sec[f_e*BQ_GW+:BQ_GW] = f_own - F_ONE;
        bank_eng_final[f_e] = ({4'd0, f_sections} <= (f_e + 1) * f_group);
      end else begin
        f_own = 8'd0;
        bank_eng_used[f_e] = 1'b0;
        bank_eng_last_sec[f_e*BQ_GW+:BQ_GW] = {BQ_GW{1'b0}};
        bank_eng_final[f_e] = 1'b0;
      end
    end
  end

  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
    assume (f_sections >= 4'd1 && {4'd0, f_sections} <= F_NSEC);
    assume (f_new_sections >= 4'd1 && {4'd0, f_new_sections} <= F_NSEC);
  end

  // ---------------------------------------------------------------------------
  // References, as bq_seq_chk builds them: SECTIONS and G decoded back from the bank's
  // per-engine view; engine e between frames; engine e about to start (the frame end of
  // engine e-1 is in its issue register and e has sections); the output boundary.
  // ---------------------------------------------------------------------------
  reg [7:0] f_dec_sections;
  wire [7:0] f_dec_group = {{(8 - BQ_GW) {1'b0}}, bank_eng_last_sec[BQ_GW-1:0]} + F_ONE;
  reg [L-1:0] f_free;
  reg [L-1:0] f_chain_start;
  integer f_d;

  always @(*) begin
    f_dec_sections = 8'd0;
    for (f_d = 0; f_d < L; f_d = f_d + 1) begin
      if (bank_eng_used[f_d]) begin
        f_dec_sections = f_dec_sections + {{(8 - BQ_GW) {1'b0}},
                                           bank_eng_last_sec[f_d*BQ_GW+:BQ_GW]} + F_ONE;
      end
      f_free[f_d] = (seq_sec_s0[f_d*BQ_GW+:BQ_GW] == {BQ_GW{1'b0}}) &&
          (seq_slot_s0[f_d*BQ_SLOT_W+:BQ_SLOT_W] == BQ_SLOT_B2);
      if (f_d == 0) begin
        f_chain_start[f_d] = 1'b0;
      end else begin
        f_chain_start[f_d] = seq_valid_s1[f_d-1] && seq_last_s1[f_d-1] && bank_eng_used[f_d];
      end
    end
  end

  wire f_boundary = (&f_free) && !(|f_chain_start);
  wire f_hold = cc_pending && !f_boundary;
  wire f_final_one = (bank_eng_final != {L{1'b0}}) &&
      ((bank_eng_final & (bank_eng_final - 1'b1)) == {L{1'b0}});
  wire f_one_engine = (bank_eng_used == {{(L - 1) {1'b0}}, 1'b1});
  // The sample at the top of the data word (an independent form of the unit's concatenation).
  wire [BDATA+BIN-1:0] f_x_wide = {{BDATA{1'b0}}, inbuf_data} << BQ_ALIGN;
  wire [BDATA-1:0] f_x_aligned = f_x_wide[BDATA-1:0];

  // The slot each engine issued last (the checker's prev_* arrays).
  reg [L-1:0] f_iss_valid;
  reg [L*BQ_GW-1:0] f_iss_sec;
  reg [L*BQ_SLOT_W-1:0] f_iss_slot;
  reg [L-1:0] f_iss_last;
  integer f_i;
  // The slot to issue next ends the frame.
  reg [L-1:0] f_frame_end;

  always @(*) begin
    for (f_i = 0; f_i < L; f_i = f_i + 1) begin
      f_frame_end[f_i] = (seq_slot_s0[f_i*BQ_SLOT_W+:BQ_SLOT_W] == BQ_SLOT_B0) &&
          (seq_sec_s0[f_i*BQ_GW+:BQ_GW] == bank_eng_last_sec[f_i*BQ_GW+:BQ_GW]);
    end
  end

  genvar iss_idx;
  generate
    for (iss_idx = 0; iss_idx < L; iss_idx = iss_idx + 1) begin : g_iss
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          f_iss_valid[iss_idx] <= 1'b0;
          f_iss_sec[iss_idx*BQ_GW+:BQ_GW] <= {BQ_GW{1'b0}};
          f_iss_slot[iss_idx*BQ_SLOT_W+:BQ_SLOT_W] <= {BQ_SLOT_W{1'b0}};
          f_iss_last[iss_idx] <= 1'b0;
        end else if (seq_issue[iss_idx]) begin
          f_iss_valid[iss_idx] <= 1'b1;
          f_iss_sec[iss_idx*BQ_GW+:BQ_GW] <= seq_sec_s0[iss_idx*BQ_GW+:BQ_GW];
          f_iss_slot[iss_idx*BQ_SLOT_W+:BQ_SLOT_W] <= seq_slot_s0[iss_idx*BQ_SLOT_W+:BQ_SLOT_W];
          f_iss_last[iss_idx] <= f_frame_end[iss_idx];
        end
      end
    end
  endgenerate

  // Registered copies standing in for $past.
  reg f_prev_rst_n = 1'b0;
  reg f_prev_advance;
  reg f_prev_admit;
  reg f_prev_swap;
  reg [L-1:0] f_prev_issue;
  reg [L-1:0] f_prev_valid_s1;
  reg [L*BQ_GW-1:0] f_prev_sec_s1;
  reg [L*BQ_SLOT_W-1:0] f_prev_slot_s1;
  reg [L-1:0] f_prev_last_s1;
  reg [L*BQ_GW-1:0] f_prev_sec_s0;
  reg [L*BQ_SLOT_W-1:0] f_prev_slot_s0;
  reg [L-1:0] f_prev_frame_end;
  reg [BDATA-1:0] f_prev_x_s1;
  reg [BDATA-1:0] f_prev_x_aligned;
  reg [L-1:0] f_prev_used;
  reg [L*BQ_GW-1:0] f_prev_last_sec;
  reg [L-1:0] f_prev_final;

  always @(posedge clk) begin
    f_prev_rst_n     <= rst_n;
    f_prev_advance   <= seq_advance;
    f_prev_admit     <= seq_admit;
    f_prev_swap      <= f_swap;
    f_prev_issue     <= seq_issue;
    f_prev_valid_s1  <= seq_valid_s1;
    f_prev_sec_s1    <= seq_sec_s1;
    f_prev_slot_s1   <= seq_slot_s1;
    f_prev_last_s1   <= seq_last_s1;
    f_prev_sec_s0    <= seq_sec_s0;
    f_prev_slot_s0   <= seq_slot_s0;
    f_prev_frame_end <= f_frame_end;
    f_prev_x_s1      <= seq_x_s1;
    f_prev_x_aligned <= f_x_aligned;
    f_prev_used      <= bank_eng_used;
    f_prev_last_sec  <= bank_eng_last_sec;
    f_prev_final     <= bank_eng_final;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;

  // ---------------------------------------------------------------------------
  // Properties of the whole sequencer.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      f_advance : assert (seq_advance == !(out_res_valid_s7 && !outbuf_ready));
      f_boundary_def : assert (seq_all_idle == f_boundary);
      f_swap_ok : assert (seq_swap_ok == (seq_advance && f_boundary));
      f_swap_ok_no_frame : assert (!seq_swap_ok || !(|seq_mid));
      f_admit_at_boundary : assert (!seq_admit || (seq_advance && f_free[0] && inbuf_valid));
      f_admit_held_for_swap : assert (!(f_hold && seq_admit));
      f_admit_when_free :
      assert (!(seq_advance && inbuf_valid && f_free[0] && !f_hold) || seq_admit);
      f_single_engine_boundary : assert (!f_one_engine || (seq_all_idle == f_free[0]));
      f_frozen : assert (seq_advance || seq_issue == {L{1'b0}});
      // The configuration model as the checker sees it: one final engine, and the decoded
      // SECTIONS and G are those of the model.
      f_one_final_engine : assert (f_final_one);
      f_config_decode : assert (f_dec_sections == {4'd0, f_sections} && f_dec_group == f_group);
    end
    if (f_live2) begin
      if (!f_prev_advance) begin
        f_frozen_hold :
        assert (seq_valid_s1 == f_prev_valid_s1 && seq_sec_s1 == f_prev_sec_s1 &&
            seq_slot_s1 == f_prev_slot_s1 && seq_sec_s0 == f_prev_sec_s0 &&
            seq_slot_s0 == f_prev_slot_s0 && seq_last_s1 == f_prev_last_s1);
      end
      if (f_prev_admit) begin
        f_x_load : assert (seq_x_s1 == f_prev_x_aligned);
      end else begin
        f_x_hold : assert (seq_x_s1 == f_prev_x_s1);
      end
      if (!f_prev_swap) begin
        f_config_at_swap :
        assert (bank_eng_used == f_prev_used && bank_eng_last_sec == f_prev_last_sec &&
            bank_eng_final == f_prev_final);
      end
    end
    if (f_release) begin
      f_idle_at_release :
      assert (seq_valid_s1 == {L{1'b0}} && (&f_free) && seq_last_s1 == {L{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Per engine: ranges, slot and section order, frame starts, the issue registers and the
  // final flag.
  // ---------------------------------------------------------------------------
  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin : g_eng
      wire [BQ_GW-1:0] sec_s0 = seq_sec_s0[eng_idx*BQ_GW+:BQ_GW];
      wire [BQ_SLOT_W-1:0] slot_s0 = seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W];
      wire [BQ_GW-1:0] sec_s1 = seq_sec_s1[eng_idx*BQ_GW+:BQ_GW];
      wire [BQ_SLOT_W-1:0] slot_s1 = seq_slot_s1[eng_idx*BQ_SLOT_W+:BQ_SLOT_W];
      wire [BQ_GW-1:0] last_sec = bank_eng_last_sec[eng_idx*BQ_GW+:BQ_GW];
      wire [BQ_GW-1:0] iss_sec = f_iss_sec[eng_idx*BQ_GW+:BQ_GW];
      wire [BQ_SLOT_W-1:0] iss_slot = f_iss_slot[eng_idx*BQ_SLOT_W+:BQ_SLOT_W];
      wire [7:0] glob_sec = eng_idx * f_dec_group + {{(8 - BQ_GW) {1'b0}}, sec_s1};
      wire valid_s1 = seq_valid_s1[eng_idx];
      wire issue = seq_issue[eng_idx];

      always @(*) begin
        if (f_live) begin
          f_slot_range : assert (slot_s0 <= BQ_SLOT_B0);
          f_sec_range : assert (sec_s0 <= last_sec || !seq_mid[eng_idx]);
          f_mid_def : assert (seq_mid[eng_idx] == !f_free[eng_idx]);
          f_no_gap : assert (!(seq_mid[eng_idx] && seq_advance) || issue);
          f_unused_engine_still :
          assert (bank_eng_used[eng_idx] || (!seq_mid[eng_idx] && !issue && !valid_s1));
          if (issue && slot_s0 != BQ_SLOT_B2) begin
            f_slot_order :
            assert (f_iss_valid[eng_idx] && iss_sec == sec_s0 && iss_slot == slot_s0 - 1'b1);
          end
          if (issue && slot_s0 == BQ_SLOT_B2 && sec_s0 != {BQ_GW{1'b0}}) begin
            f_section_order :
            assert (f_iss_valid[eng_idx] && iss_slot == BQ_SLOT_B0 && iss_sec == sec_s0 - 1'b1);
          end
          // The issue register holds the slot issued last.
          f_issue_regs :
          assert (sec_s1 == iss_sec && slot_s1 == iss_slot &&
              seq_last_s1[eng_idx] == f_iss_last[eng_idx]);
          if (issue && !seq_mid[eng_idx]) begin
            f_frame_start : assert (!f_iss_valid[eng_idx] || f_iss_last[eng_idx]);
          end
          if (valid_s1) begin
            f_valid_range : assert (slot_s1 <= BQ_SLOT_B0 && sec_s1 <= last_sec);
            f_last_flag :
            assert (seq_last_s1[eng_idx] == (slot_s1 == BQ_SLOT_B0 && sec_s1 == last_sec));
            f_final_section :
            assert (seq_final_s1[eng_idx] == (bank_eng_final[eng_idx] && sec_s1 == last_sec));
            f_final_cascade :
            assert (seq_final_s1[eng_idx] == (glob_sec + F_ONE == f_dec_sections));
            if (seq_final_s1[eng_idx] && slot_s1 == BQ_SLOT_B0) begin
              f_final_b0_ends_frame : assert (seq_last_s1[eng_idx]);
            end
          end
        end
        if (f_live2) begin
          if (f_prev_issue[eng_idx]) begin
            f_issue_valid : assert (valid_s1);
          end
          if (f_prev_advance && !f_prev_issue[eng_idx]) begin
            f_no_issue_invalid : assert (!valid_s1);
          end
        end
      end

      if (eng_idx > 0) begin : g_chain
        always @(*) begin
          if (f_live) begin
            f_chain :
            assert (!(f_chain_start[eng_idx] && seq_advance) || (issue && !seq_mid[eng_idx]));
            f_chain_only : assert (!(issue && !seq_mid[eng_idx]) || f_chain_start[eng_idx]);
          end
        end
      end

      // Reachability (cover task).
      always @(*) begin
        if (f_live) begin
          c_frame_start : cover (issue && !seq_mid[eng_idx]);
          c_stall_mid_frame : cover (seq_mid[eng_idx] && !seq_advance);
          c_final_not_b0 : cover (valid_s1 && seq_final_s1[eng_idx] && slot_s1 == BQ_SLOT_B2);
          c_frame_end : cover (valid_s1 && seq_last_s1[eng_idx]);
        end
      end
    end
  endgenerate

  // Reachability of the boundary rules (cover task): the hold for a pending swap, an
  // admission on the swap edge, a swap that changes SECTIONS, back-to-back frames of engine 0.
  always @(*) begin
    if (f_live) begin
      c_hold_for_swap : cover (cc_pending && !seq_all_idle && inbuf_valid && seq_advance);
      c_admit_on_swap : cover (f_swap && seq_admit);
      c_swap_changes_sections : cover (f_swap && f_new_sections != f_sections);
      c_back_to_back : cover (seq_valid_s1[0] && seq_last_s1[0] && seq_admit);
    end
  end

endmodule
