# Figures of the finished layout, one per line, for the project's report.
set summary_path $::env(REPORTS_DIR)/layout_summary.txt
set summary [open $summary_path w]
set block [ord::get_db_block]

# CELLS
set cell_count 0
set macro_count 0
set physical_count 0
set cell_area 0.0
set dbu [$block getDefUnits]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if {[$master isBlock]} {
    incr macro_count
    continue
  }
  if {[$master isFiller] || [regexp {WELLTAP|SPACER|ENDCAP|ANTENNA} [$master getType]]
      || [regexp {^(TAPCELL|FILLER|DECAP)} $name]} {
    incr physical_count
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "cells $cell_count"
puts $summary "macros $macro_count"
puts $summary "physical_cells $physical_count"
puts $summary [format "cell_area_um2 %.1f" $cell_area]
puts $summary [format "die_area_um2 %.1f" $die_area]

# ROUTING
# A signal net with two or more pins and no wire is counted as unrouted.
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $summary "signal_nets $signal_nets"
puts $summary "unrouted_nets $unrouted_nets"

# TIMING
# The worst path of each corner and check, from the extracted wires. The
# timer returns seconds.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_corner $corner] $delay]
    puts $summary [format "%s_%s_slack_ps %.1f" $check $corner [expr {$slack * 1e12}]]
  }
}
close $summary

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      > $::env(REPORTS_DIR)/layout_paths_${corner}_${delay}.txt
  }
}
