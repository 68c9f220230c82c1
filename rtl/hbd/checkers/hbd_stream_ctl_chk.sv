// Checker of hbd_stream_ctl: input buffer, the phase split and both write pointers, the pass
// sequence, the two read addresses per lane, the centre read slot, the lane and centre load
// enables stage by stage, the output token, advance and swap_ok. The reference pipeline below
// moves on advance exactly like the stages it checks.
`default_nettype none  // a misspelt bind connection must not become an implicit net
module hbd_stream_ctl_chk #(
    parameter int NT     = 23,
    parameter int BIN    = 16,
    parameter int BCOEFF = 18,
    parameter int BACC   = 40,
    parameter int BOUT   = 16,
    parameter int L      = 3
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
    ctl_even_wr_en,
    ctl_even_wr_addr,
    ctl_odd_wr_en,
    ctl_odd_ptr,
    ctl_wr_data,
    ctl_rd_addr_a_s1,
    ctl_rd_addr_b_s1,
    ctl_phase,
    ctl_next_pass_s0,
    ctl_valid_s1,
    ctl_pass_idx_s1,
    ctl_fetch_en_s1,
    ctl_mult_en_s2,
    ctl_acc_en_s3,
    ctl_acc_first_s3,
    ctl_centre_en_s1,
    ctl_centre_en_s2,
    ctl_centre_en_s3,
    ctl_sum_valid_s4,
    ctl_sum_qout_s4
);

  `include "hbd_params.vh"

  input logic clk;
  input logic rst_n;
  input logic s_axis_tvalid;
  input logic s_axis_tready;
  input logic [HBD_SW-1:0] s_axis_tdata;
  input logic outbuf_ready;
  input logic fa_res_valid;
  input logic [HBD_QW-1:0] bank_qout;
  input logic ctl_advance;
  input logic ctl_swap_ok;
  input logic ctl_even_wr_en;
  input logic [HBD_EW-1:0] ctl_even_wr_addr;
  input logic ctl_odd_wr_en;
  input logic [HBD_OW-1:0] ctl_odd_ptr;
  input logic [BIN-1:0] ctl_wr_data;
  input logic [L*HBD_EW-1:0] ctl_rd_addr_a_s1;
  input logic [L*HBD_EW-1:0] ctl_rd_addr_b_s1;
  input logic ctl_phase;
  input logic [HBD_PW-1:0] ctl_next_pass_s0;
  input logic ctl_valid_s1;
  input logic [HBD_PW-1:0] ctl_pass_idx_s1;
  input logic [L-1:0] ctl_fetch_en_s1;
  input logic [L-1:0] ctl_mult_en_s2;
  input logic [L-1:0] ctl_acc_en_s3;
  input logic ctl_acc_first_s3;
  input logic ctl_centre_en_s1;
  input logic ctl_centre_en_s2;
  input logic ctl_centre_en_s3;
  input logic ctl_sum_valid_s4;
  input logic [HBD_QW-1:0] ctl_sum_qout_s4;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam int EVEN_N = 2 * HBD_KC;
  localparam logic [HBD_PW-1:0] PASS_FIRST = '0;
  localparam logic [HBD_PW-1:0] PASS_LAST = HBD_PW'(HBD_P - 1);
  localparam logic [HBD_PW-1:0] PASS_SECOND = (HBD_P > 1) ? HBD_PW'(1) : '0;
  localparam logic [HBD_EW-1:0] EVEN_LAST = HBD_EW'(EVEN_N - 1);
  localparam logic [HBD_OW-1:0] ODD_LAST = HBD_OW'(HBD_KC - 1);
  localparam logic [L-1:0] MASK_ALL = '1;
  localparam logic [L-1:0] MASK_LAST = L'((1 << HBD_R) - 1);
  localparam logic [1:0] INBUF_DEPTH = 2'd2;

  // ---------------------------------------------------------------------------
  // Protocol rules of the sample input.
  // ---------------------------------------------------------------------------
  dsp_axis_chk #(
      .DATA_W(HBD_SW)
  ) u_s_axis_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_axis_tvalid),
      .ready(s_axis_tready),
      .data (s_axis_tdata)
  );

  // ---------------------------------------------------------------------------
  // Reference input buffer (two entries, oldest in slot 0), phase, both write pointers,
  // and, per issued output, its even slot and its index modulo K.
  // ---------------------------------------------------------------------------
  wire in_push = s_axis_tvalid && s_axis_tready;
  wire in_pop = ctl_even_wr_en || ctl_odd_wr_en;

  logic [1:0] chk_in_count;
  logic [BIN-1:0] chk_in_entry0;
  logic [BIN-1:0] chk_in_entry1;
  logic chk_phase;
  logic [HBD_EW-1:0] chk_even_ptr;
  logic [HBD_OW-1:0] chk_odd_ptr;
  logic [HBD_OW-1:0] chk_out_mod;  // outputs admitted so far, modulo K
  logic [HBD_EW-1:0] chk_slot_s1;  // even slot of the output in the issue stage
  logic [HBD_OW-1:0] chk_out_mod_s1;  // its index modulo K

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_count <= 2'd0;
      chk_phase    <= 1'b0;
      chk_even_ptr <= '0;
      chk_odd_ptr  <= '0;
      chk_out_mod  <= '0;
    end else begin
      chk_in_count <= chk_in_count + {1'b0, in_push} - {1'b0, in_pop};
      if (in_pop) begin
        chk_phase <= !chk_phase;
      end
      if (ctl_even_wr_en) begin
        chk_even_ptr <= (chk_even_ptr == EVEN_LAST) ? '0 : chk_even_ptr + 1'b1;
        chk_out_mod  <= (chk_out_mod == ODD_LAST) ? '0 : chk_out_mod + 1'b1;
      end
      if (ctl_odd_wr_en) begin
        chk_odd_ptr <= (chk_odd_ptr == ODD_LAST) ? '0 : chk_odd_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_pop) begin
      chk_in_entry0 <= chk_in_entry1;
    end
    if (ctl_even_wr_en) begin
      chk_slot_s1    <= chk_even_ptr;
      chk_out_mod_s1 <= chk_out_mod;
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
  wire [HBD_PW-1:0] next_pass_step = (ctl_next_pass_s0 == PASS_LAST) ? PASS_FIRST :
      ctl_next_pass_s0 + 1'b1;
  wire at_boundary = ctl_next_pass_s0 == PASS_FIRST;

  a_advance :
  assert property (ctl_advance == !(fa_res_valid && !outbuf_ready))
  else $error("hbd_stream_ctl: advance is not !(result held && output buffer full)");

  a_swap_ok :
  assert property (ctl_swap_ok == (ctl_advance && at_boundary))
  else $error("hbd_stream_ctl: swap_ok is not advance at next pass 0");

  // Between outputs: a pass still waiting for its fetch at a swap point is the last of its
  // output, so no output has fetched some passes before the swap and some after it.
  a_swap_between_outputs :
  assert property (ctl_swap_ok && ctl_valid_s1 |-> ctl_pass_idx_s1 == PASS_LAST)
  else $error("hbd_stream_ctl: swap_ok while an output still has passes to issue");

  a_next_pass_range :
  assert property (int'(ctl_next_pass_s0) < HBD_P)
  else $error("hbd_stream_ctl: next pass index not below P");

  a_pass_idx_range :
  assert property (int'(ctl_pass_idx_s1) < HBD_P)
  else $error("hbd_stream_ctl: issued pass index not below P");

  a_issue_next :
  assert property (ctl_advance && !at_boundary |=> ctl_valid_s1 && ctl_pass_idx_s1 == $past(
      ctl_next_pass_s0
  ) && ctl_next_pass_s0 == $past(
      next_pass_step
  ))
  else $error("hbd_stream_ctl: a started output did not issue its next pass");

  a_issue_first :
  assert property (ctl_advance && at_boundary && ctl_even_wr_en |=> ctl_valid_s1 &&
          ctl_pass_idx_s1 == PASS_FIRST && ctl_next_pass_s0 == PASS_SECOND)
  else $error("hbd_stream_ctl: an even admission did not issue pass 0");

  a_issue_idle :
  assert property (ctl_advance && at_boundary && !ctl_even_wr_en |=> !ctl_valid_s1 && ctl_next_pass_s0 == PASS_FIRST)
  else $error("hbd_stream_ctl: a pass issued without an admitted even sample");

  // Pass index and read addresses load only on an issued pass.
  a_idle_holds :
  assert property (ctl_advance && at_boundary && !ctl_even_wr_en |=> $stable(
      ctl_pass_idx_s1
  ) && $stable(
      ctl_rd_addr_a_s1
  ) && $stable(
      ctl_rd_addr_b_s1
  ))
  else $error("hbd_stream_ctl: pass index or read addresses changed without an issued pass");

  a_stall_holds :
  assert property (!ctl_advance |=> $stable(
      ctl_next_pass_s0
  ) && $stable(
      ctl_valid_s1
  ) && $stable(
      ctl_pass_idx_s1
  ) && $stable(
      ctl_rd_addr_a_s1
  ) && $stable(
      ctl_rd_addr_b_s1
  ) && $stable(
      ctl_phase
  ) && $stable(
      ctl_even_wr_addr
  ) && $stable(
      ctl_odd_ptr
  ) && $stable(
      ctl_sum_valid_s4
  ) && $stable(
      ctl_sum_qout_s4
  ))
  else $error("hbd_stream_ctl: a stage, the phase or a pointer moved while advance was low");

  // ---------------------------------------------------------------------------
  // Input buffer, phase and admission.
  // ---------------------------------------------------------------------------
  a_in_count_range :
  assert property (chk_in_count <= INBUF_DEPTH)
  else $error("hbd_stream_ctl: more than two samples in the input buffer");

  // s_axis_tready comes from a flop that is low in reset and rises on the edge after the
  // release; from then on it is high exactly while the input buffer has a free entry.
  a_tready :
  assert property (!$fell(chk_in_reset) |-> s_axis_tready == (chk_in_count < INBUF_DEPTH))
  else $error("hbd_stream_ctl: s_axis_tready is not 'input buffer has a free entry'");

  a_phase :
  assert property (ctl_phase == chk_phase)
  else $error("hbd_stream_ctl: phase is not 0 after reset, toggled by every admission only");

  a_even_admit_rule :
  assert property (ctl_even_wr_en |-> ctl_advance && !ctl_phase && at_boundary && chk_in_count != 2'd0)
  else $error("hbd_stream_ctl: even admission outside advance, phase 0, next pass 0, a sample");

  a_odd_admit_rule :
  assert property (ctl_odd_wr_en |-> ctl_advance && ctl_phase && chk_in_count != 2'd0)
  else $error("hbd_stream_ctl: odd admission outside advance, phase 1, a sample waiting");

  a_admit_no_idle :
  assert property (ctl_advance && chk_in_count != 2'd0 && (ctl_phase || at_boundary) |-> in_pop)
  else $error("hbd_stream_ctl: a waiting sample was not admitted when its phase allowed it");

  a_admit_data :
  assert property (in_pop |-> ctl_wr_data == chk_in_entry0)
  else $error("hbd_stream_ctl: admitted sample is not the oldest buffered one");

  a_even_wr_addr :
  assert property (ctl_even_wr_en |-> ctl_even_wr_addr == chk_even_ptr)
  else $error("hbd_stream_ctl: even write address is not the pointer (0 after reset, +1 mod 2K)");

  a_even_addr_range :
  assert property (int'(ctl_even_wr_addr) < EVEN_N)
  else $error("hbd_stream_ctl: even write address not below 2K");

  a_odd_ptr :
  assert property (ctl_odd_ptr == chk_odd_ptr)
  else $error("hbd_stream_ctl: odd pointer is not 0 after reset, +1 mod K per odd admission");

  a_odd_ptr_range :
  assert property (int'(ctl_odd_ptr) < HBD_K)
  else $error("hbd_stream_ctl: odd pointer not below K");

  // The centre sample of output m is slot m mod K, read on the fetch of pass 0.
  a_centre_slot :
  assert property (ctl_centre_en_s1 |-> ctl_odd_ptr == chk_out_mod_s1)
  else $error("hbd_stream_ctl: odd pointer at the pass-0 fetch of output m is not m mod K");

  // ---------------------------------------------------------------------------
  // Read addresses: lane j of pass p serves k = p*L + j and reads slots (w - k) and
  // (w + 1 + k) modulo 2K.
  // ---------------------------------------------------------------------------
  function automatic logic [HBD_EW-1:0] even_slot(input logic [HBD_EW-1:0] slot, input int offset);
    int place;
    place = (int'(slot) + offset) % EVEN_N;
    if (place < 0) begin
      place += EVEN_N;
    end
    return HBD_EW'(place);
  endfunction

  // Expected slots and use of every lane, at module level: Verilator samples nets declared
  // inside generate blocks wrongly in concurrent assertions.
  logic [L*HBD_EW-1:0] chk_rd_a;
  logic [L*HBD_EW-1:0] chk_rd_b;
  logic [L-1:0] chk_lane_used;

  always_comb begin
    for (int lane = 0; lane < L; lane++) begin
      int tap;
      tap = int'(ctl_pass_idx_s1) * L + lane;
      chk_rd_a[lane*HBD_EW+:HBD_EW] = even_slot(chk_slot_s1, -tap);
      chk_rd_b[lane*HBD_EW+:HBD_EW] = even_slot(chk_slot_s1, 1 + tap);
      chk_lane_used[lane] = tap < HBD_K;
    end
  end

  genvar lane_idx;
  generate
    for (lane_idx = 0; lane_idx < L; lane_idx++) begin : g_lane
      a_rd_addr_a :
      assert property (ctl_valid_s1 && chk_lane_used[lane_idx] |->
              ctl_rd_addr_a_s1[lane_idx*HBD_EW+:HBD_EW] == chk_rd_a[lane_idx*HBD_EW+:HBD_EW])
      else $error("hbd_stream_ctl: lane %0d port a address is not (w - k) mod 2K", lane_idx);

      a_rd_addr_b :
      assert property (ctl_valid_s1 && chk_lane_used[lane_idx] |->
              ctl_rd_addr_b_s1[lane_idx*HBD_EW+:HBD_EW] == chk_rd_b[lane_idx*HBD_EW+:HBD_EW])
      else $error("hbd_stream_ctl: lane %0d port b address is not (w + 1 + k) mod 2K", lane_idx);

      a_rd_addr_range :
      assert property (int'(ctl_rd_addr_a_s1[lane_idx*HBD_EW+:HBD_EW]) < EVEN_N &&
                       int'(ctl_rd_addr_b_s1[lane_idx*HBD_EW+:HBD_EW]) < EVEN_N)
      else $error("hbd_stream_ctl: lane %0d read address not below 2K", lane_idx);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lane and centre enables: the fetch mask from the issued pass, then the same mask one
  // and two advancing edges later for multiply and accumulate; the centre with pass 0;
  // all of them gated by advance.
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
  logic [HBD_QW-1:0] chk_qout_s2;
  logic [HBD_QW-1:0] chk_qout_s3;
  logic [HBD_QW-1:0] chk_qout_s4;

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
  else $error("hbd_stream_ctl: fetch enables are not advance & valid & lane mask (R lanes last)");

  a_mult_en :
  assert property (ctl_mult_en_s2 == (ctl_advance ? chk_mask_s2 : '0))
  else $error("hbd_stream_ctl: multiply enables are not the fetched mask gated by advance");

  a_acc_en :
  assert property (ctl_acc_en_s3 == (ctl_advance ? chk_mask_s3 : '0))
  else $error("hbd_stream_ctl: accumulate enables are not the multiplied mask gated by advance");

  a_acc_first :
  assert property (ctl_acc_en_s3 != '0 |-> ctl_acc_first_s3 == chk_first_s3)
  else $error("hbd_stream_ctl: acc_first is not 'pass 0 in the accumulate stage'");

  a_centre_en_s1 :
  assert property (ctl_centre_en_s1 == fetch_first)
  else $error("hbd_stream_ctl: centre fetch enable is not advance & the fetch of pass 0");

  a_centre_en_s2 :
  assert property (ctl_centre_en_s2 == (ctl_advance && chk_first_s2))
  else $error("hbd_stream_ctl: centre multiply-stage enable is not advance & pass 0 in stage 2");

  a_centre_en_s3 :
  assert property (ctl_centre_en_s3 == (ctl_advance && chk_first_s3))
  else $error("hbd_stream_ctl: centre accumulate-stage enable is not advance & pass 0 in stage 3");

  a_enables_need_advance :
  assert property ((ctl_fetch_en_s1 != '0 || ctl_mult_en_s2 != '0 || ctl_acc_en_s3 != '0 ||
                    ctl_centre_en_s1 || ctl_centre_en_s2 || ctl_centre_en_s3) |-> ctl_advance)
  else $error("hbd_stream_ctl: a lane or centre enable without advance");

  a_sum_valid :
  assert property (ctl_sum_valid_s4 == chk_sum_valid_s4)
  else $error("hbd_stream_ctl: sum_valid is not 'last pass accumulated'");

  a_sum_qout :
  assert property (ctl_sum_valid_s4 |-> ctl_sum_qout_s4 == chk_qout_s4)
  else $error("hbd_stream_ctl: output token Qout is not the active Qout at its last fetch");

  a_idle_at_release :
  assert property ($fell(
      chk_in_reset
  ) |-> !s_axis_tready && !ctl_valid_s1 && at_boundary && !ctl_phase && !ctl_sum_valid_s4)
  else $error("hbd_stream_ctl: pipeline not empty or phase not even when reset releases");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  genvar pass_cov;
  generate
    for (pass_cov = 0; pass_cov < HBD_P; pass_cov++) begin : g_pass_cov
      c_stall_at_pass :
      cover property (!ctl_advance && ctl_valid_s1 && ctl_pass_idx_s1 == HBD_PW'(pass_cov));
    end
  endgenerate

  c_stall_phase_odd :
  cover property (!ctl_advance && ctl_phase);

  c_stall_phase_even :
  cover property (!ctl_advance && !ctl_phase);

  c_gap_phase_odd :
  cover property (ctl_advance && ctl_phase && chk_in_count == 2'd0);

  c_odd_mid_output :
  cover property (ctl_odd_wr_en && !at_boundary);

  c_even_waits :
  cover property (ctl_advance && !ctl_phase && !at_boundary && chk_in_count != 2'd0);

  c_back_to_back :
  cover property (fetch_last ##1 (ctl_valid_s1 && ctl_pass_idx_s1 == PASS_FIRST));

  c_in_full :
  cover property (chk_in_count == INBUF_DEPTH);

  c_even_ptr_wrap :
  cover property (ctl_even_wr_en && chk_even_ptr == EVEN_LAST);

  c_odd_ptr_wrap :
  cover property (ctl_odd_wr_en && chk_odd_ptr == ODD_LAST);

endmodule

bind hbd_stream_ctl hbd_stream_ctl_chk #(
    .NT    (NT),
    .BIN   (BIN),
    .BCOEFF(BCOEFF),
    .BACC  (BACC),
    .BOUT  (BOUT),
    .L     (L)
) u_hbd_stream_ctl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .outbuf_ready    (outbuf_ready),
    .fa_res_valid    (fa_res_valid),
    .bank_qout       (bank_qout),
    .ctl_advance     (ctl_advance),
    .ctl_swap_ok     (ctl_swap_ok),
    .ctl_even_wr_en  (ctl_even_wr_en),
    .ctl_even_wr_addr(ctl_even_wr_addr),
    .ctl_odd_wr_en   (ctl_odd_wr_en),
    .ctl_odd_ptr     (ctl_odd_ptr),
    .ctl_wr_data     (ctl_wr_data),
    .ctl_rd_addr_a_s1(ctl_rd_addr_a_s1),
    .ctl_rd_addr_b_s1(ctl_rd_addr_b_s1),
    .ctl_phase       (ctl_phase),
    .ctl_next_pass_s0(ctl_next_pass_s0),
    .ctl_valid_s1    (ctl_valid_s1),
    .ctl_pass_idx_s1 (ctl_pass_idx_s1),
    .ctl_fetch_en_s1 (ctl_fetch_en_s1),
    .ctl_mult_en_s2  (ctl_mult_en_s2),
    .ctl_acc_en_s3   (ctl_acc_en_s3),
    .ctl_acc_first_s3(ctl_acc_first_s3),
    .ctl_centre_en_s1(ctl_centre_en_s1),
    .ctl_centre_en_s2(ctl_centre_en_s2),
    .ctl_centre_en_s3(ctl_centre_en_s3),
    .ctl_sum_valid_s4(ctl_sum_valid_s4),
    .ctl_sum_qout_s4 (ctl_sum_qout_s4)
);

`default_nettype wire
