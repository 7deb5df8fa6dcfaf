# Clock insertion delays and the port clock reference. The SDC sources this
# file for clock_reference_pin; the latency and unit reports use the rest.

# rising clock arrival at a clock pin at one corner, as {early late}
proc clock_arrival { pin scene } {
  sta::redirect_string_begin
  report_arrival -scene $scene -digits 3 $pin
  set arrival [sta::redirect_string_end]
  if { ![regexp {\(clk \^\) r ([-0-9.]+):([-0-9.]+)} $arrival -> early late] } {
    error "insertion: no rising clock arrival at [get_full_name $pin] at $scene"
  }
  return [list $early $late]
}

# rising clock arrival at every flop and macro clock pin, late analysis at WC
proc clock_insertion_delays {} {
  set delays {}
  foreach pin [get_pins -of_objects [get_cells *] -filter "is_clock==1"] {
    if { [get_property $pin direction] != "input" } {
      continue
    }
    if { [get_property [get_cells -of_objects $pin] is_clock_gate] } {
      continue
    }
    lappend delays [lindex [clock_arrival $pin WC] 1]
  }
  if { [llength $delays] == 0 } {
    error "insertion: no clock sinks"
  }
  return [lsort -real $delays]
}

proc median { values } {
  set count [llength $values]
  set middle [expr { $count / 2 }]
  if { $count % 2 } {
    return [lindex $values $middle]
  }
  return [expr { ([lindex $values [expr { $middle - 1 }]] + [lindex $values $middle]) / 2.0 }]
}

proc insertion_line { delays } {
  format "insertion WC sinks %d min %.1f median %.1f max %.1f" [llength $delays] \
    [lindex $delays 0] [median $delays] [lindex $delays end]
}

# the clock pins a reference may be chosen from, as a dictionary of full
# name to pin: the clock inputs of the edge-triggered registers
proc reference_candidates {} {
  set candidates [dict create]
  foreach cell [all_registers -edge_triggered] {
    foreach pin [get_pins -of_objects $cell -filter "is_clock==1"] {
      if { [get_property $pin direction] == "input" } {
        dict set candidates [get_full_name $pin] $pin
      }
    }
  }
  if { [dict size $candidates] == 0 } {
    error "clock reference: no register clock pins"
  }
  return $candidates
}

# the reference recorded for this unit and size, or "" if none
proc recorded_reference {} {
  set table [open $::env(CLOCK_REFERENCE_FILE)]
  set name ""
  foreach line [split [read $table] "\n"] {
    if { [lindex $line 0] == $::env(DESIGN_NICKNAME) } {
      set name [lindex $line 1]
    }
  }
  close $table
  return $name
}

# the pin the port delays are measured from (see constraint.sdc)
proc clock_reference_pin {} {
  set candidates [reference_candidates]
  set name [recorded_reference]
  if { $name == "" } {
    if { $::env(CLOCK_REFERENCE_REQUIRED) } {
      error "no clock reference for $::env(DESIGN_NICKNAME) in $::env(CLOCK_REFERENCE_FILE);\
        run make latency"
    }
    set name [lindex [lsort [dict keys $candidates]] 0]
    puts "clock reference for $::env(DESIGN_NICKNAME): $name (first flop by name, none recorded)"
  }
  if { ![dict exists $candidates $name] } {
    error "clock reference $name of $::env(DESIGN_NICKNAME) is no register clock pin of the netlist"
  }
  return [dict get $candidates $name]
}

# the candidate whose WC late arrival is nearest the median of all sinks,
# the first by name among equals
proc median_reference { delays } {
  set target [median $delays]
  set best ""
  set best_distance 0
  dict for {name pin} [reference_candidates] {
    set distance [expr { abs([lindex [clock_arrival $pin WC] 1] - $target) }]
    if { $best == "" || $distance < $best_distance ||
         ($distance == $best_distance && [string compare $name $best] < 0) } {
      set best $name
      set best_distance $distance
    }
  }
  return $best
}
