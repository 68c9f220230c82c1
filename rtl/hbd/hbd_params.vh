// Derived values of the half-band decimator, included in the body of every unit that takes the
// six block parameters (NT, BIN, BCOEFF, BACC, BOUT, L). See doc/hbd/spec.rst, "Parameters".
// Values that an illegal set would make negative or zero are clamped, so that elaboration
// reaches the named check in hbd_top instead of failing on a width first.
localparam HBD_K        = (NT >= 3) ? (NT + 1) / 4 : 1;          // unique (programmable) taps
localparam HBD_KC       = (HBD_K >= 2) ? HBD_K : 2;              // K for widths, at least 2
localparam HBD_P        = (L > 0) ? (HBD_K + L - 1) / L : 1;     // passes per output
localparam HBD_R        = HBD_K - (HBD_P - 1) * L;               // lanes busy in the last pass
localparam HBD_EVEN_N   = 2 * HBD_KC;                            // even-phase buffer slots
localparam HBD_EW       = $clog2(HBD_EVEN_N);                    // even-buffer address width
localparam HBD_OW       = $clog2(HBD_KC);                        // odd-line address width
localparam HBD_PW       = (HBD_P > 1) ? $clog2(HBD_P) : 1;       // pass index width
localparam HBD_QW       = (BACC > 1) ? $clog2(BACC) : 1;         // QOUT field width
localparam HBD_SW       = 8 * ((BIN + 7) / 8);                   // s_axis_tdata width
localparam HBD_MW       = 8 * ((BOUT + 7) / 8);                  // m_axis_tdata width
localparam HBD_XW       = BIN + 1;                               // pre-added sample pair
localparam HBD_PROD_W   = HBD_XW + BCOEFF;                       // full-precision product
localparam HBD_NSUM     = L + 1;                                 // addends: lane sums, centre
localparam HBD_TREE_ST  = (HBD_NSUM <= 1) ? 0 : (HBD_NSUM <= 4) ? 1 : (HBD_NSUM <= 16) ? 2 : 3;
localparam HBD_LAT_K    = 6 + HBD_TREE_ST;                       // latency beyond the P passes
localparam HBD_CENTRE_LOG2 = (BCOEFF >= 2) ? BCOEFF - 2 : 0;     // centre tap 1/2 in tap LSBs
localparam HBD_BOUND_LOG2  = (BACC > BIN) ? BACC - BIN : 1;      // accept iff S < 2^(BACC-BIN)
localparam HBD_QOUT_RST = (BIN + BCOEFF - 1 > BOUT) ? (BIN + BCOEFF - 1 - BOUT) : 0;
