# Flow hook after synthesis: time the netlist before placement
source [file join [file dirname [info script]] corner_slack.tcl]
source [file join [file dirname [info script]] worst_paths.tcl]

# The reset is still one unbuffered net of thousands of loads here, so the
# estimate covers data paths only. The exception is removed again before the
# flow writes its constraints, and layout times the reset like any input.
set_false_path -from [get_ports rst_n]
akm_corner_slack synth
akm_worst_paths synth
unset_path_exceptions -from [get_ports rst_n]
