# =============================================================================
# constraints.sdc : Single 450 MHz clock, port delays
# =============================================================================

set clk_period  2222
set in_max      [expr {$clk_period * 0.30}]
set in_min      [expr {$clk_period * 0.05}]
set out_max     [expr {$clk_period * 0.30}]
set out_min     [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]
# Jitter does not apply to a hold check, which launches and captures on one edge
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay  -max $in_max  -clock clk $inputs
set_input_delay  -min $in_min  -clock clk $inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# The reset port is asynchronous and enters through wz_sync_reset. A unit run sees
# the synchronized reset here instead, which is timed only in the top-level layout.
set_false_path -from [get_ports rst_n]
