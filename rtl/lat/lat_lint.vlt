`verilator_config
// Lint waivers of the lattice FIR. Every waiver states why it is safe.

// lat_params.vh and lat_regs.vh declare the derived values and register constants for every
// unit in one place; each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*lat_params.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*lat_regs.vh" -match "*"
