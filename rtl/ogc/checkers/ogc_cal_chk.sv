// Checker of ogc_cal: the state is legal and moves as specified, counts never pass 2^CAL_LOG2
// and step only with a taken sample, samples are taken exactly while summing a channel that
// still counts, the posting comes exactly when every count is complete, the accumulators load
// only with a counted sample, and the posted result of every channel is the exact mean of the
// samples it counted (a plain sum kept here, then an arithmetic shift).
`default_nettype none  // a misspelt bind connection must not become an implicit net
module ogc_cal_chk #(
    parameter int NCH   = 4,
    parameter int BIN   = 16,
    parameter int BGAIN = 18,
    parameter int BOUT  = 16
) (
    clk,
    rst_n,
    regs_cal_start,
    regs_cal_log2,
    frm_swap_ok,
    frm_admit,
    frm_chan,
    inbuf_x,
    cal_busy,
    cal_done_set,
    cal_result,
    cal_state,
    cal_target,
    cal_shift,
    cal_count,
    cal_take,
    cal_valid_s1,
    cal_acc_s2
);

  `include "ogc_params.vh"

  input logic clk;
  input logic rst_n;
  input logic regs_cal_start;
  input logic [OGC_CAL_LOG2_W-1:0] regs_cal_log2;
  input logic frm_swap_ok;
  input logic frm_admit;
  input logic [OGC_CHW-1:0] frm_chan;
  input logic [BIN-1:0] inbuf_x;
  input logic cal_busy;
  input logic cal_done_set;
  input logic [NCH*BIN-1:0] cal_result;
  input logic [1:0] cal_state;
  input logic [OGC_CAL_CNT_W-1:0] cal_target;
  input logic [OGC_CAL_LOG2_W-1:0] cal_shift;
  input logic [NCH*OGC_CAL_CNT_W-1:0] cal_count;
  input logic cal_take;
  input logic cal_valid_s1;
  input logic [NCH*OGC_CAL_W-1:0] cal_acc_s2;

  // Properties are off while the unit is in reset (a plain net, so that lint does not take
  // the disable condition for a synchronous use of the asynchronous reset).
  wire chk_in_reset = !rst_n;

  default clocking chk_clk @(posedge clk);
  endclocking
  default disable iff (chk_in_reset);

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam logic [1:0] ST_ARMED = 2'd1;
  localparam logic [1:0] ST_RUN = 2'd2;
  localparam int SUM_W = BIN + OGC_CAL_LOG2_MAX + 1;

  // Plain per-channel sums of the samples taken, kept independently of the unit's pre-shifted
  // accumulators.
  logic signed [SUM_W-1:0] chk_sum[NCH];
  logic [OGC_CAL_CNT_W-1:0] chk_taken[NCH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int chan = 0; chan < NCH; chan++) begin
        chk_sum[chan]   <= '0;
        chk_taken[chan] <= '0;
      end
    end else if (regs_cal_start && cal_state == ST_IDLE) begin
      for (int chan = 0; chan < NCH; chan++) begin
        chk_sum[chan]   <= '0;
        chk_taken[chan] <= '0;
      end
    end else if (cal_take) begin
      chk_sum[frm_chan]   <= chk_sum[frm_chan] + SUM_W'($signed(inbuf_x));
      chk_taken[frm_chan] <= chk_taken[frm_chan] + 1'b1;
    end
  end

  wire [OGC_CAL_LOG2_W-1:0] chk_log2 = OGC_CAL_LOG2_W'(OGC_CAL_LOG2_MAX) - cal_shift;

  a_state_legal :
  assert property (cal_state inside {ST_IDLE, ST_ARMED, ST_RUN})
  else $error("ogc_cal: illegal state");

  a_busy :
  assert property (cal_busy == (cal_state != ST_IDLE))
  else $error("ogc_cal: busy does not match the state");

  a_start :
  assert property (cal_state == ST_IDLE && regs_cal_start |=> cal_state == ST_ARMED &&
      cal_target == OGC_CAL_CNT_W'(1) << $past(
      regs_cal_log2
  ) && cal_shift == OGC_CAL_LOG2_W'(OGC_CAL_LOG2_MAX) - $past(
      regs_cal_log2
  ))
  else $error("ogc_cal: CAL_START did not arm with 2^CAL_LOG2 samples per channel");

  a_idle_holds :
  assert property (cal_state == ST_IDLE && !regs_cal_start |=> cal_state == ST_IDLE)
  else $error("ogc_cal: left IDLE without a CAL_START");

  a_run_holds :
  assert property (cal_state == ST_RUN && !cal_done_set |=> cal_state == ST_RUN)
  else $error("ogc_cal: run ended without a posting");

  // The count of the admitted channel, every count complete, and the counts after this edge.
  logic [OGC_CAL_CNT_W-1:0] chk_count_sel;
  logic chk_all_full;
  logic [NCH*OGC_CAL_CNT_W-1:0] chk_count_next;

  always_comb begin
    chk_count_sel  = '0;
    chk_all_full   = 1'b1;
    chk_count_next = cal_count;
    for (int chan = 0; chan < NCH; chan++) begin
      if (int'(frm_chan) == chan) chk_count_sel = cal_count[chan*OGC_CAL_CNT_W+:OGC_CAL_CNT_W];
      if (cal_count[chan*OGC_CAL_CNT_W+:OGC_CAL_CNT_W] != cal_target) chk_all_full = 1'b0;
      if (regs_cal_start && cal_state == ST_IDLE) begin
        chk_count_next[chan*OGC_CAL_CNT_W+:OGC_CAL_CNT_W] = '0;
      end else if (cal_take && int'(frm_chan) == chan) begin
        chk_count_next[chan*OGC_CAL_CNT_W+:OGC_CAL_CNT_W] =
            cal_count[chan*OGC_CAL_CNT_W+:OGC_CAL_CNT_W] + 1'b1;
      end
    end
  end

  a_take :
  assert property (cal_take == (cal_state == ST_RUN && frm_admit && chk_count_sel != cal_target))
  else $error("ogc_cal: sample taken other than on an admission of a channel that still counts");

  a_count_next :
  assert property (1'b1 |=> cal_count == $past(chk_count_next))
  else $error("ogc_cal: counts not cleared by CAL_START or not stepped by a taken sample");

  a_valid_s1 :
  assert property (1'b1 |=> cal_valid_s1 == $past(cal_take))
  else $error("ogc_cal: stage 1 valid is not the taken sample of the last edge");

  a_target_pow2 :
  assert property (cal_busy |-> cal_shift <= OGC_CAL_LOG2_W'(OGC_CAL_LOG2_MAX) &&
      cal_target == OGC_CAL_CNT_W'(1) << (OGC_CAL_LOG2_W'(OGC_CAL_LOG2_MAX) - cal_shift))
  else $error("ogc_cal: target is not 2^CAL_LOG2 with the pre-shift 16-CAL_LOG2");

  a_post_exact :
  assert property (cal_done_set == (cal_state == ST_RUN && chk_all_full && !cal_valid_s1))
  else $error("ogc_cal: posting not exactly when every count is complete and the last added");

  a_idle_at_release :
  assert property ($fell(chk_in_reset) |-> cal_state == ST_IDLE && !cal_valid_s1)
  else $error("ogc_cal: calibration not idle when reset releases");

  a_no_start_while_busy :
  assert property (regs_cal_start |-> !cal_busy)
  else $error("ogc_cal: CAL_START while a calibration runs");

  a_log2_range :
  assert property (regs_cal_start |-> regs_cal_log2 <= OGC_CAL_LOG2_W'(OGC_CAL_LOG2_MAX))
  else $error("ogc_cal: CAL_LOG2 above 16 reached the calibration");

  a_armed_to_run :
  assert property (cal_state == ST_ARMED |=> cal_state == ($past(frm_swap_ok) ? ST_RUN : ST_ARMED))
  else $error("ogc_cal: run did not start exactly at the next frame boundary");

  a_take_only_running :
  assert property (cal_take |-> cal_state == ST_RUN && frm_admit)
  else $error("ogc_cal: sample taken outside a run");

  a_acc_only_counted :
  assert property (!cal_valid_s1 |=> $stable(cal_acc_s2))
  else $error("ogc_cal: accumulators changed without a counted sample");

  a_result_only_posted :
  assert property (!cal_done_set |=> $stable(cal_result))
  else $error("ogc_cal: CAL_RESULT changed outside a posting");

  a_post_to_idle :
  assert property (cal_done_set |=> cal_state == ST_IDLE)
  else $error("ogc_cal: calibration still running after posting");

  genvar chan_idx;
  generate
    for (chan_idx = 0; chan_idx < NCH; chan_idx++) begin : g_chan
      wire [OGC_CAL_CNT_W-1:0] count = cal_count[chan_idx*OGC_CAL_CNT_W+:OGC_CAL_CNT_W];
      wire signed [SUM_W-1:0] mean = chk_sum[chan_idx] >>> chk_log2;
      wire signed [SUM_W-1:0] result_ext = SUM_W'($signed(cal_result[chan_idx*BIN+:BIN]));
      // The mean of the previous cycle, held here: a $past inside this generate loop is not
      // kept apart per channel by every simulator.
      logic signed [SUM_W-1:0] mean_q;

      always_ff @(posedge clk) begin
        mean_q <= mean;
      end

      a_count_max :
      assert property (cal_busy |-> count <= cal_target)
      else $error("ogc_cal: channel count above 2^CAL_LOG2");

      a_count_matches :
      assert property (count == chk_taken[chan_idx])
      else $error("ogc_cal: channel count differs from the samples taken");

      a_post_complete :
      assert property (cal_done_set |-> count == cal_target && !cal_valid_s1)
      else $error("ogc_cal: posted before every channel completed its count");

      a_post_mean :
      assert property (cal_done_set |=> result_ext == mean_q)
      else $error("ogc_cal: posted result is not floor(sum / 2^CAL_LOG2)");
    end
  endgenerate

  c_post :
  cover property (cal_done_set);

  c_armed_waits :
  cover property (cal_state == ST_ARMED && !frm_swap_ok);

  c_extra_sample_ignored :
  cover property (cal_state == ST_RUN && frm_admit && !cal_take);

endmodule

bind ogc_cal ogc_cal_chk #(
    .NCH  (NCH),
    .BIN  (BIN),
    .BGAIN(BGAIN),
    .BOUT (BOUT)
) u_ogc_cal_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_cal_start(regs_cal_start),
    .regs_cal_log2 (regs_cal_log2),
    .frm_swap_ok   (frm_swap_ok),
    .frm_admit     (frm_admit),
    .frm_chan      (frm_chan),
    .inbuf_x       (inbuf_x),
    .cal_busy      (cal_busy),
    .cal_done_set  (cal_done_set),
    .cal_result    (cal_result),
    .cal_state     (cal_state),
    .cal_target    (cal_target),
    .cal_shift     (cal_shift),
    .cal_count     (cal_count),
    .cal_take      (cal_take),
    .cal_valid_s1  (cal_valid_s1),
    .cal_acc_s2    (cal_acc_s2)
);

`default_nettype wire
