// Formal harness of dsp_skid_buf: a reference two-entry FIFO rebuilt from the handshakes
// proves the occupancy, in_ready and out_valid against it, and the data order (out_data is
// always the oldest entry). Each assertion mirrors one in dsp_skid_buf_chk.
module dsp_skid_buf_formal #(
    parameter WIDTH = 8  // payload width
) (
    input wire             clk,
    input wire             rst_n,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready
);

  localparam [1:0] DEPTH = 2'd2;

  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;

  dsp_skid_buf #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // Reset is asserted in the first cycle; afterwards it is free, so resets in the middle of
  // operation are explored as well.
  reg f_first = 1'b1;

  always @(posedge clk) begin
    f_first <= 1'b0;
  end

  always @(*) begin
    if (f_first) begin
      assume (!rst_n);
    end
  end

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // Reference FIFO: occupancy and the two entries, oldest in slot 0 (the checker's model).
  wire [1:0] f_count;
  wire [WIDTH-1:0] f_entry0;
  wire [WIDTH-1:0] f_entry1;

  dsp_skid_ref #(
      .WIDTH(WIDTH)
  ) u_ref (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (push),
      .pop       (pop),
      .in_data   (in_data),
      .ref_count (f_count),
      .ref_entry0(f_entry0),
      .ref_entry1(f_entry1)
  );

  // Registered copies standing in for $past.
  reg f_prev_rst_n = 1'b0;
  reg f_prev_stall;
  reg f_prev_idle;
  reg [WIDTH-1:0] f_prev_out_data;

  always @(posedge clk) begin
    f_prev_rst_n    <= rst_n;
    f_prev_stall    <= out_valid && !out_ready;
    f_prev_idle     <= !push && !pop;
    f_prev_out_data <= out_data;
  end

  // Off while in reset, like the checker's disable iff; a property over two cycles also
  // needs reset released in the previous cycle.
  wire f_live = rst_n;
  wire f_live2 = rst_n && f_prev_rst_n;
  wire f_release = rst_n && !f_prev_rst_n;

  always @(*) begin
    if (f_live) begin
      f_count_range : assert (f_count <= DEPTH);
      f_no_push_when_full : assert (!in_ready || f_count < DEPTH);
      f_out_valid : assert (out_valid == (f_count != 2'd0));
      f_out_data : assert (!out_valid || out_data == f_entry0);
      // Induction lemma: the entry behind the head is the reference's second entry.
      if (f_count == DEPTH) begin
        f_second_data : assert (dut.skid_second_data == f_entry1);
      end
    end
    if (f_live2) begin
      f_in_ready : assert (in_ready == (f_count < DEPTH));
      if (f_prev_stall) begin
        f_out_stable : assert (out_valid && out_data == f_prev_out_data);
      end
      if (f_prev_idle) begin
        f_head_gated : assert (out_data == f_prev_out_data);
      end
    end
    if (f_release) begin
      f_empty_at_release : assert (!out_valid);
    end
  end

  // Reachability of the proved behaviour (cover task).
  always @(*) begin
    if (f_live) begin
      c_full : cover (f_count == DEPTH);
      c_push_pop_one : cover (f_count == 2'd1 && push && pop);
      c_pop_full : cover (f_count == DEPTH && pop);
      c_push_blocked : cover (in_valid && !in_ready);
    end
  end

endmodule
