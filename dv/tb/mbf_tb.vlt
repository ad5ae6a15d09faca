// ============================================================================
// mbf_tb.vlt : Verilator settings of the top-level testbench
// ============================================================================

`verilator_config

// Coverage is reported for the RTL only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/top/*"
