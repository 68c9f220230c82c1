// AXI4-Lite register map of the half-band decimator: offsets, field positions and response
// codes. See doc/hbd/spec.rst, "Register map".
localparam HBD_AXIL_AW         = 12;        // byte address width of the register window
localparam HBD_AXIL_DW         = 32;        // data width
localparam HBD_REG_STATUS      = 12'h000;   // R, W1C: BUSY, REJECTED, SAT
localparam HBD_REG_COMMIT      = 12'h004;   // W: write 1 to START; reads 0
localparam HBD_REG_QOUT        = 12'h008;   // RW: shadow output shift
localparam HBD_REG_COEFF_BASE  = 12'h400;   // RW: shadow unique tap k at base + 4*k
localparam HBD_STATUS_BUSY     = 0;         // STATUS bit: commit check or swap in progress
localparam HBD_STATUS_REJECTED = 1;         // STATUS bit: the last checked set was over the bound
localparam HBD_STATUS_SAT      = 2;         // STATUS bit: a result saturated (sticky, W1C)
localparam HBD_COMMIT_START    = 0;         // COMMIT bit: start a commit
localparam [1:0] HBD_RESP_OKAY   = 2'b00;
localparam [1:0] HBD_RESP_SLVERR = 2'b10;
