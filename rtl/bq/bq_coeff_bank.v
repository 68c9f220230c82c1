// Active bank of the biquad cascade: coefficients, SHIFT values and SECTIONS, copied from the
// shadow in one cycle on a swap and held otherwise. The copy redistributes the sections: engine e
// keeps sections e*G .. e*G+G-1 of the new G in its own places. Per engine a read port gives the
// coefficient and the shift of its issued slot, through multiplexers on the registered slot.
module bq_coeff_bank #(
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
    input  wire [                                  NSEC*5*BCOEFF-1:0] regs_shadow_coeff,
    input  wire [                              NSEC*$clog2(BACC)-1:0] regs_shadow_shift,
    input  wire [                                                3:0] regs_shadow_sections,
    input  wire [                                                3:0] cc_group,
    input  wire                                                       cc_swap,
    // issued slot of each engine: section in the engine's group (BQ_GW bits) and slot
    input  wire [L*((((NSEC+L-1)/L)>1)?$clog2((NSEC+L-1)/L) : 1)-1:0] seq_sec_s1,
    input  wire [                                            L*3-1:0] seq_slot_s1,
    // read ports and the active configuration
    output wire [                                       L*BCOEFF-1:0] bank_coeff_s1,
    output wire [                                 L*$clog2(BACC)-1:0] bank_shift_s1,
    output wire                                                       bank_g1,
    output reg  [                                              L-1:0] bank_eng_used,
    output reg  [L*((((NSEC+L-1)/L)>1)?$clog2((NSEC+L-1)/L) : 1)-1:0] bank_eng_last_sec,
    output reg  [                                              L-1:0] bank_eng_final,
    output wire                                                       bank_hist_clear
);

  `include "bq_params.vh"

  // Active SECTIONS and G: the testbench's observation points.
  reg [3:0] bank_sections;
  reg [3:0] bank_group;

  // Per-engine view of a configuration (S sections, G per engine): used, last section, final.
  // n_e = min(G, S - e*G) sections for e*G < S.
  function [BQ_GW+1:0] bank_eng_info;
    input [3:0] sections;
    input [3:0] group;
    input integer engine;
    integer sec_int;
    integer grp_int;
    integer n_sec;
    reg [BQ_GW-1:0] last_sec;
    begin
      sec_int = {28'd0, sections};
      grp_int = {28'd0, group};
      n_sec   = sec_int - engine * grp_int;
      if (n_sec > grp_int) begin
        n_sec = grp_int;
      end
      last_sec = n_sec[BQ_GW-1:0] - 1'b1;
      if (n_sec > 0) begin
        bank_eng_info = {(sec_int <= (engine + 1) * grp_int) ? 1'b1 : 1'b0, 1'b1, last_sec};
      end else begin
        bank_eng_info = {1'b0, 1'b0, {BQ_GW{1'b0}}};
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration registers, loaded on a swap.
  // ---------------------------------------------------------------------------
  assign bank_hist_clear = cc_swap && (regs_shadow_sections != bank_sections);

  genvar eng_idx;
  genvar sec_idx;
  genvar grp_idx;
  generate
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin : g_eng_info
      localparam [3:0] NSEC_CNT = NSEC[3:0];
      localparam [3:0] GMAX_CNT = BQ_GMAX[3:0];
      localparam [BQ_GW+1:0] INFO_RST = bank_eng_info(NSEC_CNT, GMAX_CNT, eng_idx);
      reg [BQ_GW+1:0] bank_info_next;
      integer grp;
      always @(*) begin
        bank_info_next = INFO_RST;
        for (grp = 1; grp <= BQ_GMAX; grp = grp + 1) begin
          if (cc_group == grp[3:0]) begin
            bank_info_next = bank_eng_info(regs_shadow_sections, grp[3:0], eng_idx);
          end
        end
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_eng_final[eng_idx] <= INFO_RST[BQ_GW+1];
          bank_eng_used[eng_idx] <= INFO_RST[BQ_GW];
          bank_eng_last_sec[eng_idx*BQ_GW+:BQ_GW] <= INFO_RST[BQ_GW-1:0];
        end else if (cc_swap) begin
          bank_eng_final[eng_idx] <= bank_info_next[BQ_GW+1];
          bank_eng_used[eng_idx] <= bank_info_next[BQ_GW];
          bank_eng_last_sec[eng_idx*BQ_GW+:BQ_GW] <= bank_info_next[BQ_GW-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_sections <= NSEC[3:0];
      bank_group    <= BQ_GMAX[3:0];
    end else if (cc_swap) begin
      bank_sections <= regs_shadow_sections;
      bank_group    <= cc_group;
    end
  end

  assign bank_g1 = (bank_group == 4'd1);

  // ---------------------------------------------------------------------------
  // Active coefficients and shifts, one place per (engine, section of its group).
  // Place (e, j) takes shadow section e*g+j for the new G = g; a candidate past
  // NSEC is zero. Loads only on a swap.
  // ---------------------------------------------------------------------------
  wire [BQ_PHYS*BQ_NCOEF*BCOEFF-1:0] bank_active_coef;
  wire [         BQ_PHYS*BQ_SHW-1:0] bank_active_shift;

  generate
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin : g_eng
      for (sec_idx = 0; sec_idx < BQ_GMAX; sec_idx = sec_idx + 1) begin : g_place
        localparam PLACE = eng_idx * BQ_GMAX + sec_idx;
        wire [BQ_NCOEF*BCOEFF-1:0] bank_cand_coef   [1:BQ_GMAX];
        wire [         BQ_SHW-1:0] bank_cand_shift  [1:BQ_GMAX];
        reg  [BQ_NCOEF*BCOEFF-1:0] bank_next_coef;
        reg  [         BQ_SHW-1:0] bank_next_shift;
        reg  [BQ_NCOEF*BCOEFF-1:0] bank_place_coef;
        reg  [         BQ_SHW-1:0] bank_place_shift;
        for (grp_idx = 1; grp_idx <= BQ_GMAX; grp_idx = grp_idx + 1) begin : g_cand
          localparam SRC = eng_idx * grp_idx + sec_idx;
          if (sec_idx < grp_idx && SRC < NSEC) begin : g_src
            assign bank_cand_coef[grp_idx] =
                regs_shadow_coeff[SRC*BQ_NCOEF*BCOEFF+:BQ_NCOEF*BCOEFF];
            assign bank_cand_shift[grp_idx] = regs_shadow_shift[SRC*BQ_SHW+:BQ_SHW];
          end else begin : g_none
            assign bank_cand_coef[grp_idx]  = {(BQ_NCOEF * BCOEFF) {1'b0}};
            assign bank_cand_shift[grp_idx] = BQ_SHIFT_RST[BQ_SHW-1:0];
          end
        end
        integer grp;
        always @(*) begin
          bank_next_coef  = {(BQ_NCOEF * BCOEFF) {1'b0}};
          bank_next_shift = BQ_SHIFT_RST[BQ_SHW-1:0];
          for (grp = 1; grp <= BQ_GMAX; grp = grp + 1) begin
            if (cc_group == grp[3:0]) begin
              bank_next_coef  = bank_cand_coef[grp];
              bank_next_shift = bank_cand_shift[grp];
            end
          end
        end
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            bank_place_coef  <= {(BQ_NCOEF * BCOEFF) {1'b0}};
            bank_place_shift <= BQ_SHIFT_RST[BQ_SHW-1:0];
          end else if (cc_swap) begin
            bank_place_coef  <= bank_next_coef;
            bank_place_shift <= bank_next_shift;
          end
        end
        assign bank_active_coef[PLACE*BQ_NCOEF*BCOEFF+:BQ_NCOEF*BCOEFF] = bank_place_coef;
        assign bank_active_shift[PLACE*BQ_SHW+:BQ_SHW] = bank_place_shift;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read ports. The slot picks the coefficient (b2, b1, a2, a1, b0 in issue
  // order); section j picks the place. Indices past the group read zero.
  // ---------------------------------------------------------------------------
  localparam BANK_CAND = 1 << BQ_GW;  // section-index values each multiplexer decodes

  generate
    for (eng_idx = 0; eng_idx < L; eng_idx = eng_idx + 1) begin : g_port
      wire [BQ_GW-1:0] bank_sec = seq_sec_s1[eng_idx*BQ_GW+:BQ_GW];
      wire [BQ_SLOT_W-1:0] bank_slot = seq_slot_s1[eng_idx*BQ_SLOT_W+:BQ_SLOT_W];
      wire [BQ_NCOEF*BCOEFF-1:0] bank_cand_place[0:BANK_CAND-1];
      wire [BQ_SHW-1:0] bank_cand_shift[0:BANK_CAND-1];
      wire [BQ_NCOEF*BCOEFF-1:0] bank_sel_place;
      reg [BCOEFF-1:0] bank_port_coef;
      for (sec_idx = 0; sec_idx < BANK_CAND; sec_idx = sec_idx + 1) begin : g_cand
        if (sec_idx < BQ_GMAX) begin : g_place
          assign bank_cand_place[sec_idx] =
              bank_active_coef[(eng_idx*BQ_GMAX+sec_idx)*BQ_NCOEF*BCOEFF+:BQ_NCOEF*BCOEFF];
          assign bank_cand_shift[sec_idx] =
              bank_active_shift[(eng_idx*BQ_GMAX+sec_idx)*BQ_SHW+:BQ_SHW];
        end else begin : g_none
          assign bank_cand_place[sec_idx] = {(BQ_NCOEF * BCOEFF) {1'b0}};
          assign bank_cand_shift[sec_idx] = BQ_SHIFT_RST[BQ_SHW-1:0];
        end
      end
      assign bank_sel_place = bank_cand_place[bank_sec];
      always @(*) begin
        case (bank_slot)
          BQ_SLOT_B2: bank_port_coef = bank_sel_place[BQ_C_B2*BCOEFF+:BCOEFF];
          BQ_SLOT_B1: bank_port_coef = bank_sel_place[BQ_C_B1*BCOEFF+:BCOEFF];
          BQ_SLOT_A2: bank_port_coef = bank_sel_place[BQ_C_A2*BCOEFF+:BCOEFF];
          BQ_SLOT_A1: bank_port_coef = bank_sel_place[BQ_C_A1*BCOEFF+:BCOEFF];
          BQ_SLOT_B0: bank_port_coef = bank_sel_place[BQ_C_B0*BCOEFF+:BCOEFF];
          default:    bank_port_coef = {BCOEFF{1'b0}};
        endcase
      end
      assign bank_coeff_s1[eng_idx*BCOEFF+:BCOEFF] = bank_port_coef;
      assign bank_shift_s1[eng_idx*BQ_SHW+:BQ_SHW] = bank_cand_shift[bank_sec];
    end
  endgenerate

endmodule
