`verilator_config
// Lint waivers of the CIC decimator. Every waiver states why it is safe.

// cic_params.vh and cic_regs.vh declare the derived values and register constants for every
// unit in one place; each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*cic_params.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*cic_regs.vh" -match "*"

// A Verilog-2005 function returns through a variable named after the function; in the
// SystemVerilog checkers that include cic_params.vh Verilator reports it as hiding the function.
lint_off -rule VARHIDDEN -file "*cic_params.vh" -match "*cic_bitlen*"
lint_off -rule VARHIDDEN -file "*cic_params.vh" -match "*cic_growth*"
