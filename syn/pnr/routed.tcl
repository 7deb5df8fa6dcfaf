source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# wires extracted by the final report
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "routed design: $spef is missing"
}
read_spef $spef
source [file join [file dirname [info script]] insertion.tcl]
