# =============================================================================
# constraints.sdc : Single 450 MHz clock, port delays
# =============================================================================

set clk_period  2222
set in_max      [expr {$clk_period * 0.30}]
set in_min      [expr {$clk_period * 0.05}]
set out_max     [expr {$clk_period * 0.30}]
set out_min     [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]

set_input_delay  -max $in_max  -clock clk $data_inputs
set_input_delay  -min $in_min  -clock clk $data_inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# The reset enters through the synchronizer wrapper, so its pin is asynchronous
set_false_path -from [get_ports rst_n]
