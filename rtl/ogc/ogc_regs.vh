// AXI4-Lite register map of the offset and gain correction block: offsets, field positions and
// response codes. See doc/ogc/spec.rst, "Register map".
localparam OGC_AXIL_AW             = 12;        // byte address width of the register window
localparam OGC_AXIL_DW             = 32;        // data width
localparam OGC_REG_STATUS          = 12'h000;   // R, W1C: BUSY, CAL_DONE, FRAME_ERR, SAT[c]
localparam OGC_REG_CTRL            = 12'h004;   // RW: BYPASS, CAL_START, CAL_LOG2
localparam OGC_REG_COMMIT          = 12'h008;   // W: START; reads 0
localparam OGC_REG_OFFSET_BASE     = 12'h100;   // RW shadow: OFFSET[c] at base + 4*c
localparam OGC_REG_GAIN_BASE       = 12'h200;   // RW shadow: GAIN[c] at base + 4*c
localparam OGC_REG_CAL_RESULT_BASE = 12'h300;   // RO: CAL_RESULT[c] at base + 4*c
localparam OGC_STATUS_BUSY         = 0;         // STATUS bit: commit pending (read only)
localparam OGC_STATUS_CAL_DONE     = 1;         // STATUS bit: calibration results posted (W1C)
localparam OGC_STATUS_FRAME_ERR    = 2;         // STATUS bit: framing error seen (W1C)
localparam OGC_STATUS_SAT_LSB      = 8;         // STATUS bits 8+c: channel c saturated (W1C)
localparam OGC_CTRL_BYPASS         = 0;         // CTRL bit: pass x through with the width change
localparam OGC_CTRL_CAL_START      = 1;         // CTRL bit: start a calibration; reads 0
localparam OGC_CTRL_CAL_LOG2_LSB   = 8;         // CTRL bits 12:8: log2 of the samples per channel
localparam OGC_COMMIT_START        = 0;         // COMMIT bit: swap at the next frame boundary
localparam [1:0] OGC_RESP_OKAY     = 2'b00;
localparam [1:0] OGC_RESP_SLVERR   = 2'b10;
