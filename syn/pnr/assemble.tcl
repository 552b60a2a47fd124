# inputs from the environment: CORNER, LIBS, TOP_NETLIST, UNITS (instance
# netlist parasitics, with "-" for none), STANDINS, SDC_FILE, REPORT
set corner $::env(CORNER)

foreach lib $::env(LIBS) {
  read_liberty $lib
}
foreach {instance netlist parasitics} $::env(UNITS) {
  read_verilog $netlist
}
read_verilog $::env(TOP_NETLIST)
link_design bxw_top

foreach {instance netlist parasitics} $::env(UNITS) {
  if {$parasitics ne "-"} {
    read_spef -path $instance $parasitics
  }
}

source $::env(SDC_FILE)
set standins $::env(STANDINS)

# The top's own cells and nets are not laid out, so the released reset, one
# unbuffered net here, is not timed. Each unit times its rst_ni port. The raw
# reset of the slice reaches only the synchronizer, whose release is not timed.
set_false_path -from [get_cells -quiet {u_reset_sync.*}]
set_false_path -from [get_ports rst_ni]

# each unit clock pin starts a clock of its own, so that the top wire is left out
foreach {instance netlist parasitics} $::env(UNITS) {
  create_generated_clock -name clk_$instance -source [get_ports clk_i] -divide_by 1 [get_pins $instance/clk_i]
  set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_$instance]
  set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_$instance]
  if {[lsearch $standins $instance] < 0} {
    set_propagated_clock [get_clocks clk_$instance]
  } else {
    set_false_path -through [get_pins $instance/rst_ni]
  }
}

# median clock arrival of the registers of each unit
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  set arrival [get_property $pin arrival_min_rise]
  if {[string is double -strict $arrival]} {
    lappend arrivals([lindex [split $name /] 0]) [list $arrival $name]
  }
}
set medians {}
foreach {instance netlist parasitics} $::env(UNITS) {
  if {![info exists arrivals($instance)]} {
    error "assemble: no register clock pin of $instance has a clock arrival"
  }
  set sorted [lsort -real -index 0 $arrivals($instance)]
  lappend medians [list $instance {*}[lindex $sorted [expr {[llength $sorted] / 2}]]]
}

# The top tree is taken to balance the units at their median register, as a
# top tree built to each unit's measured insertion would, so each unit clock
# gets the source latency that brings its median to the latest one.
set latest [lindex [lsort -real -index 1 $medians] end]
set report [open $::env(REPORT) w]
foreach median $medians {
  lassign $median instance arrival pin
  set latency [expr {[lindex $latest 1] - $arrival}]
  set_clock_latency -source $latency [get_clocks clk_$instance]
  puts $report "insertion_ps $instance [format %.1f $arrival] [format %.1f $latency]"
}
set_clock_latency -source [lindex $latest 1] [get_clocks clk_i]

# the ports of the slice count from the same balanced insertion
set port_reference [get_pins [lindex $latest 2]]
source $::env(SDC_FILE)

foreach delay {max min} check {setup hold} {
  set ends [find_timing_paths -path_delay $delay -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    error "assemble: no $check path was timed"
  }
  puts $report "${check}_slack_ps $corner [format %.1f [get_property [lindex $ends 0] slack]]"
  foreach end $ends {
    puts $report "${check}_path $corner [format %.1f [get_property $end slack]] [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]"
  }
}
close $report
report_checks -path_delay max -group_path_count 5 -format full > $::env(REPORT).setup
report_checks -path_delay min -group_path_count 5 -format full > $::env(REPORT).hold
