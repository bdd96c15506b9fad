lassign $argv out_dir top file_list sdc

set files {}
set read_options {}

# FILE LIST
# Takes plain paths, nested -f lists, +define+ and +incdir+, with // and #
# comments, as the other tools read the same lists.
proc read_file_list {path} {
  global files read_options
  set handle [open $path r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index]
    } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
      foreach name [split [string trimright $names +] +] {
        lappend read_options -define $name
      }
    } elseif {[regexp {^\+incdir\+(.+)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend read_options -include $dir
      }
    } elseif {[string match {[-+]*} $word]} {
      error "synth: unknown word $word in $path"
    } else {
      lappend files $word
    }
  }
}

# SYNTHESIS
set_thread_count $env(SYNTH_THREADS)
foreach lib $env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach pattern $env(SYNTH_DONT_USE) {
  set_dont_use $pattern
}
set_flatten_separator /
# Buffer trees on nets to four or more register and macro data pins are built
# here, not left to layout, so that the netlist's own timing report is not
# dominated by nets that no layout would leave unbuffered.
set_layout_estimate -figures {pin_trees 4}
set_design_rules -same_polarity
read_file_list $file_list
read_rtl -top $top {*}$read_options {*}$files
read_sdc $sdc
synthesize
write_netlist $out_dir/$top.v

# REPORTS
set worst $env(SYNTH_WORST)
set slack_limit $env(SYNTH_SLACK_LIMIT)
report_cell_usage > $out_dir/stat.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count $worst > $out_dir/paths.txt
report_checks -path_count $worst -format end > $out_dir/worst.txt
report_checks -slack_max $slack_limit -path_count 10000000 -format end > $out_dir/tight.txt
report_wns > $out_dir/wns.txt
report_tns > $out_dir/tns.txt

# TIMING SUMMARY
# One line per endpoint in a neutral form, so that the project's own checks
# need not read the tool's report layout.
proc read_lines {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return [split [string trim $text] "\n"]
}

# Register names lose the cell suffix that synthesis adds after a dollar sign.
proc plain_name {pin} {
  return [regsub -all {\$[^/]*} $pin {}]
}

proc endpoint_rows {path} {
  set rows {}
  foreach line [read_lines $path] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack start]} {
      lappend rows [list $slack [plain_name $start] [plain_name $endpoint]]
    } elseif {[string trim $line] ne ""} {
      error "synth: cannot read report line: $line"
    }
  }
  return $rows
}

proc unit_of {pin} {
  set path [lindex [split $pin /] 0]
  if {[string first / $pin] < 0} {
    return port
  }
  return [regsub {\[\d+\]$} $path {}]
}

set worst_rows [endpoint_rows $out_dir/worst.txt]
set tight_rows [endpoint_rows $out_dir/tight.txt]
if {[llength $worst_rows] == 0} {
  error "synth: no timed endpoint in the report"
}
set wns [lindex [read_lines $out_dir/wns.txt] 0]
set tns [lindex [read_lines $out_dir/tns.txt] 0]

set estimate_rows {}
foreach line [read_lines $out_dir/estimate.txt] {
  if {[regexp {^Path from (\S+) to (\S+): .* slack (\S+)$} $line -> start endpoint slack]} {
    set start [plain_name $start]
    set endpoint [plain_name $endpoint]
    lappend estimate_rows [format "%10.1f  %-40s  %s  ->  %s" $slack [unit_of $endpoint] $start $endpoint]
  }
}

set handle [open $out_dir/timing.txt w]
puts $handle "TIMING"
puts $handle "corner slow"
puts $handle "libraries [join [lmap lib $env(SYNTH_LIBS) {file tail $lib}] { }]"
puts $handle "worst_slack [lindex $wns end]"
puts $handle "total_negative_slack [lindex $tns end]"
puts $handle "endpoints_under_limit [llength $tight_rows] (slack under $slack_limit ps)"
puts $handle ""
puts $handle "WORST ENDPOINTS"
puts $handle "Slack of the netlist as written, with its buffer trees and wires estimated from"
puts $handle "the cell area, before placement."
puts $handle [format "%10s  %-40s  %s" slack unit "startpoint -> endpoint"]
foreach row $worst_rows {
  lassign $row slack start endpoint
  puts $handle [format "%10.1f  %-40s  %s  ->  %s" $slack [unit_of $endpoint] $start $endpoint]
}
puts $handle ""
puts $handle "LAYOUT ESTIMATE"
puts $handle "Latest path of each kind with the buffers, clock tree and wires that layout"
puts $handle "is expected to add."
puts $handle [format "%10s  %-40s  %s" slack unit "startpoint -> endpoint"]
foreach row $estimate_rows {
  puts $handle $row
}
puts $handle ""
puts $handle "ENDPOINTS UNDER THE LIMIT BY UNIT"
puts $handle [format "%8s  %10s  %-40s  %s" count worst unit "startpoint -> endpoint of the worst"]
set by_unit [dict create]
foreach row $tight_rows {
  lassign $row slack start endpoint
  set unit [unit_of $endpoint]
  if {![dict exists $by_unit $unit]} {
    dict set by_unit $unit [list 0 $slack $start $endpoint]
  }
  set entry [dict get $by_unit $unit]
  lset entry 0 [expr {[lindex $entry 0] + 1}]
  if {$slack < [lindex $entry 1]} {
    set entry [list [lindex $entry 0] $slack $start $endpoint]
  }
  dict set by_unit $unit $entry
}
foreach unit [lsort [dict keys $by_unit]] {
  lassign [dict get $by_unit $unit] count slack start endpoint
  puts $handle [format "%8d  %10.1f  %-40s  %s  ->  %s" $count $slack $unit $start $endpoint]
}
close $handle
