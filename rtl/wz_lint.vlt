// =============================================================================
// wz_lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// The package holds constants for every build and for the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/wz_pkg.sv"

// The byte-wide culled-sample increment is replaced by HiZ's full-width count at the top
lint_off -rule UNUSEDSIGNAL -file "*rtl/wz_top.sv" -match "*unit_ctrl_count_inc*"

// The testbench flips the held request copies through the arbiter's own injection function
lint_off -rule MULTIDRIVEN -file "*rtl/mem/wz_mem_arb.sv" -match "*held_*_q*"

// The testbench flips the head word of a RAM FIFO through its injection function
lint_off -rule MULTIDRIVEN -file "*rtl/common/wz_fifo_ram.sv" -match "*buffer_q*"

// The testbench flips the tile-table line identity copies through the unit's injection function
lint_off -rule MULTIDRIVEN -file "*rtl/ttab/wz_ttab_lines.sv" -match "*line_key*"

// The HiZ tag injection function takes a 32-bit mask, wider than the tag of any build
lint_off -rule UNUSEDSIGNAL -file "*rtl/hiz/wz_hiz.sv" -match "*flip_mask*"

// The testbench flips the HiZ tag copies through the unit's own injection function
lint_off -rule MULTIDRIVEN -file "*rtl/hiz/wz_hiz.sv" -match "*meta_tag_*_q*"
lint_off -rule MULTIDRIVEN -file "*rtl/hiz/wz_hiz.sv" -match "*meta_tag_q*"
