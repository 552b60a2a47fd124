set block [ord::get_db_block]
set dbu [$block getDefUnits]

# cells and area without fill and tap cells
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# a signal net with two or more pins and no wire is unrouted
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

set figures [open $::env(REPORTS_DIR)/block_checks.txt w]
puts $figures "cells $cells"
puts $figures "area_um2 [format %.1f $area]"
foreach corner $::env(CORNERS) {
  puts $figures "setup_slack_ps $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $figures "hold_slack_ps $corner [format %.1f [worst_slack -min -corner $corner]]"
}
puts $figures "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $figures "unrouted_net $name"
}
close $figures

# worst paths of each corner, for the designers
set paths $::env(REPORTS_DIR)/block_paths.rpt
close [open $paths w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 3 -format full >> $paths
  }
}
