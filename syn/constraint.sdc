# One clock at 480 MHz; ASAP7 times are in picoseconds
current_design $::env(DESIGN_NAME)

set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Neighbouring blocks register their side of every port: 30% of the cycle
# outside at most, and at least 5% so hold is checked against a real edge
set non_clock_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock $non_clock_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock core_clock [all_outputs]

# The reset tree is not buffered before placement, so it is timed from CTS on
set_false_path -from [get_ports rst_n] -to [all_registers] -setup
