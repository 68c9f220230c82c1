// AXI4-Lite register map of the lattice FIR: word addresses and field positions.
// See doc/lat/spec.rst, "Register map".
localparam LAT_AXIL_AW      = 12;         // byte address width of the register window
localparam LAT_AXIL_DW      = 32;         // data width
localparam LAT_WORD_W       = LAT_AXIL_AW - 2;  // word address width of the register port
localparam [LAT_WORD_W-1:0] LAT_WORD_STATUS = 10'h000;  // byte offset 0x000
localparam [LAT_WORD_W-1:0] LAT_WORD_COMMIT = 10'h001;  // byte offset 0x004
localparam LAT_K_IDX_W      = 5;          // stage index bits in the K window (32 stages at most)
localparam [LAT_WORD_W-LAT_K_IDX_W-1:0] LAT_K_PAGE = 5'h02;  // K[1] at byte offset 0x100
localparam LAT_STATUS_BUSY  = 0;          // STATUS bit: commit pending (read-only)
localparam LAT_STATUS_REJ   = 1;          // STATUS bit: reads 0, no check can reject
localparam LAT_STATUS_SAT   = 2;          // STATUS bit: sticky saturation, write 1 to clear
localparam LAT_COMMIT_START = 0;          // COMMIT bit: start a commit
