# One clock at 480 MHz; ASAP7 times are in picoseconds
current_design $::env(DESIGN_NAME)

set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port delays refer to a virtual clock that stands for the neighbouring
# blocks' flops. Those hang off the same tree, so their edge is late by its
# insertion delay, about 150 to 280 ps in these units after CTS. Without this
# every input fails hold against our own late clock. It is a source latency
# because the flow propagates every clock after CTS, which drops an ideal one.
set neighbour_latency 200
create_clock -name io_clock -period $clk_period
set_clock_latency -source $neighbour_latency [get_clocks io_clock]
set_clock_uncertainty 50 [get_clocks io_clock]

# Before CTS our own flops get the same insertion delay as an ideal latency,
# so both ends of a port path are late by the same amount. The flow
# propagates the core clock after CTS, which replaces this with the real tree.
set_clock_latency $neighbour_latency [get_clocks core_clock]

# Neighbouring blocks register their side of every port: 30% of the cycle
# outside at most, and at least 5% so hold is checked against a real edge
set non_clock_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [expr {$clk_period * 0.30}] -clock io_clock $non_clock_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock io_clock $non_clock_inputs
set_output_delay -max [expr {$clk_period * 0.30}] -clock io_clock [all_outputs]
set_output_delay -min [expr {$clk_period * 0.05}] -clock io_clock [all_outputs]
