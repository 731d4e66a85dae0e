// ============================================================================
// tb_coverage.vlt  Leave testbench code out of line coverage
// ============================================================================

`verilator_config

// Coverage is reported for rtl/ alone, and counters in the testbench classes
// and the DDR5 model run every cycle, so they are left out. The cover points
// of dv/cover keep their counters.
coverage_off -file "*dv/env/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/ddr5/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/common/*"
