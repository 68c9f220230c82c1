// Formal harness of ogc_cal's control, the offset calibration of the offset and gain correction
// block: the state machine (IDLE, ARMED, RUN) moves as specified, CAL_START arms with 2^CAL_LOG2
// samples per channel and clears the counts, the run starts at the next frame boundary, a
// sample is taken exactly when the run is on, it is admitted and its channel still counts, no
// count passes 2^CAL_LOG2, the results post exactly when every count is complete and the last
// sample added, and the accumulators and CAL_RESULT load only then. The admissions, channel
// tags and samples are free; as the register map and the frame control guarantee, CAL_START
// comes only while no calibration runs and with CAL_LOG2 at most 16, and the channel tag is
// below NCH. Each assertion mirrors one in ogc_cal_chk.
module ogc_cal_formal #(
    parameter NCH   = 4,   // interleaved channels
    parameter BIN   = 16,  // input sample width, signed
    parameter BGAIN = 18,  // gain width, signed, two integer bits
    parameter BOUT  = 16   // output sample width, signed
) (
    input wire                                     clk,
    input wire                                     rst_n,
    input wire                                     regs_cal_start,
    input wire [                              4:0] regs_cal_log2,
    input wire                                     frm_swap_ok,
    input wire                                     frm_admit,
    input wire [((NCH > 1) ? $clog2(NCH) : 1)-1:0] frm_chan,
    input wire [                          BIN-1:0] inbuf_x
);

  `include "ogc_params.vh"

  localparam CW = OGC_CAL_CNT_W;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ARMED = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [4:0] LOG2_MAX = OGC_CAL_LOG2_MAX;
  localparam [OGC_CHW:0] NCH_W = NCH;
  localparam [CW-1:0] CNT_ONE = 1;

  wire               cal_busy;
  wire               cal_done_set;
  wire [NCH*BIN-1:0] cal_result;

  ogc_cal #(
      .NCH  (NCH),
      .BIN  (BIN),
      .BGAIN(BGAIN),
      .BOUT (BOUT)
  ) dut (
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
      .cal_result    (cal_result)
  );

  // The registers the checker is bound to, by hierarchical reference.
  wire [              1:0] cal_state = dut.cal_state;
  wire [           CW-1:0] cal_target = dut.cal_target;
  wire [              4:0] cal_shift = dut.cal_shift;
  wire [       NCH*CW-1:0] cal_count = dut.cal_count;
  wire                     cal_take = dut.cal_take;
  wire                     cal_valid_s1 = dut.cal_valid_s1;
  wire [NCH*OGC_CAL_W-1:0] cal_acc_s2 = dut.cal_acc_s2;

  // Reset is asserted in the first cycle; afterwards it is free.
  reg                      f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  // Environment: what ogc_regs (f_cal_start_not_running) and ogc_frame (f_chan_range) prove.
  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume ({1'b0, frm_chan} < NCH_W);
      if (regs_cal_start) begin
        assume (!cal_busy && regs_cal_log2 <= LOG2_MAX);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-channel views and the specification's next counts.
  // ---------------------------------------------------------------------------
  reg     [    CW-1:0] count_sel;
  reg                  all_full;
  reg                  count_max_ok;
  reg     [NCH*CW-1:0] exp_count_next;
  integer              f_chan;

  wire                 arm = regs_cal_start && cal_state == ST_IDLE;

  always @(*) begin
    count_sel = {CW{1'b0}};
    all_full = 1'b1;
    count_max_ok = 1'b1;
    exp_count_next = cal_count;
    for (f_chan = 0; f_chan < NCH; f_chan = f_chan + 1) begin
      if (frm_chan == f_chan) begin
        count_sel = cal_count[f_chan*CW+:CW];
      end
      if (cal_count[f_chan*CW+:CW] != cal_target) begin
        all_full = 1'b0;
      end
      if (cal_count[f_chan*CW+:CW] > cal_target) begin
        count_max_ok = 1'b0;
      end
    end
    for (f_chan = 0; f_chan < NCH; f_chan = f_chan + 1) begin
      if (arm) begin
        exp_count_next[f_chan*CW+:CW] = {CW{1'b0}};
      end else if (cal_take && frm_chan == f_chan) begin
        exp_count_next[f_chan*CW+:CW] = cal_count[f_chan*CW+:CW] + CNT_ONE;
      end
    end
  end

  wire exp_take = cal_state == ST_RUN && frm_admit && count_sel != cal_target;
  wire exp_done = cal_state == ST_RUN && all_full && !cal_valid_s1;

  // ---------------------------------------------------------------------------
  // Registered copies standing in for $past.
  // ---------------------------------------------------------------------------
  reg f_prev_rst_n = 1'b0;
  reg [1:0] f_prev_state;
  reg f_prev_start;
  reg [4:0] f_prev_log2;
  reg f_prev_swap_ok;
  reg f_prev_done;
  reg f_prev_take;
  reg f_prev_valid_s1;
  reg [NCH*CW-1:0] f_prev_count_next;
  reg [NCH*OGC_CAL_W-1:0] f_prev_acc;
  reg [NCH*BIN-1:0] f_prev_result;

  always @(posedge clk) begin
    f_prev_rst_n      <= rst_n;
    f_prev_state      <= cal_state;
    f_prev_start      <= regs_cal_start;
    f_prev_log2       <= regs_cal_log2;
    f_prev_swap_ok    <= frm_swap_ok;
    f_prev_done       <= cal_done_set;
    f_prev_take       <= cal_take;
    f_prev_valid_s1   <= cal_valid_s1;
    f_prev_count_next <= exp_count_next;
    f_prev_acc        <= cal_acc_s2;
    f_prev_result     <= cal_result;
  end

  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;

  // ---------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (f_live) begin
      f_state_legal : assert (cal_state == ST_IDLE || cal_state == ST_ARMED || cal_state == ST_RUN);
      f_busy : assert (cal_busy == (cal_state != ST_IDLE));
      f_take : assert (cal_take == exp_take);
      f_take_only_running : assert (!cal_take || (cal_state == ST_RUN && frm_admit));
      f_count_max : assert (!cal_busy || count_max_ok);
      f_target_pow2 :
      assert (!cal_busy || (cal_shift <= LOG2_MAX && cal_target == (CNT_ONE << (LOG2_MAX - cal_shift))));
      f_post_exact : assert (cal_done_set == exp_done);
      f_post_complete : assert (!cal_done_set || (all_full && !cal_valid_s1));
    end
    if (f_live2) begin
      if (f_prev_state == ST_IDLE && f_prev_start) begin
        f_start :
        assert (cal_state == ST_ARMED && cal_target == (CNT_ONE << f_prev_log2) &&
                cal_shift == LOG2_MAX - f_prev_log2);
      end
      if (f_prev_state == ST_IDLE && !f_prev_start) begin
        f_idle_holds : assert (cal_state == ST_IDLE);
      end
      if (f_prev_state == ST_ARMED) begin
        f_armed_to_run : assert (cal_state == (f_prev_swap_ok ? ST_RUN : ST_ARMED));
      end
      if (f_prev_state == ST_RUN && !f_prev_done) begin
        f_run_holds : assert (cal_state == ST_RUN);
      end
      if (f_prev_done) begin
        f_post_to_idle : assert (cal_state == ST_IDLE);
      end
      f_count_next : assert (cal_count == f_prev_count_next);
      f_valid_s1 : assert (cal_valid_s1 == f_prev_take);
      if (!f_prev_valid_s1) begin
        f_acc_only_counted : assert (cal_acc_s2 == f_prev_acc);
      end
      if (!f_prev_done) begin
        f_result_only_posted : assert (cal_result == f_prev_result);
      end
    end
    if (f_release) begin
      f_idle_at_release : assert (cal_state == ST_IDLE && !cal_valid_s1);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the proved behaviour (cover task): a run waiting for its boundary, a sample
  // beyond its channel's count ignored, a posting, and a second calibration started after one.
  // ---------------------------------------------------------------------------
  reg f_posted_once;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_posted_once <= 1'b0;
    end else if (cal_done_set) begin
      f_posted_once <= 1'b1;
    end
  end

  always @(*) begin
    if (f_live) begin
      c_armed_waits : cover (cal_state == ST_ARMED && !frm_swap_ok);
      c_extra_sample_ignored : cover (cal_state == ST_RUN && frm_admit && !cal_take);
      c_post : cover (cal_done_set);
      c_post_two_samples : cover (cal_done_set && cal_target == 2);
      c_restart : cover (f_posted_once && regs_cal_start);
    end
  end

endmodule
