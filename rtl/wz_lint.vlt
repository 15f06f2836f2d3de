// =============================================================================
// wz_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package holds constants for every build and for the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/wz_pkg.sv"

// The HiZ memory client has no unit behind it in this release, so its responses are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/wz_top.sv" -match "*mem_hiz_*"

// Fault sources 4 (HiZ) and 5 (tile front) have no unit driving them in this release
lint_off -rule UNUSEDSIGNAL -file "*rtl/wz_top.sv" -match "*ctrl_src_fault_ready*"

// The depth cache and HiZ take no invalidate or HiZ-unreliable mark in this release
lint_off -rule UNUSEDSIGNAL -file "*rtl/wz_top.sv" -match "*ctrl_cache_flush_inval*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/wz_top.sv" -match "*ctrl_hiz_abort_mark*"
