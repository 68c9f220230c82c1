// Commit check of the biquad cascade: on a commit start, walks the shadow sections 0..SECTIONS-1
// one a cycle and applies the second-order stability triangle at each section's own scale
// 2^SHIFT[s] (|A2| < 2^SHIFT, |A1| < 2^SHIFT + A2) in exact integers; an unstable section rejects
// the set, a stable set waits for an output boundary and swaps. A two-stage walk (select a
// section's a1, a2 and decoded 2^SHIFT, then compare) keeps each stage short.
module bq_commit_check #(
    parameter NSEC   = 4,   // sections built
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // coefficient width, signed, two integer bits
    parameter BDATA  = 24,  // section data width
    parameter BACC   = 48,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 1    // MAC engines
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         regs_commit_start,
    input  wire [    NSEC*5*BCOEFF-1:0] regs_shadow_coeff,
    input  wire [NSEC*$clog2(BACC)-1:0] regs_shadow_shift,
    input  wire [                  3:0] regs_shadow_sections,
    input  wire                         seq_swap_ok,
    output wire                         cc_busy,
    output reg                          cc_rejected,
    output wire                         cc_pending,
    output wire                         cc_swap,
    output reg  [                  3:0] cc_group
);

  `include "bq_params.vh"

  localparam CC_STATE_W = 2;
  localparam [CC_STATE_W-1:0] IDLE = 2'd0;  // no commit in progress
  localparam [CC_STATE_W-1:0] CHECK = 2'd1;  // walking the shadow sections
  localparam [CC_STATE_W-1:0] SWAP_PENDING = 2'd2;  // accepted, waiting for an output boundary

  localparam CC_IDX_W = BQ_SECIDX_W;
  // The scale 2^SHIFT as a one-hot word: bit k for SHIFT = k up to BCOEFF, and the top bit,
  // 2^(BCOEFF+1), for every larger SHIFT. From SHIFT = BCOEFF+1 on every stored pair lies
  // inside the triangle, so the clamp gives the exact verdict (specification, "Commit check and
  // swap").
  localparam CC_POW_W = BCOEFF + 2;
  localparam CC_POW_TOP = BCOEFF + 1;  // the clamped exponent
  localparam [7:0] CC_POW_CLAMP = CC_POW_TOP[7:0];
  // |A1| <= 2^(BCOEFF-1) and 2^SHIFT + A2 < 2^(BCOEFF+2): BCOEFF+3 signed bits hold both.
  localparam CC_CMP_W = BCOEFF + 3;

  reg  [CC_STATE_W-1:0] cc_state;
  reg  [CC_STATE_W-1:0] cc_state_next;
  reg                   cc_rejected_next;

  // Walk registers: next section, all selected, selected set valid, the set, any unstable.
  reg  [  CC_IDX_W-1:0] cc_idx;
  reg                   cc_select_done;
  reg                   cc_pair_valid;
  reg  [    BCOEFF-1:0] cc_a1;
  reg  [    BCOEFF-1:0] cc_a2;
  reg  [  CC_POW_W-1:0] cc_pow;
  reg                   cc_unstable_any;

  wire                  cc_checking = (cc_state == CHECK);
  wire                  cc_select = cc_checking && !cc_select_done;
  // The last section has been compared: the verdict is complete.
  wire                  cc_walk_end = cc_checking && cc_select_done && !cc_pair_valid;
  wire [  CC_IDX_W-1:0] cc_last_idx;

  assign cc_busy    = (cc_state != IDLE);
  assign cc_pending = (cc_state == SWAP_PENDING);
  assign cc_swap    = cc_pending && seq_swap_ok;

  // The shadow holds 1..NSEC sections (the register file refuses anything else).
  wire [3:0] cc_last_sec = regs_shadow_sections - 4'd1;
  assign cc_last_idx = cc_last_sec[CC_IDX_W-1:0];
  wire cc_unused_last_sec = &{1'b0, cc_last_sec};  // bits above the index are 0

  // ---------------------------------------------------------------------------
  // Stage 1: select a1, a2 and SHIFT of section cc_idx on the registered index;
  // SHIFT is decoded into the one-hot 2^SHIFT (clamped), so no shifter sits in
  // front of the compare.
  // ---------------------------------------------------------------------------
  wire [BCOEFF-1:0] cc_a1_word[0:NSEC-1];
  wire [BCOEFF-1:0] cc_a2_word[0:NSEC-1];
  wire [BQ_SHW-1:0] cc_shift_word[0:NSEC-1];

  genvar sec_idx;
  generate
    for (sec_idx = 0; sec_idx < NSEC; sec_idx = sec_idx + 1) begin : g_pair
      assign cc_a1_word[sec_idx] = regs_shadow_coeff[(sec_idx*BQ_NCOEF+BQ_C_A1)*BCOEFF+:BCOEFF];
      assign cc_a2_word[sec_idx] = regs_shadow_coeff[(sec_idx*BQ_NCOEF+BQ_C_A2)*BCOEFF+:BCOEFF];
      assign cc_shift_word[sec_idx] = regs_shadow_shift[sec_idx*BQ_SHW+:BQ_SHW];
    end
  endgenerate

  wire [  BQ_SHW-1:0] cc_shift_sel = cc_shift_word[cc_idx];
  wire [         7:0] cc_shift_wide = {{(8 - BQ_SHW) {1'b0}}, cc_shift_sel};
  wire [CC_POW_W-1:0] cc_pow_dec;

  genvar pow_idx;
  generate
    for (pow_idx = 0; pow_idx < CC_POW_TOP; pow_idx = pow_idx + 1) begin : g_pow
      localparam [7:0] POW_K = pow_idx;
      assign cc_pow_dec[pow_idx] = (cc_shift_wide == POW_K);
    end
  endgenerate
  assign cc_pow_dec[CC_POW_TOP] = (cc_shift_wide >= CC_POW_CLAMP);

  // Operand registers: qualified by cc_pair_valid, so no reset.
  always @(posedge clk) begin
    if (cc_select) begin
      cc_a1  <= cc_a1_word[cc_idx];
      cc_a2  <= cc_a2_word[cc_idx];
      cc_pow <= cc_pow_dec;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: the triangle, exactly, at the section's scale P = 2^SHIFT: |a2| < 1
  // is -P < A2 < P, and |a1| < 1 + a2 is |A1| < P + A2. |A1| and P + A2 are
  // formed side by side and then compared: two adds of CC_CMP_W bits in series.
  // ---------------------------------------------------------------------------
  wire signed [CC_CMP_W-1:0] cc_a1_ext = {{(CC_CMP_W - BCOEFF) {cc_a1[BCOEFF-1]}}, cc_a1};
  wire signed [CC_CMP_W-1:0] cc_a2_ext = {{(CC_CMP_W - BCOEFF) {cc_a2[BCOEFF-1]}}, cc_a2};
  wire signed [CC_CMP_W-1:0] cc_pow_ext = {{(CC_CMP_W - CC_POW_W) {1'b0}}, cc_pow};
  wire signed [CC_CMP_W-1:0] cc_a1_abs = cc_a1[BCOEFF-1] ? -cc_a1_ext : cc_a1_ext;
  wire signed [CC_CMP_W-1:0] cc_tri_bound = cc_pow_ext + cc_a2_ext;
  wire cc_a2_ok = (cc_a2_ext < cc_pow_ext) && (cc_a2_ext > -cc_pow_ext);
  wire cc_a1_ok = (cc_a1_abs < cc_tri_bound);
  wire cc_unstable = !(cc_a2_ok && cc_a1_ok);

  // Walk control: loads only while CHECK. The index wraps to 0 after the last
  // section and the verdict clears at the end, ready for the next commit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_idx          <= {CC_IDX_W{1'b0}};
      cc_select_done  <= 1'b0;
      cc_pair_valid   <= 1'b0;
      cc_unstable_any <= 1'b0;
    end else if (cc_checking) begin
      cc_pair_valid <= cc_select;
      if (cc_select) begin
        if (cc_idx == cc_last_idx) begin
          cc_idx         <= {CC_IDX_W{1'b0}};
          cc_select_done <= 1'b1;
        end else begin
          cc_idx <= cc_idx + 1'b1;
        end
      end
      if (cc_walk_end) begin
        cc_select_done  <= 1'b0;
        cc_unstable_any <= 1'b0;
      end else if (cc_pair_valid && cc_unstable) begin
        cc_unstable_any <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // G = ceil(SECTIONS/L) of the shadow set, for the redistribution at the swap:
  // the largest k with (k-1)*L < SECTIONS. Taken with the start pulse; the
  // shadow is locked from that cycle on.
  // ---------------------------------------------------------------------------
  reg     [        3:0] cc_group_next;
  wire    [BQ_GMAX+1:1] cc_above;  // SECTIONS > (k-1)*L
  integer               grp;

  genvar grp_idx;
  generate
    for (grp_idx = 1; grp_idx <= BQ_GMAX + 1; grp_idx = grp_idx + 1) begin : g_above
      localparam THRESH_I = (grp_idx - 1) * L;
      localparam [7:0] THRESH = THRESH_I[7:0];
      assign cc_above[grp_idx] = ({4'd0, regs_shadow_sections} > THRESH);
    end
  endgenerate

  always @(*) begin
    cc_group_next = 4'd1;
    for (grp = 1; grp <= BQ_GMAX; grp = grp + 1) begin
      if (cc_above[grp]) begin
        cc_group_next = grp[3:0];
      end
    end
  end

  // SECTIONS never exceeds NSEC <= GMAX*L.
  wire cc_unused_above = cc_above[BQ_GMAX+1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_group <= BQ_GMAX[3:0];
    end else if (regs_commit_start && (cc_state == IDLE)) begin
      cc_group <= cc_group_next;
    end
  end

  // ---------------------------------------------------------------------------
  // State machine. A commit start outside IDLE cannot occur (the register file
  // locks COMMIT while busy) and is ignored.
  // ---------------------------------------------------------------------------
  always @(*) begin
    cc_state_next    = cc_state;
    cc_rejected_next = cc_rejected;
    case (cc_state)
      IDLE: begin
        if (regs_commit_start) begin
          cc_state_next = CHECK;
        end
      end
      CHECK: begin
        if (cc_walk_end) begin
          if (cc_unstable_any) begin
            cc_state_next    = IDLE;
            cc_rejected_next = 1'b1;
          end else begin
            cc_state_next = SWAP_PENDING;
          end
        end
      end
      SWAP_PENDING: begin
        if (seq_swap_ok) begin
          cc_state_next    = IDLE;
          cc_rejected_next = 1'b0;
        end
      end
      default: begin
        cc_state_next = IDLE;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_state    <= IDLE;
      cc_rejected <= 1'b0;
    end else begin
      cc_state    <= cc_state_next;
      cc_rejected <= cc_rejected_next;
    end
  end

endmodule
