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
    sta::redirect_string_begin
    report_arrival -scene WC -digits 3 $pin
    set arrival [sta::redirect_string_end]
    if { ![regexp {\(clk \^\) r [-0-9.]+:([-0-9.]+)} $arrival -> delay] } {
      error "insertion: no rising clock arrival at [get_full_name $pin]"
    }
    lappend delays $delay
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
