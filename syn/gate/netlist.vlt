// ============================================================================
// netlist.vlt  Lint waivers for the synthesized netlist
// ============================================================================

`verilator_config

// Yosys writes the netlist, so its style is not the project's
lint_off -file "*build/gate/*"

// The macro models are plain Verilog of the Liberty pins
lint_off -rule DECLFILENAME -file "*syn/macros/*"
