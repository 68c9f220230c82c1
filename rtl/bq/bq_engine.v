// One MAC engine of the biquad cascade: operand select (history, engine input, forwarded section
// output), a multiplier split in two stages, the accumulator with the rounding constant, the
// per-section round and saturate to BDATA, and the direct-form-I history of its sections. One
// slot a cycle; every stage loads only on advance with a valid slot behind it.
module bq_engine #(
    parameter NSEC   = 4,   // sections built
    parameter BIN    = 16,  // input sample width, signed
    parameter BCOEFF = 18,  // coefficient width, signed, two integer bits
    parameter BDATA  = 24,  // section data width
    parameter BACC   = 48,  // accumulator width
    parameter BOUT   = 16,  // output sample width, signed
    parameter L      = 1    // MAC engines
) (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    input  wire                                                     seq_advance,
    // issued slot: section in the engine's group (BQ_GW bits), slot, cascade's last section
    input  wire                                                     seq_valid_s1,
    input  wire [((((NSEC+L-1)/L)>1)?$clog2((NSEC+L-1)/L) : 1)-1:0] seq_sec_s1,
    input  wire [                                              2:0] seq_slot_s1,
    input  wire                                                     seq_final_s1,
    // active bank: coefficient and shift of the issued slot, configuration
    input  wire [                                       BCOEFF-1:0] bank_coeff_s1,
    input  wire [                                 $clog2(BACC)-1:0] bank_shift_s1,
    input  wire                                                     bank_g1,
    input  wire                                                     bank_hist_clear,
    // engine input: the sample entering the engine's first section
    input  wire [                                        BDATA-1:0] chain_x,
    // section output, final-output flag and saturation event
    output reg  [                                        BDATA-1:0] eng_y_s6,
    output reg                                                      eng_final_s6,
    output wire                                                     eng_sat
);

  `include "bq_params.vh"

  localparam [BQ_GW-1:0] ENG_SEC_FIRST = 0;
  localparam ENG_HIST_N = (1 << BQ_GW) + 1;  // history words per column, indices a section reaches
  localparam [BDATA-1:0] ENG_Y_MAX = {1'b0, {(BDATA - 1) {1'b1}}};
  localparam [BDATA-1:0] ENG_Y_MIN = {1'b1, {(BDATA - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // History. Column 1 holds the newest word, column 2 the one before. Index 0
  // is the engine input x_0 of its first section; index j+1 is y_j, which is
  // also x_(j+1). Indices past the group read zero.
  // ---------------------------------------------------------------------------
  wire [ENG_HIST_N*BDATA-1:0] eng_hist1;
  wire [ENG_HIST_N*BDATA-1:0] eng_hist2;

  // Pipeline control: valid bits, the b0 slots whose result is still to be written to history,
  // and the per-slot flags.
  reg eng_valid_s2;
  reg eng_valid_s3;
  reg eng_valid_s4;
  reg eng_valid_s5;
  reg eng_wb_s2;
  reg eng_wb_s3;
  reg eng_wb_s4;
  reg eng_wb_s5;
  reg eng_wb_s6;

  wire [BQ_GW-1:0] eng_sec = seq_sec_s1;
  wire eng_slot_b0 = (seq_slot_s1 == BQ_SLOT_B0);
  wire eng_load_s2 = seq_advance && seq_valid_s1;
  // The b0 slot of the first section shifts the engine input into history.
  wire eng_xin_we = eng_load_s2 && eng_slot_b0 && (eng_sec == ENG_SEC_FIRST);
  // A y leaving s6 shifts its section's history.
  reg [BQ_GW-1:0] eng_sec_s6;
  wire eng_y_we = seq_advance && eng_wb_s6;

  reg [BDATA-1:0] eng_xin1;
  reg [BDATA-1:0] eng_xin2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_xin1 <= {BDATA{1'b0}};
      eng_xin2 <= {BDATA{1'b0}};
    end else if (bank_hist_clear) begin
      eng_xin1 <= {BDATA{1'b0}};
      eng_xin2 <= {BDATA{1'b0}};
    end else if (eng_xin_we) begin
      eng_xin1 <= chain_x;
      eng_xin2 <= eng_xin1;
    end
  end

  assign eng_hist1[0+:BDATA] = eng_xin1;
  assign eng_hist2[0+:BDATA] = eng_xin2;

  genvar sec_idx;
  generate
    for (sec_idx = 0; sec_idx < ENG_HIST_N - 1; sec_idx = sec_idx + 1) begin : g_hist
      if (sec_idx < BQ_GMAX) begin : g_sec
        reg [BDATA-1:0] eng_h1;
        reg [BDATA-1:0] eng_h2;
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            eng_h1 <= {BDATA{1'b0}};
            eng_h2 <= {BDATA{1'b0}};
          end else if (bank_hist_clear) begin
            eng_h1 <= {BDATA{1'b0}};
            eng_h2 <= {BDATA{1'b0}};
          end else if (eng_y_we && (eng_sec_s6 == sec_idx)) begin
            eng_h1 <= eng_y_s6;
            eng_h2 <= eng_h1;
          end
        end
        assign eng_hist1[(sec_idx+1)*BDATA+:BDATA] = eng_h1;
        assign eng_hist2[(sec_idx+1)*BDATA+:BDATA] = eng_h2;
      end else begin : g_none
        assign eng_hist1[(sec_idx+1)*BDATA+:BDATA] = {BDATA{1'b0}};
        assign eng_hist2[(sec_idx+1)*BDATA+:BDATA] = {BDATA{1'b0}};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Operand select (slot in s1). With G = 1 the next sample's a2 and a1 slots can
  // come before the last b0 result has been written to history: while such a b0
  // is in s2..s6, a2 takes the newest word (still y(n-1)) and a1 takes y(n) from
  // eng_y_s6 at the multiplier input. With G >= 2 it cannot happen.
  // ---------------------------------------------------------------------------
  wire [BQ_GW:0] eng_own_idx = {1'b0, eng_sec} + 1'b1;
  wire [BQ_GW:0] eng_in_idx = {1'b0, eng_sec};
  wire [BDATA-1:0] eng_x1 = eng_hist1[eng_in_idx*BDATA+:BDATA];  // x_j(n-1)
  wire [BDATA-1:0] eng_x2 = eng_hist2[eng_in_idx*BDATA+:BDATA];  // x_j(n-2)
  wire [BDATA-1:0] eng_y1 = eng_hist1[eng_own_idx*BDATA+:BDATA];  // y_j(n-1), or y_j(n) if written
  wire [BDATA-1:0] eng_y2 = eng_hist2[eng_own_idx*BDATA+:BDATA];  // y_j(n-2)
  wire eng_hazard = bank_g1 && (eng_wb_s2 || eng_wb_s3 || eng_wb_s4 || eng_wb_s5 || eng_wb_s6);
  wire eng_fwd = (seq_slot_s1 == BQ_SLOT_A1) && eng_hazard;

  reg [BDATA-1:0] eng_data_sel;

  always @(*) begin
    case (seq_slot_s1)
      BQ_SLOT_B2: eng_data_sel = eng_x2;
      BQ_SLOT_B1: eng_data_sel = eng_x1;
      BQ_SLOT_A2: eng_data_sel = eng_hazard ? eng_y1 : eng_y2;
      BQ_SLOT_A1: eng_data_sel = eng_y1;
      default:    eng_data_sel = (eng_sec == ENG_SEC_FIRST) ? chain_x : eng_y_s6;  // b0
    endcase
  end

  // ---------------------------------------------------------------------------
  // s2: operand registers. A forwarded a1 loads only its flag: the data register
  // holds and the multiplier reads eng_y_s6.
  // ---------------------------------------------------------------------------
  reg [ BDATA-1:0] eng_x_s2;
  reg [BCOEFF-1:0] eng_b_s2;
  reg              eng_fwd_s2;
  reg              eng_neg_s2;
  reg              eng_first_s2;
  reg              eng_last_s2;
  reg              eng_final_s2;
  reg [ BQ_GW-1:0] eng_sec_s2;
  reg [BQ_SHW-1:0] eng_shift_s2;

  always @(posedge clk) begin
    if (eng_load_s2 && !eng_fwd) begin
      eng_x_s2 <= eng_data_sel;
    end
    if (eng_load_s2) begin
      eng_b_s2 <= bank_coeff_s1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_valid_s2 <= 1'b0;
      eng_wb_s2    <= 1'b0;
    end else if (seq_advance) begin
      eng_valid_s2 <= seq_valid_s1;
      eng_wb_s2    <= seq_valid_s1 && eng_slot_b0 && !bank_hist_clear;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_fwd_s2   <= 1'b0;
      eng_neg_s2   <= 1'b0;
      eng_first_s2 <= 1'b0;
      eng_last_s2  <= 1'b0;
      eng_final_s2 <= 1'b0;
      eng_sec_s2   <= ENG_SEC_FIRST;
      eng_shift_s2 <= BQ_SHIFT_RST[BQ_SHW-1:0];
    end else if (eng_load_s2) begin
      eng_fwd_s2   <= eng_fwd;
      eng_neg_s2   <= (seq_slot_s1 == BQ_SLOT_A2) || (seq_slot_s1 == BQ_SLOT_A1);
      eng_first_s2 <= (seq_slot_s1 == BQ_SLOT_B2);
      eng_last_s2  <= eng_slot_b0;
      eng_final_s2 <= seq_final_s1;
      eng_sec_s2   <= eng_sec;
      eng_shift_s2 <= bank_shift_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // s3: partial products. b = b_high * 2^h + b_low, b_low unsigned; both
  // products are exact in their widths.
  // ---------------------------------------------------------------------------
  wire signed [   BDATA-1:0] eng_mx_s2 = eng_fwd_s2 ? eng_y_s6 : eng_x_s2;
  wire signed [BQ_BHI_W-1:0] eng_bhi_s2 = eng_b_s2[BCOEFF-1:BQ_BLO_W];
  wire signed [  BQ_BLO_W:0] eng_blo_s2 = {1'b0, eng_b_s2[BQ_BLO_W-1:0]};
  wire signed [BQ_PHI_W-1:0] eng_pphi_s2 = eng_mx_s2 * eng_bhi_s2;
  wire signed [BQ_PLO_W-1:0] eng_pplo_s2 = eng_mx_s2 * eng_blo_s2;
  wire                       eng_load_s3 = seq_advance && eng_valid_s2;

  reg         [BQ_PHI_W-1:0] eng_pphi_s3;
  reg         [BQ_PLO_W-1:0] eng_pplo_s3;
  reg                        eng_neg_s3;
  reg                        eng_first_s3;
  reg                        eng_last_s3;
  reg                        eng_final_s3;
  reg         [   BQ_GW-1:0] eng_sec_s3;
  reg         [  BQ_SHW-1:0] eng_shift_s3;

  always @(posedge clk) begin
    if (eng_load_s3) begin
      eng_pphi_s3 <= eng_pphi_s2;
      eng_pplo_s3 <= eng_pplo_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_valid_s3 <= 1'b0;
      eng_wb_s3    <= 1'b0;
    end else if (seq_advance) begin
      eng_valid_s3 <= eng_valid_s2;
      eng_wb_s3    <= eng_wb_s2 && !bank_hist_clear;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_neg_s3   <= 1'b0;
      eng_first_s3 <= 1'b0;
      eng_last_s3  <= 1'b0;
      eng_final_s3 <= 1'b0;
      eng_sec_s3   <= ENG_SEC_FIRST;
      eng_shift_s3 <= BQ_SHIFT_RST[BQ_SHW-1:0];
    end else if (eng_load_s3) begin
      eng_neg_s3   <= eng_neg_s2;
      eng_first_s3 <= eng_first_s2;
      eng_last_s3  <= eng_last_s2;
      eng_final_s3 <= eng_final_s2;
      eng_sec_s3   <= eng_sec_s2;
      eng_shift_s3 <= eng_shift_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // s4: product = high part * 2^h + low part, exact in BDATA+BCOEFF bits.
  // ---------------------------------------------------------------------------
  wire [BQ_PROD_W-1:0] eng_hi_ext_s3 = {eng_pphi_s3, {BQ_BLO_W{1'b0}}};
  wire [BQ_PROD_W-1:0] eng_lo_ext_s3 = {
    {(BQ_PROD_W - BQ_PLO_W) {eng_pplo_s3[BQ_PLO_W-1]}}, eng_pplo_s3
  };
  wire eng_load_s4 = seq_advance && eng_valid_s3;

  reg [BQ_PROD_W-1:0] eng_prod_s4;
  reg eng_neg_s4;
  reg eng_first_s4;
  reg eng_last_s4;
  reg eng_final_s4;
  reg [BQ_GW-1:0] eng_sec_s4;
  reg [BQ_SHW-1:0] eng_shift_s4;

  always @(posedge clk) begin
    if (eng_load_s4) begin
      eng_prod_s4 <= eng_hi_ext_s3 + eng_lo_ext_s3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_valid_s4 <= 1'b0;
      eng_wb_s4    <= 1'b0;
    end else if (seq_advance) begin
      eng_valid_s4 <= eng_valid_s3;
      eng_wb_s4    <= eng_wb_s3 && !bank_hist_clear;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_neg_s4   <= 1'b0;
      eng_first_s4 <= 1'b0;
      eng_last_s4  <= 1'b0;
      eng_final_s4 <= 1'b0;
      eng_sec_s4   <= ENG_SEC_FIRST;
      eng_shift_s4 <= BQ_SHIFT_RST[BQ_SHW-1:0];
    end else if (eng_load_s4) begin
      eng_neg_s4   <= eng_neg_s3;
      eng_first_s4 <= eng_first_s3;
      eng_last_s4  <= eng_last_s3;
      eng_final_s4 <= eng_final_s3;
      eng_sec_s4   <= eng_sec_s3;
      eng_shift_s4 <= eng_shift_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // s5: accumulate in BACC+1 bits. Slot b2 starts from the rounding constant
  // 2^(SHIFT-1) (0 for SHIFT = 0); a2 and a1 subtract. The sum is exact: five
  // products stay below 2^(BACC-1) and the constant is below 2^(BACC-2).
  // ---------------------------------------------------------------------------
  wire [BQ_ACC_W-1:0] eng_prod_ext_s4 = {
    {(BQ_ACC_W - BQ_PROD_W) {eng_prod_s4[BQ_PROD_W-1]}}, eng_prod_s4
  };
  wire [BQ_ACC_W:0] eng_rnd_wide_s4 = {{BQ_ACC_W{1'b0}}, 1'b1} << eng_shift_s4;
  wire [BQ_ACC_W-1:0] eng_rnd_s4 = eng_rnd_wide_s4[BQ_ACC_W:1];  // 2^SHIFT / 2
  wire eng_unused_rnd_lsb = eng_rnd_wide_s4[0];  // 2^SHIFT is 1 only for SHIFT = 0
  wire [BQ_ACC_W-1:0] eng_addend_s4 = eng_neg_s4 ? ~eng_prod_ext_s4 : eng_prod_ext_s4;
  wire [BQ_ACC_W-1:0] eng_base_s4;
  wire eng_load_s5 = seq_advance && eng_valid_s4;

  reg [BQ_ACC_W-1:0] eng_acc_s5;
  reg eng_last_s5;
  reg eng_final_s5;
  reg [BQ_GW-1:0] eng_sec_s5;
  reg [BQ_SHW-1:0] eng_shift_s5;

  assign eng_base_s4 = eng_first_s4 ? eng_rnd_s4 : eng_acc_s5;

  always @(posedge clk) begin
    if (eng_load_s5) begin
      eng_acc_s5 <= eng_base_s4 + eng_addend_s4 + {{(BQ_ACC_W - 1) {1'b0}}, eng_neg_s4};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_valid_s5 <= 1'b0;
      eng_wb_s5    <= 1'b0;
    end else if (seq_advance) begin
      eng_valid_s5 <= eng_valid_s4;
      eng_wb_s5    <= eng_wb_s4 && !bank_hist_clear;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_last_s5  <= 1'b0;
      eng_final_s5 <= 1'b0;
      eng_sec_s5   <= ENG_SEC_FIRST;
      eng_shift_s5 <= BQ_SHIFT_RST[BQ_SHW-1:0];
    end else if (eng_load_s5) begin
      eng_last_s5  <= eng_last_s4;
      eng_final_s5 <= eng_final_s4;
      eng_sec_s5   <= eng_sec_s4;
      eng_shift_s5 <= eng_shift_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // s6: round (the constant is already in) and saturate to BDATA. The value
  // fits when every bit from BDATA-1 up is a copy of the sign.
  // ---------------------------------------------------------------------------
  wire signed [BQ_ACC_W-1:0] eng_shifted_s5 = $signed(eng_acc_s5) >>> eng_shift_s5;
  wire [BQ_ACC_W-BDATA:0] eng_top_s5 = eng_shifted_s5[BQ_ACC_W-1:BDATA-1];
  wire eng_fits_s5 = (&eng_top_s5) || !(|eng_top_s5);
  wire [BDATA-1:0] eng_y_next_s5 = eng_fits_s5 ? eng_shifted_s5[BDATA-1:0] :
      (eng_shifted_s5[BQ_ACC_W-1] ? ENG_Y_MIN : ENG_Y_MAX);
  wire eng_result_s5 = eng_valid_s5 && eng_last_s5;  // the section's sum is complete
  // The sequencer's final flag marks every slot of the cascade's last section; only its b0
  // slot carries the section output, so the cascade output is flagged with eng_result_s5.

  reg eng_sat_s6;

  always @(posedge clk) begin
    if (seq_advance && eng_result_s5) begin
      eng_y_s6 <= eng_y_next_s5;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_final_s6 <= 1'b0;
      eng_sat_s6   <= 1'b0;
      eng_wb_s6    <= 1'b0;
    end else if (seq_advance) begin
      eng_final_s6 <= eng_result_s5 && eng_final_s5;
      eng_sat_s6   <= eng_result_s5 && !eng_fits_s5;
      eng_wb_s6    <= eng_wb_s5 && !bank_hist_clear;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_sec_s6 <= ENG_SEC_FIRST;
    end else if (seq_advance && eng_result_s5) begin
      eng_sec_s6 <= eng_sec_s5;
    end
  end

  // One event per saturating result, in the cycle it leaves s6.
  assign eng_sat = eng_sat_s6 && seq_advance;

endmodule
