# Figures of the finished layout, one "name value" a line, for syn/pnr/report.py
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set out [open $::env(REPORTS_DIR)/6_figures.rpt w]

# AREA
set die [$block getDieArea]
set core [$block getCoreArea]
puts $out [format "die_width_um %.3f" [expr {double([$die dx]) / $dbu}]]
puts $out [format "die_height_um %.3f" [expr {double([$die dy]) / $dbu}]]
puts $out [format "core_area_um2 %.1f" \
  [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]]

# CELLS
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set physical 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getName] in $physical_only} {
    incr physical
    continue
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "physical_cells $physical"
puts $out [format "cell_area_um2 %.1f" [expr {$cell_area / $dbu / $dbu}]]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $out "unrouted_nets $unrouted"

# TIMING
foreach corner $::env(CORNERS) {
  puts $out [format "setup_slack_ps_$corner %.1f" [worst_slack -max -corner $corner]]
  puts $out [format "hold_slack_ps_$corner %.1f" [worst_slack -min -corner $corner]]
  report_checks -path_delay max -corner $corner -group_path_count 20 -endpoint_path_count 1 \
    > $::env(REPORTS_DIR)/6_paths_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 20 -endpoint_path_count 1 \
    > $::env(REPORTS_DIR)/6_paths_hold_$corner.rpt
}
puts $out "setup_violations [sta::endpoint_violation_count max]"
puts $out "hold_violations [sta::endpoint_violation_count min]"
close $out
