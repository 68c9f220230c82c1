// Derived values of the biquad cascade, included in the body of every unit that takes the seven
// block parameters (NSEC, BIN, BCOEFF, BDATA, BACC, BOUT, L). See doc/bq/spec.rst, "Parameters".
// Values that an illegal set would make negative are clamped, so that elaboration reaches the
// named check in bq_top instead of failing on a width first.
localparam BQ_GMAX       = (L > 0 && NSEC > 0) ? (NSEC + L - 1) / L : 1;  // sections per engine, most
localparam BQ_GW         = (BQ_GMAX > 1) ? $clog2(BQ_GMAX) : 1;  // section index inside an engine
localparam BQ_SECIDX_W   = (NSEC > 1) ? $clog2(NSEC) : 1;        // section index of the cascade
localparam BQ_CNT_W      = 4;                                    // SECTIONS and G counts, 0..15
localparam BQ_SW         = 8 * ((BIN + 7) / 8);                  // s_axis_tdata width
localparam BQ_MW         = 8 * ((BOUT + 7) / 8);                 // m_axis_tdata width
localparam BQ_SHW        = (BACC > 1) ? $clog2(BACC) : 1;        // SHIFT field width
localparam BQ_FRAC       = (BCOEFF > 2) ? BCOEFF - 2 : 0;        // coefficient fraction bits F
localparam BQ_SHIFT_RST  = BQ_FRAC;                              // SHIFT reset: unity scale
localparam BQ_ALIGN      = (BDATA > BIN) ? BDATA - BIN : 0;      // input shift onto the data format
localparam BQ_ODROP      = (BDATA > BOUT) ? BDATA - BOUT : 0;    // bits the output round drops
localparam BQ_ACC_W      = BACC + 1;                             // accumulator with the rounding constant
localparam BQ_PROD_W     = BDATA + BCOEFF;                       // full-precision product
localparam BQ_BLO_W      = BCOEFF / 2;                           // low coefficient part, unsigned
localparam BQ_BHI_W      = BCOEFF - BQ_BLO_W;                    // high coefficient part, signed
localparam BQ_PLO_W      = BDATA + BQ_BLO_W + 1;                 // signed x unsigned partial product
localparam BQ_PHI_W      = BDATA + BQ_BHI_W;                     // signed x signed partial product
localparam BQ_NCOEF      = 5;                                    // coefficients (slots) per section
localparam BQ_SLOT_W     = 3;                                    // slot index width
localparam BQ_PHYS       = L * BQ_GMAX;                          // section places in the active bank
// Slots of a section in issue order: the freshest operand last.
localparam [BQ_SLOT_W-1:0] BQ_SLOT_B2 = 3'd0;
localparam [BQ_SLOT_W-1:0] BQ_SLOT_B1 = 3'd1;
localparam [BQ_SLOT_W-1:0] BQ_SLOT_A2 = 3'd2;
localparam [BQ_SLOT_W-1:0] BQ_SLOT_A1 = 3'd3;
localparam [BQ_SLOT_W-1:0] BQ_SLOT_B0 = 3'd4;
// Coefficients in register order (COEFF[s][c]).
localparam BQ_C_B0       = 0;
localparam BQ_C_B1       = 1;
localparam BQ_C_B2       = 2;
localparam BQ_C_A1       = 3;
localparam BQ_C_A2       = 4;
// State arrays, all flops, and their limit.
localparam BQ_SHADOW_BITS = NSEC * BQ_NCOEF * BCOEFF;            // shadow coefficients
localparam BQ_ACTIVE_BITS = BQ_PHYS * BQ_NCOEF * BCOEFF;         // active coefficients
localparam BQ_HIST_BITS   = 2 * (BQ_GMAX + 1) * BDATA;           // one engine's history
localparam BQ_ARRAY_MAX   = 4096;
