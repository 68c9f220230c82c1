`verilator_config
// Lint waivers of the FIR core. Every waiver states why it is safe.

// fir_params.vh and fir_regs.vh declare the derived values and register constants for every
// unit in one place; each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*fir_params.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*fir_regs.vh" -match "*"
