// Slot sequencer of the biquad cascade: admission of a sample from the input buffer, per engine
// the slot counters (five slots a section, b2 b1 a2 a1 b0, over the engine's sections), the
// chaining of frames from engine to engine, the global advance for backpressure and the output
// boundary for the bank swap, with the admission hold that drains the cascade for it. The final
// flag marks every slot of the cascade's last section.
module bq_seq #(
    parameter NSEC   = 4,   // sections built
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // coefficient width, signed, two integer bits
    parameter BDATA  = 24,  // section data width
    parameter BACC   = 48,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 1    // MAC engines
) (
    input  wire                                                       clk,
    input  wire                                                       rst_n,
    // input buffer head
    input  wire                                                       inbuf_valid,
    input  wire [                                            BIN-1:0] inbuf_data,
    output wire                                                       seq_admit,
    // flow control
    input  wire                                                       out_res_valid_s7,
    input  wire                                                       outbuf_ready,
    output wire                                                       seq_advance,
    // swap
    input  wire                                                       cc_pending,
    output wire                                                       seq_swap_ok,
    // active configuration per engine (section indices are BQ_GW bits)
    input  wire [                                              L-1:0] bank_eng_used,
    input  wire [L*((((NSEC+L-1)/L)>1)?$clog2((NSEC+L-1)/L) : 1)-1:0] bank_eng_last_sec,
    input  wire [                                              L-1:0] bank_eng_final,
    // admitted sample and the issued slot of each engine
    output reg  [                                          BDATA-1:0] seq_x_s1,
    output reg  [                                              L-1:0] seq_valid_s1,
    output reg  [L*((((NSEC+L-1)/L)>1)?$clog2((NSEC+L-1)/L) : 1)-1:0] seq_sec_s1,
    output reg  [                                            L*3-1:0] seq_slot_s1,
    output wire [                                              L-1:0] seq_final_s1
);

  `include "bq_params.vh"

  localparam [BQ_GW-1:0] SEQ_SEC_FIRST = 0;

  // Frame state per engine, also observation points: the slot to issue next (section, slot; both
  // 0 between frames) and whether the issued slot ends the frame.
  reg  [    L*BQ_GW-1:0] seq_sec_s0;
  reg  [L*BQ_SLOT_W-1:0] seq_slot_s0;
  reg  [          L-1:0] seq_last_s1;

  wire [          L-1:0] seq_mid;  // the next slot belongs to a frame already started
  wire [          L-1:0] seq_start;  // a frame starts with this slot
  wire [          L-1:0] seq_issue;  // a slot issues on this edge
  wire [          L-1:0] seq_idle;  // between frames, with no frame about to start (engines 1..)
  wire                   seq_all_idle;  // every engine between frames: an output boundary
  wire                   seq_hold;  // admission held while a swap waits for the cascade to drain

  // ---------------------------------------------------------------------------
  // Advance, from registered state only: the output round stage holds a result
  // that the output buffer cannot take.
  // ---------------------------------------------------------------------------
  assign seq_advance = !(out_res_valid_s7 && !outbuf_ready);

  // ---------------------------------------------------------------------------
  // Frame starts. Engine 0 starts on admission; engine e on the cycle after
  // engine e-1 issued the last slot of its frame, when e has sections.
  // ---------------------------------------------------------------------------
  genvar eng_idx;
  generate
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin : g_start
      assign seq_mid[eng_idx] = (seq_sec_s0[eng_idx*BQ_GW+:BQ_GW] != SEQ_SEC_FIRST) ||
          (seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] != BQ_SLOT_B2);
      if (eng_idx == 0) begin : g_first
        // Engine 0 always has sections; its used flag is 1.
        assign seq_start[eng_idx] = !seq_mid[eng_idx] && inbuf_valid && !seq_hold &&
            bank_eng_used[eng_idx];
        assign seq_idle[eng_idx] = !seq_mid[eng_idx];
      end else begin : g_chain
        assign seq_start[eng_idx] = seq_valid_s1[eng_idx-1] && seq_last_s1[eng_idx-1] &&
            bank_eng_used[eng_idx];
        assign seq_idle[eng_idx] = !seq_mid[eng_idx] && !seq_start[eng_idx];
      end
      assign seq_issue[eng_idx] = seq_advance && (seq_mid[eng_idx] || seq_start[eng_idx]);
    end
  endgenerate

  assign seq_all_idle = &seq_idle;
  // The last engine's frame end starts nothing.
  wire seq_unused_last = seq_last_s1[L-1];
  // With one engine in use every frame boundary of engine 0 is an output boundary, so the hold
  // never engages; with more, new samples wait until the later engines have finished theirs.
  assign seq_hold = cc_pending && !seq_all_idle;
  assign seq_swap_ok = seq_advance && seq_all_idle;
  assign seq_admit = seq_issue[0] && !seq_mid[0];

  // ---------------------------------------------------------------------------
  // Admitted sample, aligned onto the data format. Loads only on admission.
  // ---------------------------------------------------------------------------
  wire [BDATA-1:0] seq_x_aligned;

  generate
    if (BQ_ALIGN > 0) begin : g_align
      assign seq_x_aligned = {inbuf_data, {BQ_ALIGN{1'b0}}};
    end else begin : g_same
      assign seq_x_aligned = inbuf_data;
    end
  endgenerate

  always @(posedge clk) begin
    if (seq_admit) begin
      seq_x_s1 <= seq_x_aligned;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot counters and issued slots per engine.
  // ---------------------------------------------------------------------------
  generate
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin : g_eng
      wire [    BQ_GW-1:0] seq_sec = seq_sec_s0[eng_idx*BQ_GW+:BQ_GW];
      wire [BQ_SLOT_W-1:0] seq_slot = seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W];
      wire [    BQ_GW-1:0] seq_last_sec = bank_eng_last_sec[eng_idx*BQ_GW+:BQ_GW];
      wire                 seq_sec_end = (seq_slot == BQ_SLOT_B0);
      wire                 seq_frame_end = seq_sec_end && (seq_sec == seq_last_sec);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_sec_s0[eng_idx*BQ_GW+:BQ_GW]          <= SEQ_SEC_FIRST;
          seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] <= BQ_SLOT_B2;
        end else if (seq_issue[eng_idx]) begin
          if (seq_sec_end) begin
            seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] <= BQ_SLOT_B2;
            if (seq_frame_end) begin
              seq_sec_s0[eng_idx*BQ_GW+:BQ_GW] <= SEQ_SEC_FIRST;
            end else begin
              seq_sec_s0[eng_idx*BQ_GW+:BQ_GW] <= seq_sec + 1'b1;
            end
          end else begin
            seq_slot_s0[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] <= seq_slot + 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_valid_s1[eng_idx] <= 1'b0;
        end else if (seq_advance) begin
          seq_valid_s1[eng_idx] <= seq_issue[eng_idx];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seq_sec_s1[eng_idx*BQ_GW+:BQ_GW]          <= SEQ_SEC_FIRST;
          seq_slot_s1[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] <= BQ_SLOT_B2;
          seq_last_s1[eng_idx]                      <= 1'b0;
        end else if (seq_issue[eng_idx]) begin
          seq_sec_s1[eng_idx*BQ_GW+:BQ_GW]          <= seq_sec;
          seq_slot_s1[eng_idx*BQ_SLOT_W+:BQ_SLOT_W] <= seq_slot;
          seq_last_s1[eng_idx]                      <= seq_frame_end;
        end
      end

      // The issued slot belongs to the cascade's last section: every slot of it, not only b0.
      // Looked up, like the coefficient, from the registered slot in the active bank, so a slot
      // issued on the swap edge is judged by the set it runs with.
      assign seq_final_s1[eng_idx] = bank_eng_final[eng_idx] &&
          (seq_sec_s1[eng_idx*BQ_GW+:BQ_GW] == seq_last_sec);
    end
  endgenerate

endmodule
