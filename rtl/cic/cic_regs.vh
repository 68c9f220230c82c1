// AXI4-Lite register map of the CIC decimator: offsets, field positions and limits.
// See doc/cic/spec.rst, "Register map".
localparam CIC_AXIL_AW = 12;  // byte address width of the register window
localparam CIC_AXIL_DW = 32;  // data width
localparam CIC_REG_STATUS = 12'h000;  // R, W1C: ENABLED (RO), SAT, FRAME_ERR
localparam CIC_REG_CTRL = 12'h004;  // RW: ENABLE
localparam CIC_REG_RATE = 12'h008;  // RW: decimation ratio R, only while disabled
localparam CIC_REG_SHIFT = 12'h00C;  // RW: output shift, taken at the next output frame
localparam CIC_STATUS_ENABLED = 0;  // STATUS bit: the block accepts samples
localparam CIC_STATUS_SAT = 1;  // STATUS bit: an output word saturated (sticky)
localparam CIC_STATUS_FRAME_ERR = 2;  // STATUS bit: a TLAST off channel NCH-1 (sticky)
localparam CIC_CTRL_ENABLE = 0;  // CTRL bit: enable request
localparam CIC_RATE_MIN = 2;  // smallest legal R
