# the flow drops SDC_FILE from the environment of this step
set sdc_file [file join [file dirname [file normalize [info script]]] .. bxw.sdc]

# register clock pin of median arrival
set arrivals {}
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_min_rise]
  if {[string is double -strict $arrival]} {
    lappend arrivals [list $arrival [get_full_name $pin]]
  }
}
if {[llength $arrivals] == 0} {
  error "port_reference: no register clock pin has a clock arrival"
}
set arrivals [lsort -real -index 0 $arrivals]
set median [lindex $arrivals [expr {[llength $arrivals] / 2}]]
set port_reference [get_pins [lindex $median 1]]
puts "port_reference: port delays count from [lindex $median 1] ([format %.1f [lindex $median 0]] ps early)"
source $sdc_file

# The stock repair of the clock tree step is skipped, so that hold is
# repaired against the port delays above and not against the ideal edge.
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
