// Checker of bq_seq: per engine the issued slots run b2 b1 a2 a1 b0 and the sections in order,
// a frame starts only at its first slot and, once started, issues on every advancing cycle;
// nothing issues while frozen; admission and the swap only at an output boundary; the final
// flag on every slot of the cascade's last section.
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
    seq_admit,
    seq_advance,
    cc_pending,
    seq_swap_ok,
    bank_eng_used,
    bank_eng_last_sec,
    bank_eng_final,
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
  input logic seq_admit;
  input logic seq_advance;
  input logic cc_pending;
  input logic seq_swap_ok;
  input logic [L-1:0] bank_eng_used;
  input logic [L*BQ_GW-1:0] bank_eng_last_sec;
  input logic [L-1:0] bank_eng_final;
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
  default disable iff (chk_in_reset); a_admit_at_boundary :
  assert property (seq_admit |-> seq_advance && !seq_mid[0] && inbuf_valid)
  else $error("bq_seq: a sample was admitted in the middle of a frame or while frozen");

  a_admit_held_for_swap :
  assert property (cc_pending && !seq_all_idle |-> !seq_admit)
  else $error("bq_seq: a sample was admitted while a swap waited for the cascade to drain");

  a_swap_ok :
  assert property (seq_swap_ok |-> seq_advance && seq_all_idle && !(|seq_mid))
  else $error("bq_seq: swap_ok outside an output boundary");

  a_swap_ok_complete :
  assert property (seq_advance && seq_all_idle |-> seq_swap_ok)
  else $error("bq_seq: an output boundary was not offered to the swap");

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
  ))
  else $error("bq_seq: the sequencer moved while advance was low");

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
          prev_last[eng] <= (seq_slot_s0[eng*BQ_SLOT_W+:BQ_SLOT_W] == BQ_SLOT_B0) &&
              (seq_sec_s0[eng*BQ_GW+:BQ_GW] == bank_eng_last_sec[eng*BQ_GW+:BQ_GW]);
        end
      end
    end
  end

  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin : g_eng
      a_slot_range :
      assert property (seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] <= BQ_SLOT_B0)
      else $error("bq_seq: engine %0d slot index out of range", eng_idx);

      a_sec_range :
      assert property (seq_sec_s0[eng_idx*BQ_GW+:BQ_GW] <= bank_eng_last_sec[eng_idx*BQ_GW+:BQ_GW]
                       || !seq_mid[eng_idx])
      else $error("bq_seq: engine %0d section index past its group", eng_idx);

      a_slot_order :
      assert property (seq_issue[eng_idx] && seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] != BQ_SLOT_B2
                       |-> prev_valid[eng_idx] &&
                       prev_sec[eng_idx*BQ_GW+:BQ_GW] == seq_sec_s0[eng_idx*BQ_GW+:BQ_GW] &&
                       prev_slot[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] ==
                       seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] - 1'b1)
      else $error("bq_seq: engine %0d slots not in the order b2 b1 a2 a1 b0", eng_idx);

      a_section_order :
      assert property (seq_issue[eng_idx] && seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] == BQ_SLOT_B2
                       && seq_sec_s0[eng_idx*BQ_GW+:BQ_GW] != '0 |-> prev_valid[eng_idx] &&
                       prev_slot[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] == BQ_SLOT_B0 &&
                       prev_sec[eng_idx*BQ_GW+:BQ_GW] == seq_sec_s0[eng_idx*BQ_GW+:BQ_GW] - 1'b1)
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

      a_final_section :
      assert property (seq_valid_s1[eng_idx] |-> seq_final_s1[eng_idx] ==
                       (bank_eng_final[eng_idx] && seq_sec_s1[eng_idx*BQ_GW+:BQ_GW] ==
                        bank_eng_last_sec[eng_idx*BQ_GW+:BQ_GW]))
      else
        $error(
            "bq_seq: engine %0d final flag not on exactly the slots of the last section", eng_idx
        );

      a_final_b0_ends_frame :
      assert property (seq_valid_s1[eng_idx] && seq_final_s1[eng_idx] &&
                       seq_slot_s1[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] == BQ_SLOT_B0 |->
                       seq_last_s1[eng_idx])
      else $error("bq_seq: engine %0d final b0 slot does not end the frame", eng_idx);

      c_final_not_b0 :
      cover property (seq_valid_s1[eng_idx] && seq_final_s1[eng_idx] &&
                      seq_slot_s1[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] == BQ_SLOT_B2);

      if (eng_idx > 0) begin : g_chain
        a_chain :
        assert property (seq_valid_s1[eng_idx-1] && seq_last_s1[eng_idx-1] && bank_eng_used[eng_idx]
                         && seq_advance |-> seq_issue[eng_idx] && !seq_mid[eng_idx])
        else
          $error(
              "bq_seq: engine %0d did not start on the frame end of engine %0d",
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

  // The final flag belongs to the last used engine only.
  a_one_final_engine :
  assert property ($onehot(bank_eng_final))
  else $error("bq_seq: not exactly one engine holds the cascade's last section");

  c_hold_for_swap :
  cover property (cc_pending && !seq_all_idle && inbuf_valid);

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
    .seq_admit        (seq_admit),
    .seq_advance      (seq_advance),
    .cc_pending       (cc_pending),
    .seq_swap_ok      (seq_swap_ok),
    .bank_eng_used    (bank_eng_used),
    .bank_eng_last_sec(bank_eng_last_sec),
    .bank_eng_final   (bank_eng_final),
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
