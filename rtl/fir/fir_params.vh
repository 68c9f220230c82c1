// Derived values of the FIR core, included in the body of every unit that takes the
// six core parameters (N, BIN, BCOEFF, BACC, BOUT, L). See doc/fir/spec.rst, "Parameters".
localparam FIR_P         = (L > 0) ? (N + L - 1) / L : 1;  // passes per output (L = 0 reaches the elaboration check)
localparam FIR_R         = N - (FIR_P - 1) * L;      // lanes busy in the last pass, 1..L
localparam FIR_SW        = 8 * ((BIN + 7) / 8);      // s_axis_tdata width
localparam FIR_MW        = 8 * ((BOUT + 7) / 8);     // m_axis_tdata width
localparam FIR_QW        = $clog2(BACC);             // QOUT field width
localparam FIR_AW        = $clog2(N);                // sample buffer address width
localparam FIR_PW        = (FIR_P > 1) ? $clog2(FIR_P) : 1;  // pass index width
localparam FIR_PROD_W    = BIN + BCOEFF;             // full-precision product width
localparam FIR_TREE_ST   = (L == 1) ? 0 : ((L <= 4) ? 1 : 2);  // adder-tree stages
localparam FIR_K         = 6 + FIR_TREE_ST;          // latency beyond the P passes
localparam FIR_QOUT_RST  = (BIN + BCOEFF - 1 > BOUT) ? (BIN + BCOEFF - 1 - BOUT) : 0;
