// =============================================================================
// wz_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package holds constants for every build and for the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/wz_pkg.sv"

// The byte-wide culled-sample increment is replaced by HiZ's full-width count at the top
lint_off -rule UNUSEDSIGNAL -file "*rtl/wz_top.sv" -match "*unit_ctrl_count_inc*"
