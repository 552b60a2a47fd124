source [lindex $argv 0]

# libraries, macros last
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$libs
read_lef {*}$lefs

# design
set read_options {}
foreach define $defines {
  lappend read_options -define $define
}
foreach include $includes {
  lappend read_options -include $include
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
if {[llength $keep]} {
  set_keep_hierarchy -ports {*}$keep
}
read_rtl -top $top -ignore_assertions {*}$read_options {*}$sources

# equivalence checking needs registers in their written polarity
set_design_rules -same_polarity
set_reset_inputs $reset
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_thread_count $threads

read_sdc $sdc_file
synthesize -effort high -stages $out_dir/stages

# reports
report_results > $out_dir/results.txt
report_checks -path_count 20 > $out_dir/timing.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_design_area > $out_dir/area.txt
write_netlist $out_dir/$top.v

# figures for the summary
set area 0.0
set cells 0
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
  incr cells
}
set summary [open $out_dir/summary.txt w]
puts $summary "report_slack_ps [format %.1f [worst_slack]]"
puts $summary "total_negative_slack_ps [format %.1f [total_negative_slack]]"
puts $summary "area_um2 [format %.1f $area]"
puts $summary "cells $cells"
close $summary
