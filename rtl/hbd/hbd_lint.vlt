`verilator_config
// Lint waivers of the half-band decimator. Every waiver states why it is safe.

// hbd_params.vh and hbd_regs.vh declare the derived values and register constants for every
// unit in one place; each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*hbd_params.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*hbd_regs.vh" -match "*"
