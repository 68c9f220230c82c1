`verilator_config
// Lint waivers of the offset and gain correction block. Every waiver states why it is safe.

// ogc_params.vh and ogc_regs.vh declare the derived values and register constants for every
// unit in one place; each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*ogc_params.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*ogc_regs.vh" -match "*"

// s_axis_tdata is byte-rounded: the pad bits above BIN are ignored by the contract and never
// stored, so at widths that are not a whole number of bytes they have no reader.
lint_off -rule UNUSEDSIGNAL -file "*ogc_top.v" -match "*s_axis_tdata*"
