// =============================================================================
// wz_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package holds constants for every build and for the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/wz_pkg.sv"

// Fault source 5 (tile front) has no unit driving it in this release
lint_off -rule UNUSEDSIGNAL -file "*rtl/wz_top.sv" -match "*ctrl_src_fault_ready*"

// The depth cache and HiZ take no invalidate or HiZ-unreliable mark in this release
lint_off -rule UNUSEDSIGNAL -file "*rtl/wz_top.sv" -match "*ctrl_cache_flush_inval*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wz_top.sv" -match "*ctrl_hiz_abort_mark*"

// The byte-wide culled-sample increment is replaced by HiZ's full-width count at the top
lint_off -rule UNUSEDSIGNAL -file "*rtl/wz_top.sv" -match "*unit_ctrl_count_inc*"
