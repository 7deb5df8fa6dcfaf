source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
source [file join [file dirname [info script]] insertion.tcl]

log_cmd estimate_parasitics -placement
set delays [clock_insertion_delays]
set reference [median_reference $delays]
set out [open $::env(REPORTS_DIR)/4_latency.txt w]
puts $out [insertion_line $delays]
puts $out [format "median %.1f" [median $delays]]
puts $out [format "reference %s %.1f" $reference \
  [lindex [clock_arrival [get_pins $reference] WC] 1]]
close $out
