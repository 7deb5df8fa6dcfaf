foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design syw_top
read_sdc $::env(SDC_FILE)

# units are the instances of syw_top, the link ports and guards counted as one
set hierarchical {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    dict set hierarchical [get_full_name $cell] 1
  }
}

proc count {table key} {
  if {[dict exists $table $key]} {
    return [dict get $table $key]
  }
  return 0
}

proc unit_of {name} {
  set top [lindex [split $name /] 0]
  if {![dict exists $::hierarchical $top]} {
    return syw_top
  }
  regsub {^g_link\[[0-9]+\]\.} $top {} unit
  return $unit
}

set report [open $::env(UNIT_REPORT) w]

# cells and macros
set cells {}
set flops {}
set macros {}
set instances {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  set unit [unit_of $name]
  set ref [get_property $cell ref_name]
  dict incr cells $unit
  dict set instances $unit [lindex [split $name /] 0] 1
  if {[string match DFF* $ref]} {
    dict incr flops $unit
  }
  if {[string match fake* $ref]} {
    dict incr macros $unit
    puts $report "macro $unit $name $ref"
  }
}
dict for {unit count} $cells {
  set copies [expr {$unit eq "syw_top" ? 1 : [dict size [dict get $instances $unit]]}]
  puts $report [format "unit %s instances %d cells %d flops %d macros %d" $unit $copies \
    $count [count $flops $unit] [count $macros $unit]]
}

# setup paths by the unit of their endpoint
set margin [expr {0.1 * [get_property [get_clocks clk] period]}]
set ends {}
set endpoints {}
set failing {}
set near {}
set negative {}
set worst {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 100000000 \
                    -endpoint_path_count 1] {
  set end [get_property $path_end endpoint]
  set unit [unit_of [get_full_name $end]]
  set slack [get_property $path_end slack]
  dict lappend ends $unit $end
  dict incr endpoints $unit
  if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
    dict set worst $unit $slack
    dict set start_of $unit [get_full_name [get_property $path_end startpoint]]
    dict set end_of $unit [get_full_name $end]
  }
  if {$slack < $margin} {
    dict incr near $unit
  }
  if {$slack < 0} {
    dict incr failing $unit
    dict set negative $unit [expr {[count $negative $unit] + $slack}]
  }
}
dict for {unit pins} $ends {
  group_path -name $unit -to $pins
  puts $report [format "timing %s endpoints %d near %d failing %d wns %.1f tns %.1f start %s end %s" \
    $unit [dict get $endpoints $unit] [count $near $unit] [count $failing $unit] \
    [dict get $worst $unit] [count $negative $unit] \
    [dict get $start_of $unit] [dict get $end_of $unit]]
}

# hold violations by unit
set hold {}
set hold_failing {}
foreach path_end [find_timing_paths -path_delay min -slack_max 0 \
                    -group_path_count 100000000 -endpoint_path_count 1] {
  set end [get_property $path_end endpoint]
  set unit [unit_of [get_full_name $end]]
  set slack [get_property $path_end slack]
  dict incr hold_failing $unit
  if {![dict exists $hold $unit] || $slack < [lindex [dict get $hold $unit] 0]} {
    dict set hold $unit [list $slack [get_full_name [get_property $path_end startpoint]] \
      [get_full_name $end]]
  }
}
dict for {unit worst_hold} $hold {
  puts $report [format "hold %s failing %d wns %.1f start %s end %s" $unit \
    [dict get $hold_failing $unit] {*}$worst_hold]
}
close $report

puts "section checks"
check_setup -verbose -unconstrained_endpoints -no_clock -loops -generated_clocks -multiple_clock
puts "section worst paths per unit"
report_checks -path_delay max -group_path_count 1 -fields {fanout slew} -digits 1
puts "section setup slack"
report_wns -max -digits 1
report_tns -max -digits 1
puts "section hold slack"
report_worst_slack -min -digits 1
puts "section end"
