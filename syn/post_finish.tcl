# Flow hook after the final report: time the routed design
source [file join [file dirname [info script]] corner_slack.tcl]
akm_corner_slack finish
