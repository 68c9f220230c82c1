// Active reflection coefficients of the lattice FIR. A commit starts a wave that copies the
// shadow K[m] into the active K[m] one stage at a time, two advancing cycles apart, at the
// pace of the wavefront, so every sample reads one set in all its stages and nothing drains.
// Read ports: each engine gets k of the stage it issues, selected by the registered index.
module lat_coeff_bank (
    clk,
    rst_n,
    regs_commit_start,
    regs_shadow_k,
    seq_advance,
    seq_stage_s0,
    bank_busy,
    bank_k_s0
);

  parameter M = 8;  // lattice stages
  parameter BIN = 16;  // input sample width, signed
  parameter BK = 16;  // reflection coefficient width, signed
  parameter GUARD = 3;  // integer headroom bits of the internal word
  parameter BOUT = 16;  // output sample width, signed
  parameter E = 1;  // stage engines

  `include "lat_params.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_commit_start;
  input wire [M*BK-1:0] regs_shadow_k;
  input wire seq_advance;
  input wire [LAT_EU*LAT_JW-1:0] seq_stage_s0;
  output reg bank_busy;
  output wire [LAT_EU*BK-1:0] bank_k_s0;

  localparam [LAT_MIW-1:0] BANK_WAVE_FIRST = 0;
  localparam BANK_WAVE_LAST_I = M - 1;
  localparam [LAT_MIW-1:0] BANK_WAVE_LAST = BANK_WAVE_LAST_I[LAT_MIW-1:0];

  // ---------------------------------------------------------------------------
  // Swap wave. The start pulse arms it at stage 1; in every advancing cycle
  // with the wave even, K[idx+1] loads at the end of the cycle; the odd cycle
  // between keeps pace with the wavefront, whose stage m+1 follows stage m by
  // two cycles. The wave ends with the load of K[M]. A stall holds it.
  // ---------------------------------------------------------------------------
  reg [LAT_MIW-1:0] bank_wave_idx;  // stage whose coefficient loads next, minus one
  reg bank_wave_odd;  // the cycle between two loads
  wire bank_wave_load = bank_busy && seq_advance && !bank_wave_odd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_busy     <= 1'b0;
      bank_wave_idx <= BANK_WAVE_FIRST;
      bank_wave_odd <= 1'b0;
    end else if (regs_commit_start) begin
      bank_busy     <= 1'b1;
      bank_wave_idx <= BANK_WAVE_FIRST;
      bank_wave_odd <= 1'b0;
    end else if (bank_busy && seq_advance) begin
      if (bank_wave_odd) begin
        bank_wave_odd <= 1'b0;
        bank_wave_idx <= bank_wave_idx + 1'b1;
      end else if (bank_wave_idx == BANK_WAVE_LAST) begin
        bank_busy <= 1'b0;
      end else begin
        bank_wave_odd <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active bank: K[m] loads only when the wave passes stage m.
  // ---------------------------------------------------------------------------
  wire [M-1:0] bank_k_load;
  wire [M*BK-1:0] bank_k_active;

  genvar stage_idx;
  generate
    for (stage_idx = 0; stage_idx < M; stage_idx = stage_idx + 1) begin : g_stage
      reg [BK-1:0] bank_k_word;
      assign bank_k_load[stage_idx] = bank_wave_load && (bank_wave_idx == stage_idx);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_k_word <= {BK{1'b0}};
        end else if (bank_k_load[stage_idx]) begin
          bank_k_word <= regs_shadow_k[stage_idx*BK+:BK];
        end
      end
      assign bank_k_active[stage_idx*BK+:BK] = bank_k_word;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read ports: candidate j of engine e is K[e*S + j + 1], zero past the group.
  // ---------------------------------------------------------------------------
  genvar eng_idx;
  genvar cand_idx;
  generate
    for (eng_idx = 0; eng_idx < LAT_EU; eng_idx = eng_idx + 1) begin : g_eng
      wire [BK-1:0] bank_cand[0:LAT_JN-1];
      for (cand_idx = 0; cand_idx < LAT_JN; cand_idx = cand_idx + 1) begin : g_cand
        if (cand_idx < LAT_S && eng_idx * LAT_S + cand_idx < M) begin : g_word
          assign bank_cand[cand_idx] = bank_k_active[(eng_idx*LAT_S+cand_idx)*BK+:BK];
        end else begin : g_zero
          assign bank_cand[cand_idx] = {BK{1'b0}};
        end
      end
      assign bank_k_s0[eng_idx*BK+:BK] = bank_cand[seq_stage_s0[eng_idx*LAT_JW+:LAT_JW]];
    end
  endgenerate

endmodule
