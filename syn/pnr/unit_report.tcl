source [file join [file dirname [info script]] routed.tcl]

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/7_unit_report.txt w]
puts $out "unit $::env(DESIGN_NAME) nickname $::env(DESIGN_NICKNAME)"

# cells and area
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [string match BLOCK* $type] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { $type == "CORE" || [string match CORE_TIE* $type] } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $out [format "cells %d macros %d cell_area %.1f macro_area %.1f core_area %.1f" \
  $cells $macros $cell_area $macro_area $core_area]

# timing per corner
foreach scene {WC BC} {
  set scene_object [sta::find_scene $scene]
  foreach min_max {max min} check {setup hold} {
    set wns [sta::worst_slack_scene $scene_object $min_max]
    set tns [sta::total_negative_slack_scene_cmd $scene_object $min_max]
    puts $out [format "timing %s %s wns %.2f tns %.2f" $scene $check \
      [sta::time_sta_ui $wns] [sta::time_sta_ui $tns]]
  }
}

# the port clock reference's arrival per corner (early:late), and the
# clock arrival that the timer applies to the output checks
set reference [clock_reference_pin]
set line "reference [get_full_name $reference]"
foreach scene {WC BC} {
  append line " $scene [join [clock_arrival $reference $scene] :] applied"
  set applied {}
  foreach min_max {min max} {
    foreach end [find_timing_paths -to [all_outputs] -path_delay $min_max \
                   -scenes [sta::find_scene $scene]] {
      lappend applied [format "%.1f" [sta::time_sta_ui [$end target_clk_delay]]]
    }
  }
  if { $applied == {} } {
    error "unit report: no timed output at $scene"
  }
  append line " [join [lsort -unique -real $applied] ,]"
}
puts $out $line
puts $out [insertion_line [clock_insertion_delays]]

# unrouted nets, any signal net with two or more pins and no wire
set unrouted 0
set nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
    puts $out "unrouted [$net getName]"
  }
}
puts $out "nets $nets unrouted $unrouted"

close $out

# worst path of every check and corner
set paths $::env(REPORTS_DIR)/7_unit_paths.txt
file delete $paths
foreach scene {WC BC} {
  foreach min_max {max min} {
    report_checks -path_delay $min_max -scenes [sta::find_scene $scene] \
      -fields {slew cap fanout} -digits 1 >> $paths
  }
}
