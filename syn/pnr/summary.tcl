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
# The worst path of each corner and check, from the extracted wires. Path
# ends give picoseconds and the corner's worst slack seconds. The recovery
# and removal checks of the reset form the asynchronous path group and are
# written apart from setup and hold. A unit with no such path would have its
# reset untimed, so its line is left out and the report fails.
proc worst_slack_ps {corner delay groups} {
  set worst {}
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                      -path_group $groups -group_path_count 1] {
    set slack [get_property $path_end slack]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

set data_groups [lmap clock [all_clocks] {get_name $clock}]
foreach corner $::env(CORNERS) {
  foreach {check delay groups} [list setup max $data_groups hold min $data_groups \
                                  recovery max asynchronous removal min asynchronous] {
    set slack [worst_slack_ps $corner $delay $groups]
    if {$slack ne {}} {
      puts $summary [format "%s_%s_slack_ps %.1f" $check $corner $slack]
      lappend group_worst($corner,$delay) $slack
    }
  }
  # Any path outside these groups shows as a line the report cannot read.
  foreach delay {max min} {
    set worst [expr {[sta::worst_slack_scene [sta::find_corner $corner] $delay] * 1e12}]
    if {![info exists group_worst($corner,$delay)]
        || abs($worst - [tcl::mathfunc::min {*}$group_worst($corner,$delay)]) > 0.05} {
      puts $summary [format "ungrouped_%s_%s_slack_ps %.1f" $corner $delay $worst]
    }
  }
}
close $summary

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      > $::env(REPORTS_DIR)/layout_paths_${corner}_${delay}.txt
  }
}
