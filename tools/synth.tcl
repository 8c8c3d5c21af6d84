# Synthesis of shp_prcm_top for ASAP7 at the slow corner, timed with syn/shp_prcm.sdc.
# Environment: SHP_ROOT, SYN_LIBS (Liberty files, sequential first), SYN_OUT (output folder).

set root $::env(SHP_ROOT)
set out  $::env(SYN_OUT)

# LIBRARIES
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}

# SOURCES
# A file of syn/asap7 with the name of an RTL file replaces it (cell wrappers
# mapped to library cells).
set sources {}
set list [open $root/rtl/shp_prcm.f]
foreach line [split [read $list] "\n"] {
  set line [string trim [string map [list {${SHP_ROOT}} $root] $line]]
  if {$line eq "" || [string match "+*" $line] || [string match "#*" $line]} continue
  set mapped $root/syn/asap7/[file tail $line]
  lappend sources [expr {[file exists $mapped] ? $mapped : $line}]
}
close $list
read_rtl -top shp_prcm_top -include $root/rtl/pkg -ignore_assertions {*}$sources

# Cell wrappers stay as instances, so the constraints can name their pins.
set_keep_hierarchy {*}$::env(SYN_KEEP)
set_thread_count [expr {[info exists ::env(SYN_THREADS)] ? $::env(SYN_THREADS) : 4}]

read_sdc $root/syn/shp_prcm.sdc

# The constraints link the design, which prints the race warnings. SYN_LINK_ONLY=1 ends the run
# there, for synth_races.py.
if {[info exists ::env(SYN_LINK_ONLY)]} {
  exit 0
}
synthesize -effort [expr {[info exists ::env(SYN_EFFORT)] ? $::env(SYN_EFFORT) : "medium"}]

# REPORTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 200 -format end > $out/worst_paths.txt
report_checks > $out/worst_path.txt
report_estimate -path_count 4 > $out/estimate.txt
# Worst setup slack per clock; slice and output clocks of the 40 slices as one group each.
set summary [open $out/clock_slack.txt w]
puts $summary [format "%-8s %12s  %s" clock slack "endpoint (startpoint)"]
foreach {name pattern} {ref_clk ref_clk sys_clk sys_clk ro_clk ro_clk ro_div ro_div pll0 pll0 pll1 pll1
                        pll2 pll2 pll3 pll3 slice* slice* gen* gen*} {
  report_checks -to [get_clocks $pattern] -path_count 1 -format end > $out/clock.txt
  set handle [open $out/clock.txt]
  set text [read $handle]
  close $handle
  if {[regexp {Endpoint (\S+), slack (\S+), from (\S+)} $text -> end slack start]} {
    puts $summary [format "%-8s %12s  %s (%s)" $name $slack $end $start]
  } else {
    puts $summary [format "%-8s %12s" $name "no path"]
  }
}
close $summary
file delete $out/clock.txt
write_netlist $out/shp_prcm_top.v
