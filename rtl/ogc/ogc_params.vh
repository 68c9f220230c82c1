// Derived values of the offset and gain correction block, included in the body of every unit
// that takes the four block parameters (NCH, BIN, BGAIN, BOUT). See doc/ogc/spec.rst, "Parameters".
localparam OGC_SW          = 8 * ((BIN + 7) / 8);      // s_axis_tdata width
localparam OGC_MW          = 8 * ((BOUT + 7) / 8);     // m_axis_tdata width
localparam OGC_OW          = BIN + 1;                  // OFFSET width, input LSBs
localparam OGC_DW          = BIN + 2;                  // x - OFFSET, exact
localparam OGC_PW          = BIN + 2 + BGAIN;          // full-precision product width
localparam OGC_SH          = BIN + BGAIN - 2 - BOUT;   // fraction bits dropped (negative: shift left)
localparam OGC_RW          = BOUT + 4;                 // rounded value width, PW - SH
localparam OGC_CHW         = (NCH > 1) ? $clog2(NCH) : 1;  // channel counter width
localparam OGC_UNITY       = 1 << (BGAIN - 2);         // GAIN of 1.0 (BGAIN <= 24 keeps it in 32 bits)
localparam OGC_CAL_W       = BIN + 16;                 // calibration accumulator width
localparam OGC_CAL_LOG2_W  = 5;                        // CAL_LOG2 field width
localparam OGC_CAL_LOG2_MAX = 16;                      // largest CAL_LOG2: 65536 samples
localparam OGC_CAL_CNT_W   = OGC_CAL_LOG2_MAX + 1;     // per-channel sample count, 0..2^16
localparam OGC_LATENCY     = 4;                        // s_axis handshake to m_axis_tvalid, edges
localparam OGC_ARRAY_MAX   = 4096;                     // largest state array in flops, bits
// Largest state array: the calibration accumulators (BIN+16 > BIN+1, BGAIN, BIN for every legal set).
localparam OGC_ARRAY_BITS  = NCH * OGC_CAL_W;
