// =============================================================================
// wz_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package holds constants for every build and for the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/wz_pkg.sv"
