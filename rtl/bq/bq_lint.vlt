`verilator_config
// Lint waivers of the biquad cascade. Every waiver states why it is safe.

// bq_params.vh and bq_regs.vh declare the derived values and register constants for every unit
// in one place; each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*bq_params.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*bq_regs.vh" -match "*"

// The commit check reads only a1 and a2 of each shadow section; the b coefficients pass it by.
lint_off -rule UNUSEDSIGNAL -file "*bq_commit_check.v" -match "*regs_shadow_coeff*"
