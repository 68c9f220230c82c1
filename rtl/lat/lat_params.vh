// Derived values of the lattice FIR, included in the body of every unit that takes the six
// block parameters (M, BIN, BK, GUARD, BOUT, E). See doc/lat/spec.rst, "Parameters".
// M and E are clamped to 1 here so that an illegal set reaches the elaboration checks of
// lat_top instead of failing on a division by zero.
localparam LAT_MC      = (M > 0) ? M : 1;
localparam LAT_EC      = (E > 0) ? E : 1;
localparam LAT_W       = BIN + GUARD;                          // internal word width
localparam LAT_S       = (LAT_MC + LAT_EC - 1) / LAT_EC;       // stages per engine, cycles per output
localparam LAT_EU      = (LAT_MC + LAT_S - 1) / LAT_S;         // engines built
localparam LAT_R       = LAT_MC - (LAT_EU - 1) * LAT_S;        // stages of the last engine, 1..S
localparam LAT_JW      = (LAT_S > 1) ? $clog2(LAT_S) : 1;      // stage index width
localparam LAT_JN      = 1 << LAT_JW;                          // stage index values a multiplexer decodes
localparam LAT_MIW     = (LAT_MC > 1) ? $clog2(LAT_MC) : 1;    // swap wave position width
localparam LAT_SW      = 8 * ((BIN + 7) / 8);                  // s_axis_tdata width
localparam LAT_MW      = 8 * ((BOUT + 7) / 8);                 // m_axis_tdata width
localparam LAT_PROD_W  = LAT_W + BK;                           // exact product width
localparam LAT_Q_W     = LAT_W + 1;                            // product >>> (BK-1): exact rounded range
localparam LAT_LATENCY = 2 * LAT_MC + 5;                       // s_axis to m_axis handshake edges, idle
localparam LAT_ARRAY_MAX = 4096;                               // bits per flop array
