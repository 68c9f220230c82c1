// Checker of fir_stream_ctl: input buffer, admission and write pointer, the pass sequence,
// read addresses, the lane load enables stage by stage, the output token, advance and swap_ok.
// The reference pipeline below moves on advance exactly like the stages it checks.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module fir_stream_ctl_chk #(
    parameter int N      = 32,
    parameter int BIN    = 8,
    parameter int BCOEFF = 12,
    parameter int BACC   = 24,
    parameter int BOUT   = 12,
    parameter int L      = 4
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    outbuf_ready,
    fa_res_valid,
    bank_qout,
    ctl_advance,
    ctl_swap_ok,
    ctl_buf_wr_en,
    ctl_buf_wr_addr,
    ctl_buf_wr_data,
    ctl_buf_rd_addr_s1,
    ctl_next_pass_s0,
    ctl_valid_s1,
    ctl_pass_idx_s1,
    ctl_fetch_en_s1,
    ctl_mult_en_s2,
    ctl_acc_en_s3,
    ctl_acc_first_s3,
    ctl_sum_valid_s4,
    ctl_sum_qout_s4
);

  `include "fir_params.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [FIR_SW-1:0] s_axis_tdata;
  input logic outbuf_ready;
  input logic fa_res_valid;
  input logic [FIR_QW-1:0] bank_qout;
  input logic ctl_advance;
  input logic ctl_swap_ok;
  input logic ctl_buf_wr_en;
  input logic [FIR_AW-1:0] ctl_buf_wr_addr;
  input logic [BIN-1:0] ctl_buf_wr_data;
  input logic [L*FIR_AW-1:0] ctl_buf_rd_addr_s1;
  input logic [FIR_PW-1:0] ctl_next_pass_s0;
  input logic ctl_valid_s1;
  input logic [FIR_PW-1:0] ctl_pass_idx_s1;
  input logic [L-1:0] ctl_fetch_en_s1;
  input logic [L-1:0] ctl_mult_en_s2;
  input logic [L-1:0] ctl_acc_en_s3;
  input logic ctl_acc_first_s3;
  input logic ctl_sum_valid_s4;
  input logic [FIR_QW-1:0] ctl_sum_qout_s4;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [FIR_PW-1:0] PASS_FIRST = '0;
  localparam logic [FIR_PW-1:0] PASS_LAST = FIR_PW'(FIR_P - 1);
  localparam logic [FIR_PW-1:0] PASS_SECOND = (FIR_P > 1) ? FIR_PW'(1) : '0;
  localparam logic [FIR_AW-1:0] ADDR_LAST = FIR_AW'(N - 1);
  localparam logic [L-1:0] MASK_ALL = '1;
  localparam logic [L-1:0] MASK_LAST = L'((1 << FIR_R) - 1);
  localparam logic [1:0] INBUF_DEPTH = 2'd2;

  // ---------------------------------------------------------------------------
  // Protocol rules of the sample input.
  // ---------------------------------------------------------------------------
  dsp_axis_chk #(
      .DATA_W(FIR_SW)
  ) u_s_axis_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axis_tvalid),
      .ready(s_axis_tready),
      .data (s_axis_tdata)
  );

  // ---------------------------------------------------------------------------
  // Reference input buffer (two entries, oldest in slot 0) and write pointer.
  // ---------------------------------------------------------------------------
  wire in_push = s_axis_tvalid && s_axis_tready;
  wire in_pop = ctl_buf_wr_en;

  logic [1:0] chk_in_count;
  logic [BIN-1:0] chk_in_entry0;
  logic [BIN-1:0] chk_in_entry1;
  logic [FIR_AW-1:0] chk_wptr;
  logic [FIR_AW-1:0] chk_slot_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_count <= 2'd0;
      chk_wptr     <= '0;
    end else begin
      chk_in_count <= chk_in_count + {1'b0, in_push} - {1'b0, in_pop};
      if (in_pop) begin
        chk_wptr <= (chk_wptr == ADDR_LAST) ? '0 : chk_wptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_pop) begin
      chk_in_entry0 <= chk_in_entry1;
      chk_slot_s1   <= chk_wptr;
    end
    if (in_push) begin
      if (chk_in_count == 2'd0 || (chk_in_count == 2'd1 && in_pop)) begin
        chk_in_entry0 <= s_axis_tdata[BIN-1:0];
      end else begin
        chk_in_entry1 <= s_axis_tdata[BIN-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Advance, swap point and the pass sequence.
  // ---------------------------------------------------------------------------
  wire [FIR_PW-1:0] next_pass_step = (ctl_next_pass_s0 == PASS_LAST) ? PASS_FIRST :
      ctl_next_pass_s0 + 1'b1;
  wire at_boundary = ctl_next_pass_s0 == PASS_FIRST;

  a_advance :
  assert property (ctl_advance == !(fa_res_valid && !outbuf_ready))
  else $error("fir_stream_ctl: advance is not !(result held && output buffer full)");

  a_swap_ok :
  assert property (ctl_swap_ok == (ctl_advance && at_boundary))
  else $error("fir_stream_ctl: swap_ok is not advance at next pass 0");

  a_next_pass_range :
  assert property (int'(ctl_next_pass_s0) < FIR_P)
  else $error("fir_stream_ctl: next pass index not below P");

  a_pass_idx_range :
  assert property (int'(ctl_pass_idx_s1) < FIR_P)
  else $error("fir_stream_ctl: issued pass index not below P");

  a_issue_next :
  assert property (ctl_advance && !at_boundary |=> ctl_valid_s1 && ctl_pass_idx_s1 == $past(
      ctl_next_pass_s0
  ) && ctl_next_pass_s0 == $past(
      next_pass_step
  ))
  else $error("fir_stream_ctl: a started output did not issue its next pass");

  a_issue_first :
  assert property (ctl_advance && at_boundary && ctl_buf_wr_en |=> ctl_valid_s1 &&
          ctl_pass_idx_s1 == PASS_FIRST && ctl_next_pass_s0 == PASS_SECOND)
  else $error("fir_stream_ctl: admission did not issue pass 0");

  a_issue_idle :
  assert property (ctl_advance && at_boundary && !ctl_buf_wr_en |=> !ctl_valid_s1 && ctl_next_pass_s0 == PASS_FIRST)
  else $error("fir_stream_ctl: a pass issued without an admitted sample");

  // Pass counter, pass index and read addresses load only on an issued pass.
  a_idle_holds :
  assert property (ctl_advance && at_boundary && !ctl_buf_wr_en |=> $stable(
      ctl_pass_idx_s1
  ) && $stable(
      ctl_buf_rd_addr_s1
  ))
  else $error("fir_stream_ctl: pass index or read addresses changed without an issued pass");

  a_stall_holds :
  assert property (!ctl_advance |=> $stable(
      ctl_next_pass_s0
  ) && $stable(
      ctl_valid_s1
  ) && $stable(
      ctl_pass_idx_s1
  ) && $stable(
      ctl_buf_rd_addr_s1
  ) && $stable(
      ctl_sum_valid_s4
  ) && $stable(
      ctl_sum_qout_s4
  ))
  else $error("fir_stream_ctl: a stage moved while advance was low");

  // ---------------------------------------------------------------------------
  // Input buffer and admission.
  // ---------------------------------------------------------------------------
  a_in_count_range :
  assert property (chk_in_count <= INBUF_DEPTH)
  else $error("fir_stream_ctl: more than two samples in the input buffer");

  // s_axis_tready comes from a flop that is low in reset and rises on the edge after the
  // release; from then on it is high exactly while the input buffer has a free entry.
  a_tready :
  assert property (!$fell(chk_in_reset) |-> s_axis_tready == (chk_in_count < INBUF_DEPTH))
  else $error("fir_stream_ctl: s_axis_tready is not 'input buffer has a free entry'");

  a_tready_not_full :
  assert property (s_axis_tready |-> chk_in_count < INBUF_DEPTH)
  else $error("fir_stream_ctl: s_axis_tready high with a full input buffer");

  a_admit_needs_sample :
  assert property (ctl_buf_wr_en |-> chk_in_count != 2'd0)
  else $error("fir_stream_ctl: sample-buffer write with an empty input buffer");

  a_admit_at_boundary :
  assert property (ctl_buf_wr_en |-> ctl_advance && at_boundary)
  else $error("fir_stream_ctl: sample-buffer write outside advance at next pass 0");

  a_admit_no_idle :
  assert property (ctl_advance && at_boundary && chk_in_count != 2'd0 |-> ctl_buf_wr_en)
  else $error("fir_stream_ctl: a waiting sample was not admitted at the output boundary");

  a_admit_data :
  assert property (ctl_buf_wr_en |-> ctl_buf_wr_data == chk_in_entry0)
  else $error("fir_stream_ctl: admitted sample is not the oldest buffered one");

  a_wr_addr :
  assert property (ctl_buf_wr_en |-> ctl_buf_wr_addr == chk_wptr)
  else $error("fir_stream_ctl: write address is not the write pointer (0 after reset, +1 mod N)");

  a_wr_addr_range :
  assert property (int'(ctl_buf_wr_addr) < N)
  else $error("fir_stream_ctl: write address not below N");

  // ---------------------------------------------------------------------------
  // Read addresses: lane j of pass p reads slot (w - p*L - j) mod N.
  // ---------------------------------------------------------------------------
  function automatic logic [FIR_AW-1:0] lane_slot(
      input logic [FIR_AW-1:0] slot, input logic [FIR_PW-1:0] pass_idx, input int lane);
    int back;
    back = (int'(slot) - int'(pass_idx) * L - lane) % N;
    if (back < 0) begin
      back += N;
    end
    return FIR_AW'(back);
  endfunction

  // Expected read slot and use of every lane, at module level: Verilator samples nets
  // declared inside generate blocks wrongly in concurrent assertions.
  logic [L*FIR_AW-1:0] chk_rd_slot;
  logic [L-1:0] chk_lane_used;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      chk_rd_slot[lane*FIR_AW+:FIR_AW] = lane_slot(chk_slot_s1, ctl_pass_idx_s1, lane);
      chk_lane_used[lane] = int'(ctl_pass_idx_s1) * L + lane < N;
    end
  end

  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx++) begin : g_lane
      a_rd_addr :
      assert property (ctl_valid_s1 && chk_lane_used[lane_idx] |->
              ctl_buf_rd_addr_s1[lane_idx*FIR_AW+:FIR_AW] == chk_rd_slot[lane_idx*FIR_AW+:FIR_AW])
      else $error("fir_stream_ctl: lane %0d read address is not (w - p*L - j) mod N", lane_idx);

      a_rd_addr_range :
      assert property (int'(ctl_buf_rd_addr_s1[lane_idx*FIR_AW+:FIR_AW]) < N)
      else $error("fir_stream_ctl: lane %0d read address not below N", lane_idx);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lane enables: the fetch mask from the issued pass, then the same mask one and two
  // advancing edges later for multiply and accumulate; all of them gated by advance.
  // ---------------------------------------------------------------------------
  wire [L-1:0] fetch_mask = !ctl_valid_s1 ? '0 :
      (ctl_pass_idx_s1 == PASS_LAST) ? MASK_LAST : MASK_ALL;
  wire fetch = ctl_advance && ctl_valid_s1;
  wire fetch_first = fetch && ctl_pass_idx_s1 == PASS_FIRST;
  wire fetch_last = fetch && ctl_pass_idx_s1 == PASS_LAST;

  logic [L-1:0] chk_mask_s2;
  logic [L-1:0] chk_mask_s3;
  logic chk_first_s2;
  logic chk_first_s3;
  logic chk_last_s2;
  logic chk_last_s3;
  logic chk_sum_valid_s4;
  logic [FIR_QW-1:0] chk_qout_s2;
  logic [FIR_QW-1:0] chk_qout_s3;
  logic [FIR_QW-1:0] chk_qout_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_mask_s2      <= '0;
      chk_mask_s3      <= '0;
      chk_first_s2     <= 1'b0;
      chk_first_s3     <= 1'b0;
      chk_last_s2      <= 1'b0;
      chk_last_s3      <= 1'b0;
      chk_sum_valid_s4 <= 1'b0;
    end else if (ctl_advance) begin
      chk_mask_s2      <= fetch_mask;
      chk_mask_s3      <= chk_mask_s2;
      chk_first_s2     <= fetch_first;
      chk_first_s3     <= chk_first_s2;
      chk_last_s2      <= fetch_last;
      chk_last_s3      <= chk_last_s2;
      chk_sum_valid_s4 <= chk_last_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_advance) begin
      chk_qout_s2 <= bank_qout;
      chk_qout_s3 <= chk_qout_s2;
      if (chk_last_s3) begin
        chk_qout_s4 <= chk_qout_s3;
      end
    end
  end

  a_fetch_en :
  assert property (ctl_fetch_en_s1 == (ctl_advance ? fetch_mask : '0))
  else $error("fir_stream_ctl: fetch enables are not advance & valid & lane mask (R lanes last)");

  a_mult_en :
  assert property (ctl_mult_en_s2 == (ctl_advance ? chk_mask_s2 : '0))
  else $error("fir_stream_ctl: multiply enables are not the fetched mask gated by advance");

  a_acc_en :
  assert property (ctl_acc_en_s3 == (ctl_advance ? chk_mask_s3 : '0))
  else $error("fir_stream_ctl: accumulate enables are not the multiplied mask gated by advance");

  a_enables_need_advance :
  assert property ((ctl_fetch_en_s1 != '0 || ctl_mult_en_s2 != '0 || ctl_acc_en_s3 != '0) |-> ctl_advance)
  else $error("fir_stream_ctl: a lane enable without advance");

  a_acc_first :
  assert property (ctl_acc_en_s3 != '0 |-> ctl_acc_first_s3 == chk_first_s3)
  else $error("fir_stream_ctl: acc_first is not 'pass 0 in the accumulate stage'");

  a_sum_valid :
  assert property (ctl_sum_valid_s4 == chk_sum_valid_s4)
  else $error("fir_stream_ctl: sum_valid is not 'last pass accumulated'");

  a_sum_qout :
  assert property (ctl_sum_valid_s4 |-> ctl_sum_qout_s4 == chk_qout_s4)
  else $error("fir_stream_ctl: output token Qout is not the active Qout at its last fetch");

  a_idle_at_release :
  assert property ($fell(
      chk_in_reset
  ) |-> !s_axis_tready && !ctl_valid_s1 && at_boundary && !ctl_sum_valid_s4)
  else $error("fir_stream_ctl: pipeline not empty when reset releases");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  genvar pass_cov;
  generate
    for (pass_cov = 0; pass_cov < FIR_P; pass_cov++) begin : g_pass_cov
      c_stall_at_pass :
      cover property (!ctl_advance && ctl_valid_s1 && ctl_pass_idx_s1 == FIR_PW'(pass_cov));
    end
  endgenerate

  c_back_to_back :
  cover property (fetch_last ##1 (ctl_valid_s1 && ctl_pass_idx_s1 == PASS_FIRST));

  c_in_full :
  cover property (chk_in_count == INBUF_DEPTH);

  c_wptr_wrap :
  cover property (ctl_buf_wr_en && chk_wptr == ADDR_LAST);

endmodule

bind fir_stream_ctl fir_stream_ctl_chk #(
    .N     (N),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_fir_stream_ctl_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_tvalid     (s_axis_tvalid),
    .s_axis_tready     (s_axis_tready),
    .s_axis_tdata      (s_axis_tdata),
    .outbuf_ready      (outbuf_ready),
    .fa_res_valid      (fa_res_valid),
    .bank_qout         (bank_qout),
    .ctl_advance       (ctl_advance),
    .ctl_swap_ok       (ctl_swap_ok),
    .ctl_buf_wr_en     (ctl_buf_wr_en),
    .ctl_buf_wr_addr   (ctl_buf_wr_addr),
    .ctl_buf_wr_data   (ctl_buf_wr_data),
    .ctl_buf_rd_addr_s1(ctl_buf_rd_addr_s1),
    .ctl_next_pass_s0  (ctl_next_pass_s0),
    .ctl_valid_s1      (ctl_valid_s1),
    .ctl_pass_idx_s1   (ctl_pass_idx_s1),
    .ctl_fetch_en_s1   (ctl_fetch_en_s1),
    .ctl_mult_en_s2    (ctl_mult_en_s2),
    .ctl_acc_en_s3     (ctl_acc_en_s3),
    .ctl_acc_first_s3  (ctl_acc_first_s3),
    .ctl_sum_valid_s4  (ctl_sum_valid_s4),
    .ctl_sum_qout_s4   (ctl_sum_qout_s4)
);

`default_nettype wire
