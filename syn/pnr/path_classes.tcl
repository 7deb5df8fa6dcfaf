source [file join [file dirname [info script]] routed.tcl]

# worst WC setup slack and failing endpoints by where a path starts and ends
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set launch [all_registers -edge_triggered -clock_pins]
set capture [all_registers -edge_triggered -data_pins]
set scene [sta::find_scene WC]
set out [open $::env(REPORTS_DIR)/7_path_classes.txt w]
foreach {class from to} [list input_to_output $inputs $outputs input_to_register $inputs $capture \
                           register_to_output $launch $outputs register_to_register $launch $capture] {
  if { $from == {} || $to == {} } {
    puts $out "$class none"
    continue
  }
  # a path object lasts only until the next search, so its slack is read first
  set worst [find_timing_paths -from $from -to $to -path_delay max -scenes $scene]
  if { $worst == {} } {
    puts $out "$class none"
    continue
  }
  set wns [sta::time_sta_ui [[lindex $worst 0] slack]]
  set failing [find_timing_paths -from $from -to $to -path_delay max -scenes $scene \
                 -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  puts $out [format "%s wns %.1f failing_endpoints %d" $class $wns [llength $failing]]
}
close $out
