set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_file w]

# CELLS AND AREA
# Fill, decap and tap cells are counted apart from the logic.
set logic_cells 0
set physical_cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  if {[regexp {^(FILLER|DECAP|TAPCELL)} $master]} {
    incr physical_cells
  } else {
    incr logic_cells
  }
}
puts $report "cells $logic_cells"
puts $report "physical_cells $physical_cells"
close $report
report_design_area >> $report_file
set report [open $report_file a]

# ROUTING
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# SLACK PER CORNER
# The worst path of each group at one corner, in picoseconds. A corner
# without any timed path prints none.
proc worst_slack_at {corner kind} {
  set worst ""
  foreach path_end [find_timing_paths -corner $corner -path_delay $kind -group_path_count 1] {
    set slack [sta::format_time [$path_end slack] 1]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return [expr {$worst eq "" ? "none" : $worst}]
}

foreach corner $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    puts $report "slack $corner $check [worst_slack_at $corner $kind]"
  }
}
puts $report "setup_violations [sta::endpoint_violation_count max]"
puts $report "hold_violations [sta::endpoint_violation_count min]"
close $report

# WORST PATHS PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    report_checks -corner $corner -path_delay $kind -group_path_count 5 -format end \
      > $::env(REPORTS_DIR)/6_${corner}_${check}.rpt
  }
}
