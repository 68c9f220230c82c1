// AXI4-Lite register map of the biquad cascade: offsets, field positions and response codes.
// See doc/bq/spec.rst, "Register map".
localparam BQ_AXIL_AW         = 12;        // byte address width of the register window
localparam BQ_AXIL_DW         = 32;        // data width
localparam BQ_REG_STATUS      = 12'h000;   // R, W1C: BUSY, REJECTED, SAT
localparam BQ_REG_COMMIT      = 12'h004;   // W: write 1 to START; reads 0
localparam BQ_REG_SECTIONS    = 12'h008;   // RW: shadow number of active sections
localparam BQ_REG_SHIFT_BASE  = 12'h040;   // RW: shadow SHIFT[s] at BQ_REG_SHIFT_BASE + 4*s
localparam BQ_REG_COEFF_BASE  = 12'h100;   // RW: shadow COEFF[s][c] at base + 32*s + 4*c
localparam BQ_STATUS_BUSY     = 0;         // STATUS bit: commit check or swap in progress
localparam BQ_STATUS_REJECTED = 1;         // STATUS bit: the last checked set was unstable
localparam BQ_STATUS_SAT      = 2;         // STATUS bit: a saturation happened (sticky, W1C)
localparam BQ_COMMIT_START    = 0;         // COMMIT bit: start a commit
localparam BQ_SECTIONS_W      = 4;         // SECTIONS field width
localparam [1:0] BQ_RESP_OKAY   = 2'b00;
localparam [1:0] BQ_RESP_SLVERR = 2'b10;
