// ============================================================================
// lint/verilator.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package defines widths for every unit; a build that leaves an option
// out does not use all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/mbf_pkg.sv"

// Behavioral SRAM models are simulation models and keep the macros' full pin
// lists, most of which the wrappers tie off.
lint_off -rule UNUSEDSIGNAL -file "*dv/models/*"
lint_off -rule UNDRIVEN -file "*dv/models/*"
lint_off -rule MULTIDRIVEN -file "*dv/models/*"
