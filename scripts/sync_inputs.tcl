set root $::env(SHP_ROOT)
set waiver_file $root/scripts/sync_inputs_waivers.txt

proc result {args} {
  return [yosys tee -q -s result.string {*}$args]
}

proc count {args} {
  regexp {(\d+) objects} [result select -count {*}$args] -> number
  return $number
}

# Wrappers built on shp_sync_2ff, whose own ports stay in one clock
set built_on {shp_pulse_sync shp_gray_sync shp_cdc_handshake shp_req_ack_capture shp_pulse_catch}

# Synchronizers of the design, by the wrapper they sit in: the instantiations of rtl/ times the
# generate widths of the package, so a change of either must change this table. The direct ones
# are 662 in the 40 clock slices (13 each, 1 more in each of the 38 gated slices, 6 more in each
# of the 16 COMPUTE slices, 8 more in SYS), 8 in the sequencer clock, 2 in shp_clkgen, 2 in the
# RO pre-divider, 28 in the clock monitor, 5 in always-on control, 4 in reset, 3 in DVFS, and one
# in each of the 24 domain controllers, 24 Q-Channels and 8 P-Channels.
set expected {
  direct                770
  shp_pulse_sync        8
  shp_gray_sync         13
  shp_cdc_handshake     10
  shp_req_ack_capture   18
  shp_pulse_catch       27
  shp_pulse_catch.req_i 27
}

# READ
# Synthesis reads the design with SYNTHESIS defined, and the check looks at the same logic.
cd $root
yosys read_slang -D SYNTHESIS --best-effort-hierarchy --top shp_prcm_top -f rtl/shp_prcm.f
yosys hierarchy -top shp_prcm_top

# Every instance is its own module here, named type$path
set type_of [dict create]
foreach module [split [result select -list-mod *] "\n"] {
  if {[regexp {^([A-Za-z0-9_]+)\$shp_prcm_top\.(.+)$} [string trim $module] -> type path]} {
    dict set type_of $path $type
  }
}

# FLATTEN
# The two wrappers whose first flop samples the crossing stay cells, so that their data port can
# be found. Wires and port connections collapse into the nets that the drivers' outputs name.
yosys setattr -mod -set keep_hierarchy 1 shp_sync_2ff\$* shp_pulse_catch\$*
yosys setattr -set keep 1 t:shp_sync_2ff\$* t:shp_pulse_catch\$*
yosys flatten
yosys opt_clean -purge
yosys splitnets
yosys splitnets -ports shp_prcm_top

# COUNT
set counts [dict create]
foreach key [dict keys $expected] {
  dict set counts $key 0
}
foreach cell [split [result select -list t:shp_sync_2ff\$*] "\n"] {
  set cell [string trim $cell]
  if {$cell eq ""} continue
  lassign [split $cell /] module name
  set path $name
  if {[regexp {^shp_pulse_catch\$shp_prcm_top\.(.+)$} $module -> parent]} {
    set path $parent.$name
  }
  set parent [join [lrange [split $path .] 0 end-1] .]
  set group direct
  if {[dict exists $type_of $parent] && [dict get $type_of $parent] in $built_on} {
    set group [dict get $type_of $parent]
  }
  dict incr counts $group
}
dict set counts shp_pulse_catch.req_i [count t:shp_pulse_catch\$*]

set status 0
puts "synchronizers checked, by the wrapper they sit in:"
dict for {group count} $counts {
  set want [dict get $expected $group]
  set mark [expr {$count == $want ? "" : "   expected $want"}]
  puts [format "  %-22s %4d%s" $group $count $mark]
  if {$count != $want || $count == 0} {
    set status 1
  }
}

# DRIVERS
# The data ports are d_i of shp_sync_2ff and req_i of shp_pulse_catch, which sets its flop
# asynchronously. A data bit passes when a flop, one of these wrappers, a top-level input or a
# constant drives it.
yosys select -set stage t:shp_sync_2ff\$* t:shp_pulse_catch\$* %u
yosys select -set data t:shp_sync_2ff\$* %ci1:+\[d_i\] t:shp_pulse_catch\$* %ci1:+\[req_i\] %u @stage %d
yosys select -set driver @data %ci1 @data %d
yosys select -set ok t:\$*dff* t:\$ff @stage %u %u
yosys select -set bad @driver @ok %d

# The outputs of the kept wrappers count as flops, so check that they are
yosys select -set stage_out shp_sync_2ff\$*/o:* shp_pulse_catch\$*/o:* %u
set loose [count @stage_out %ci1 @stage_out %d @ok %d]
if {[count @stage_out] == 0 || $loose > 0} {
  puts "wrapper outputs not driven by a flop: [result select -list @stage_out %ci1 @stage_out %d @ok %d]"
  set status 1
}
yosys select -set undriven @data @driver %co1 %d shp_prcm_top/i:* %d
yosys select -set hit @bad %co1 @undriven %u @data %i
yosys select -set offender @hit %co1:+\[d_i,req_i\] @stage %i

# Leave only the offenders, their data nets and drivers, so that each one is cheap to look at
yosys select -set keep @offender @hit %u @bad %u
yosys delete shp_prcm_top/t:* @keep %d
yosys opt_clean

# WAIVERS
set waivers {}
if {[file exists $waiver_file]} {
  set handle [open $waiver_file]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^\s*(#|$)} $line]} continue
    set fields [lmap field [split $line |] {string trim $field}]
    if {[llength $fields] != 3 || [lindex $fields 2] eq ""} {
      puts "malformed waiver (instance | driver file | reason): $line"
      set status 1
      continue
    }
    lappend waivers [lrange $fields 0 1]
  }
  close $handle
}

# REPORT
set open 0
set waived 0
set used {}
foreach cell [lsort [split [result select -list @offender] "\n"]] {
  set cell [string trim $cell]
  if {$cell eq ""} continue
  lassign [split $cell /] module name
  set path $name
  if {[regexp {^shp_pulse_catch\$shp_prcm_top\.(.+)$} $module -> parent]} {
    set path $parent.$name
  }
  set sources {}
  set drivers {}
  foreach driver [split [result select -list $cell %ci1:+\[d_i,req_i\] %ci1 @bad %i] "\n"] {
    set driver [string trim $driver]
    if {$driver eq ""} continue
    set text [result dump $driver]
    regexp {cell (\S+) } $text -> type
    set source ?
    set location ?
    regexp {attribute \\src "([^":]+)[^"]*"} $text -> source
    regexp {attribute \\src "([^"|]+)} $text -> location
    lappend sources $source
    lappend drivers "$type at $location"
  }
  if {[count $cell %ci1:+\[d_i,req_i\] @undriven %i] > 0} {
    lappend sources ?
    lappend drivers "no driver"
  }
  set rule ""
  foreach waiver $waivers {
    lassign $waiver pattern file
    if {[string match $pattern $path] && [llength [lsearch -all -not -exact $sources $file]] == 0} {
      set rule $waiver
      break
    }
  }
  if {$rule ne ""} {
    incr waived
    dict set used $rule 1
    continue
  }
  incr open
  puts "synchronizer input not from a flop: $path"
  foreach driver [lsort -unique $drivers] {
    puts "    driven by $driver"
  }
}

foreach waiver $waivers {
  if {![dict exists $used $waiver]} {
    puts "waiver matches nothing: [join $waiver { | }]"
    set status 1
  }
}
puts "synchronizer inputs not from a flop: $open, waived $waived"
if {$open > 0} {
  set status 1
}
exit $status
