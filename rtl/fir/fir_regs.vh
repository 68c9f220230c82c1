// AXI4-Lite register map of the FIR core: offsets, field positions and response codes.
// See doc/fir/spec.rst, "Register map".
localparam FIR_AXIL_AW        = 12;        // byte address width of the register window
localparam FIR_AXIL_DW        = 32;        // data width
localparam FIR_REG_STATUS     = 12'h000;   // RO: BUSY, REJECTED
localparam FIR_REG_COMMIT     = 12'h004;   // WO: write 1 to START; reads 0
localparam FIR_REG_QOUT       = 12'h008;   // RW: shadow output shift
localparam FIR_REG_COEFF_BASE = 12'h400;   // RW: shadow tap i at FIR_REG_COEFF_BASE + 4*i
localparam FIR_STATUS_BUSY    = 0;         // STATUS bit: commit check or swap in progress
localparam FIR_STATUS_REJECTED = 1;        // STATUS bit: last checked set was over the bound
localparam FIR_COMMIT_START   = 0;         // COMMIT bit: start a commit
localparam [1:0] FIR_RESP_OKAY   = 2'b00;
localparam [1:0] FIR_RESP_SLVERR = 2'b10;
