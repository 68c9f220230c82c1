// Checker of bq_seq: per engine the issued slots run b2 b1 a2 a1 b0 and the sections in order,
// a frame starts only at its first slot and, once started, issues on every advancing cycle;
// nothing issues while frozen; admission and the swap only at an output boundary; the final
// flag on every slot of the cascade's last section; the bank view the unit's formal proof
// assumes. Every property of that proof is an assertion here
// ("dovetail-fir: biquad IIR cascade: formal proofs").
`default_nettype none  // a misspelt bind connection must not become an implicit net
module bq_seq_chk #(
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
    inbuf_valid,
    inbuf_data,
    seq_admit,
    out_res_valid_s7,
    outbuf_ready,
    seq_advance,
    cc_pending,
    seq_swap_ok,
    bank_eng_used,
    bank_eng_last_sec,
    bank_eng_final,
    seq_x_s1,
    seq_valid_s1,
    seq_sec_s1,
    seq_slot_s1,
    seq_final_s1,
    seq_sec_s0,
    seq_slot_s0,
    seq_last_s1,
    seq_issue,
    seq_mid,
    seq_all_idle
);

  `include "bq_params.vh"

  input logic clk;
  input logic rst_n;
  input logic inbuf_valid;
  input logic [BIN-1:0] inbuf_data;
  input logic seq_admit;
  input logic out_res_valid_s7;
  input logic outbuf_ready;
  input logic seq_advance;
  input logic cc_pending;
  input logic seq_swap_ok;
  input logic [L-1:0] bank_eng_used;
  input logic [L*BQ_GW-1:0] bank_eng_last_sec;
  input logic [L-1:0] bank_eng_final;
  input logic [BDATA-1:0] seq_x_s1;
  input logic [L-1:0] seq_valid_s1;
  input logic [L*BQ_GW-1:0] seq_sec_s1;
  input logic [L*BQ_SLOT_W-1:0] seq_slot_s1;
  input logic [L-1:0] seq_final_s1;
  input logic [L*BQ_GW-1:0] seq_sec_s0;
  input logic [L*BQ_SLOT_W-1:0] seq_slot_s0;
  input logic [L-1:0] seq_last_s1;
  input logic [L-1:0] seq_issue;
  input logic [L-1:0] seq_mid;
  input logic seq_all_idle;

  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  // ---------------------------------------------------------------------------
  // References: SECTIONS and G decoded from the bank's per-engine view (engine 0 always owns
  // G sections); engine e between frames (both counters 0); engine e about to start (the
  // frame end of engine e-1 in its issue register, e with sections); the output boundary;
  // the slot to issue next ends the frame; the admitted sample aligned onto the data format.
  // ---------------------------------------------------------------------------
  int chk_dec_sections;
  int chk_dec_group;
  logic [L-1:0] chk_free;
  logic [L-1:0] chk_chain_start;
  logic [L-1:0] chk_frame_end;
  logic chk_config_legal;

  always_comb begin
    int own;
    chk_dec_group = int'(bank_eng_last_sec[BQ_GW-1:0]) + 1;
    chk_dec_sections = 0;
    for (int eng = 0; eng < L; eng++) begin
      if (bank_eng_used[eng]) begin
        chk_dec_sections += int'(bank_eng_last_sec[eng*BQ_GW+:BQ_GW]) + 1;
      end
      chk_free[eng] = (seq_sec_s0[eng*BQ_GW+:BQ_GW] == '0) &&
          (seq_slot_s0[eng*BQ_SLOT_W+:BQ_SLOT_W] == BQ_SLOT_B2);
      chk_chain_start[eng] = (eng > 0) && seq_valid_s1[(eng>0)?eng-1 : 0] &&
          seq_last_s1[(eng>0)?eng-1 : 0] && bank_eng_used[eng];
      chk_frame_end[eng] = (seq_slot_s0[eng*BQ_SLOT_W+:BQ_SLOT_W] == BQ_SLOT_B0) &&
          (seq_sec_s0[eng*BQ_GW+:BQ_GW] == bank_eng_last_sec[eng*BQ_GW+:BQ_GW]);
    end
    // The view is that of one SECTIONS value S in 1..NSEC with G = ceil(S/L).
    chk_config_legal = (chk_dec_sections >= 1) && (chk_dec_sections <= NSEC) &&
        (chk_dec_group == (chk_dec_sections + L - 1) / L);
    for (int eng = 0; eng < L; eng++) begin
      own = chk_dec_sections - eng * chk_dec_group;
      if (own > chk_dec_group) begin
        own = chk_dec_group;
      end
      if (own > 0) begin
        if (!bank_eng_used[eng] || int'(bank_eng_last_sec[eng*BQ_GW+:BQ_GW]) != own - 1 ||
            bank_eng_final[eng] != (chk_dec_sections <= (eng + 1) * chk_dec_group)) begin
          chk_config_legal = 1'b0;
        end
      end else if (bank_eng_used[eng] || bank_eng_final[eng]) begin
        chk_config_legal = 1'b0;
      end
    end
  end

  wire chk_boundary = (&chk_free) && !(|chk_chain_start);
  wire chk_hold = cc_pending && !chk_boundary;
  wire chk_one_engine = (bank_eng_used == L'(1));
  wire [BDATA-1:0] chk_x_aligned = BDATA'({{BDATA{1'b0}}, inbuf_data} << BQ_ALIGN);

  // ---------------------------------------------------------------------------
  // The whole sequencer: advance, the output boundary and swap_ok, admission and its hold.
  // ---------------------------------------------------------------------------
  a_advance :
  assert property (seq_advance == !(out_res_valid_s7 && !outbuf_ready))
  else $error("bq_seq: advance is not 'no result held that the output buffer cannot take'");

  a_boundary_def :
  assert property (seq_all_idle == chk_boundary)
  else $error("bq_seq: the output boundary is not 'no frame in progress and none to start'");

  a_swap_ok :
  assert property (seq_swap_ok |-> seq_advance && seq_all_idle && !(|seq_mid))
  else $error("bq_seq: swap_ok outside an output boundary");

  a_swap_ok_complete :
  assert property (seq_advance && seq_all_idle |-> seq_swap_ok)
  else $error("bq_seq: an output boundary was not offered to the swap");

  a_swap_ok_def :
  assert property (seq_swap_ok == (seq_advance && chk_boundary))
  else $error("bq_seq: swap_ok is not advance at an output boundary");

  a_swap_ok_no_frame :
  assert property (seq_swap_ok |-> !(|seq_mid))
  else $error("bq_seq: swap_ok with a frame in progress");

  a_admit_at_boundary :
  assert property (seq_admit |-> seq_advance && chk_free[0] && inbuf_valid)
  else $error("bq_seq: a sample was admitted in the middle of a frame or while frozen");

  a_admit_held_for_swap :
  assert property (chk_hold |-> !seq_admit)
  else $error("bq_seq: a sample was admitted while a swap waited for the cascade to drain");

  a_admit_when_free :
  assert property (seq_advance && inbuf_valid && chk_free[0] && !chk_hold |-> seq_admit)
  else $error("bq_seq: a waiting sample was not admitted at a frame boundary of engine 0");

  a_single_engine_boundary :
  assert property (chk_one_engine |-> seq_all_idle == chk_free[0])
  else $error("bq_seq: with one engine used, a frame boundary is not an output boundary");

  a_frozen :
  assert property (!seq_advance |-> seq_issue == '0)
  else $error("bq_seq: a slot issued while advance was low");

  a_frozen_hold :
  assert property (!seq_advance |=> $stable(
      seq_valid_s1
  ) && $stable(
      seq_sec_s1
  ) && $stable(
      seq_slot_s1
  ) && $stable(
      seq_sec_s0
  ) && $stable(
      seq_slot_s0
  ) && $stable(
      seq_last_s1
  ))
  else $error("bq_seq: the sequencer moved while advance was low");

  a_x_load :
  assert property (seq_admit |=> seq_x_s1 == $past(chk_x_aligned))
  else $error("bq_seq: the admitted sample is not the input buffer head, aligned");

  a_x_hold :
  assert property (!seq_admit |=> $stable(seq_x_s1))
  else $error("bq_seq: the admitted-sample register loaded without an admission");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> seq_valid_s1 == '0 && (&chk_free) && seq_last_s1 == '0)
  else $error("bq_seq: not between frames when reset releases");

  // Environment of the unit (the coefficient bank): the per-engine view is that of one
  // SECTIONS value and changes only on a swap edge; one engine holds the last section.
  a_one_final_engine :
  assert property ($onehot(bank_eng_final))
  else $error("bq_seq: not exactly one engine holds the cascade's last section");

  a_config_legal :
  assert property (chk_config_legal)
  else $error("bq_seq: the bank's per-engine view is not that of one SECTIONS value");

  a_config_at_swap :
  assert property (!(cc_pending && seq_swap_ok) |=> $stable(
      bank_eng_used
  ) && $stable(
      bank_eng_last_sec
  ) && $stable(
      bank_eng_final
  ))
  else $error("bq_seq: the active configuration changed without a swap");

  // The slot each engine issued before, kept by the checker in module-level arrays: the
  // properties index them with the generate index only.
  logic [L-1:0] prev_valid;
  logic [L*BQ_GW-1:0] prev_sec;
  logic [L*BQ_SLOT_W-1:0] prev_slot;
  logic [L-1:0] prev_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= '0;
      prev_sec   <= '0;
      prev_slot  <= '0;
      prev_last  <= '0;
    end else begin
      for (int eng = 0; eng < L; eng++) begin
        if (seq_issue[eng]) begin
          prev_valid[eng] <= 1'b1;
          prev_sec[eng*BQ_GW+:BQ_GW] <= seq_sec_s0[eng*BQ_GW+:BQ_GW];
          prev_slot[eng*BQ_SLOT_W+:BQ_SLOT_W] <= seq_slot_s0[eng*BQ_SLOT_W+:BQ_SLOT_W];
          prev_last[eng] <= chk_frame_end[eng];
        end
      end
    end
  end

  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin : g_eng
      wire [BQ_GW-1:0] chk_sec_s0 = seq_sec_s0[eng_idx*BQ_GW+:BQ_GW];
      wire [BQ_SLOT_W-1:0] chk_slot_s0 = seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W];
      wire [BQ_GW-1:0] chk_sec_s1 = seq_sec_s1[eng_idx*BQ_GW+:BQ_GW];
      wire [BQ_SLOT_W-1:0] chk_slot_s1 = seq_slot_s1[eng_idx*BQ_SLOT_W+:BQ_SLOT_W];
      wire [BQ_GW-1:0] chk_last_sec = bank_eng_last_sec[eng_idx*BQ_GW+:BQ_GW];
      // The issued slot's section in the cascade: e*G + its section in the engine's group.
      wire [31:0] chk_glob_sec = 32'(eng_idx * chk_dec_group + int'(chk_sec_s1));

      a_slot_range :
      assert property (chk_slot_s0 <= BQ_SLOT_B0)
      else $error("bq_seq: engine %0d slot index out of range", eng_idx);

      a_sec_range :
      assert property (chk_sec_s0 <= chk_last_sec || !seq_mid[eng_idx])
      else $error("bq_seq: engine %0d section index past its group", eng_idx);

      a_mid_def :
      assert property (seq_mid[eng_idx] == !chk_free[eng_idx])
      else $error("bq_seq: engine %0d in a frame is not 'a counter off its first slot'", eng_idx);

      a_slot_order :
      assert property (seq_issue[eng_idx] && chk_slot_s0 != BQ_SLOT_B2 |-> prev_valid[eng_idx] &&
                       prev_sec[eng_idx*BQ_GW+:BQ_GW] == chk_sec_s0 &&
                       prev_slot[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] == chk_slot_s0 - 1'b1)
      else $error("bq_seq: engine %0d slots not in the order b2 b1 a2 a1 b0", eng_idx);

      a_section_order :
      assert property (seq_issue[eng_idx] && chk_slot_s0 == BQ_SLOT_B2 && chk_sec_s0 != '0 |->
                       prev_valid[eng_idx] && prev_slot[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] == BQ_SLOT_B0
                       && prev_sec[eng_idx*BQ_GW+:BQ_GW] == chk_sec_s0 - 1'b1)
      else $error("bq_seq: engine %0d sections not in order", eng_idx);

      a_frame_start :
      assert property (seq_issue[eng_idx] && !seq_mid[eng_idx] |->
                       !prev_valid[eng_idx] || prev_last[eng_idx])
      else $error("bq_seq: engine %0d started a frame before the last one ended", eng_idx);

      a_no_gap :
      assert property (seq_mid[eng_idx] && seq_advance |-> seq_issue[eng_idx])
      else $error("bq_seq: engine %0d left a bubble inside a frame", eng_idx);

      a_unused_engine_idle :
      assert property (!bank_eng_used[eng_idx] && !seq_mid[eng_idx] |-> !seq_issue[eng_idx])
      else $error("bq_seq: engine %0d without sections started a frame", eng_idx);

      a_unused_engine_still :
      assert property (!bank_eng_used[eng_idx] |->
                       !seq_mid[eng_idx] && !seq_issue[eng_idx] && !seq_valid_s1[eng_idx])
      else $error("bq_seq: engine %0d without sections holds or issues a slot", eng_idx);

      // The issue register holds the slot issued last (the prev_* arrays load on the same
      // edges; both reset to section 0, slot b2).
      a_issue_regs :
      assert property (chk_sec_s1 == prev_sec[eng_idx*BQ_GW+:BQ_GW] &&
                       chk_slot_s1 == prev_slot[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] &&
                       seq_last_s1[eng_idx] == prev_last[eng_idx])
      else $error("bq_seq: engine %0d issue register does not hold the issued slot", eng_idx);

      a_issue_valid :
      assert property (seq_issue[eng_idx] |=> seq_valid_s1[eng_idx])
      else
        $error("bq_seq: engine %0d issued a slot that the issue register does not flag", eng_idx);

      a_no_issue_invalid :
      assert property (seq_advance && !seq_issue[eng_idx] |=> !seq_valid_s1[eng_idx])
      else $error("bq_seq: engine %0d issue register valid without an issued slot", eng_idx);

      a_valid_range :
      assert property (seq_valid_s1[eng_idx] |-> chk_slot_s1 <= BQ_SLOT_B0 &&
                       chk_sec_s1 <= chk_last_sec)
      else $error("bq_seq: engine %0d issued a slot outside its group", eng_idx);

      a_last_flag :
      assert property (seq_valid_s1[eng_idx] |-> seq_last_s1[eng_idx] ==
                       (chk_slot_s1 == BQ_SLOT_B0 && chk_sec_s1 == chk_last_sec))
      else $error("bq_seq: engine %0d frame-end flag not exactly on the last b0 slot", eng_idx);

      a_final_section :
      assert property (seq_valid_s1[eng_idx] |-> seq_final_s1[eng_idx] ==
                       (bank_eng_final[eng_idx] && chk_sec_s1 == chk_last_sec))
      else
        $error(
            "bq_seq: engine %0d final flag not on exactly the slots of the last section", eng_idx
        );

      a_final_cascade :
      assert property (seq_valid_s1[eng_idx] |->
                       seq_final_s1[eng_idx] == (chk_glob_sec + 1 == 32'(chk_dec_sections)))
      else $error("bq_seq: engine %0d final flag not on the cascade's section SECTIONS-1", eng_idx);

      a_final_b0_ends_frame :
      assert property (seq_valid_s1[eng_idx] && seq_final_s1[eng_idx] &&
                       chk_slot_s1 == BQ_SLOT_B0 |-> seq_last_s1[eng_idx])
      else $error("bq_seq: engine %0d final b0 slot does not end the frame", eng_idx);

      c_final_not_b0 :
      cover property (seq_valid_s1[eng_idx] && seq_final_s1[eng_idx] && chk_slot_s1 == BQ_SLOT_B2);

      c_frame_end :
      cover property (seq_valid_s1[eng_idx] && seq_last_s1[eng_idx]);

      if (eng_idx > 0) begin : g_chain
        a_chain :
        assert property (chk_chain_start[eng_idx] && seq_advance |->
                         seq_issue[eng_idx] && !seq_mid[eng_idx])
        else
          $error(
              "bq_seq: engine %0d did not start on the frame end of engine %0d",
              eng_idx,
              eng_idx - 1
          );

        a_chain_only :
        assert property (seq_issue[eng_idx] && !seq_mid[eng_idx] |-> chk_chain_start[eng_idx])
        else
          $error(
              "bq_seq: engine %0d started a frame without the frame end of engine %0d",
              eng_idx,
              eng_idx - 1
          );
      end

      c_frame_start :
      cover property (seq_issue[eng_idx] && !seq_mid[eng_idx]);

      c_stall_mid_frame :
      cover property (seq_mid[eng_idx] && !seq_advance);
    end
  endgenerate

  c_hold_for_swap :
  cover property (cc_pending && !seq_all_idle && inbuf_valid);

  c_admit_on_swap :
  cover property (cc_pending && seq_swap_ok && seq_admit);

  c_back_to_back :
  cover property (seq_valid_s1[0] && seq_last_s1[0] && seq_admit);

endmodule

bind bq_seq bq_seq_chk #(
    .NSEC  (NSEC),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BDATA (BDATA),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_bq_seq_chk (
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
    .seq_final_s1     (seq_final_s1),
    .seq_sec_s0       (seq_sec_s0),
    .seq_slot_s0      (seq_slot_s0),
    .seq_last_s1      (seq_last_s1),
    .seq_issue        (seq_issue),
    .seq_mid          (seq_mid),
    .seq_all_idle     (seq_all_idle)
);

`default_nettype wire
