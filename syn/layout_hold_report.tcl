# ============================================================================
# layout_hold_report.tcl : hold ends and hold buffers by path kind
# ============================================================================

# The caller names the saved step in CGHN_HOLD_STAGE (a results file without
# its extension) and the report in CGHN_HOLD_REPORT. CGHN_HOLD_CORNER picks
# another corner than the fast one.
source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(CGHN_HOLD_STAGE)
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]
estimate_parasitics -placement

set corner  [expr {[info exists ::env(CGHN_HOLD_CORNER)] ? $::env(CGHN_HOLD_CORNER) : {BC}}]
set margin  $::env(HOLD_SLACK_MARGIN)
set report  [open $::env(CGHN_HOLD_REPORT) w]

# ----------------------------------------------------------------------------
# Kinds of pins
# ----------------------------------------------------------------------------

set input_ports [dict create]
foreach port [all_inputs] {
  dict set input_ports [get_full_name $port] 1
}
set output_ports [dict create]
foreach port [all_outputs] {
  dict set output_ports [get_full_name $port] 1
}
set async_pins [dict create]
foreach pin [all_registers -async_pins] {
  dict set async_pins [get_full_name $pin] 1
}

proc start_kind {pin} {
  global input_ports
  if {[dict exists $input_ports [get_full_name $pin]]} {
    return input
  }
  set cell [get_cells -of_objects $pin]
  if {[string match fake* [get_property $cell ref_name]]} {
    return macro
  }
  return register
}

proc end_kind {pin} {
  global output_ports async_pins
  set name [get_full_name $pin]
  if {[dict exists $output_ports $name]} {
    return output
  }
  if {[dict exists $async_pins $name]} {
    return removal
  }
  set cell [get_cells -of_objects $pin]
  if {[string match fake* [get_property $cell ref_name]]} {
    return macro
  }
  return register
}

# ----------------------------------------------------------------------------
# Hold ends
# ----------------------------------------------------------------------------

# One path per end, the one of least slack, so each end is counted once with
# the start point of that path.
set ends [find_timing_paths -path_delay min -corner $corner \
  -group_path_count 10000000 -endpoint_path_count 1 -slack_max $margin]

set kinds [list]
set bins [dict create]
foreach end $ends {
  set slack [get_property $end slack]
  set kind "[start_kind [get_property $end startpoint]] [end_kind [get_property $end endpoint]]"
  if {$kind ni $kinds} {
    lappend kinds $kind
    dict set bins $kind [dict create failing 0 tns 0.0 under 0 short 0.0 worst $slack]
  }
  set bin [dict get $bins $kind]
  dict incr bin under
  dict set bin short [expr {[dict get $bin short] + $slack - $margin}]
  if {$slack < 0} {
    dict incr bin failing
    dict set bin tns [expr {[dict get $bin tns] + $slack}]
  }
  if {$slack < [dict get $bin worst]} {
    dict set bin worst $slack
  }
  dict set bins $kind $bin
}

puts $report "stage $stage, corner $corner, hold margin $margin ps"
puts $report [format "%-10s %-10s %10s %12s %12s %12s %10s" \
  start end "ends < 0" "TNS ps" "ends < marg" "short ps" "worst ps"]
set total [dict create failing 0 tns 0.0 under 0 short 0.0]
foreach kind [lsort $kinds] {
  set bin [dict get $bins $kind]
  puts $report [format "%-10s %-10s %10d %12.1f %12d %12.1f %10.1f" \
    {*}$kind [dict get $bin failing] [dict get $bin tns] \
    [dict get $bin under] [dict get $bin short] [dict get $bin worst]]
  foreach key {failing under} {
    dict incr total $key [dict get $bin $key]
  }
  foreach key {tns short} {
    dict set total $key [expr {[dict get $total $key] + [dict get $bin $key]}]
  }
}
puts $report [format "%-21s %10d %12.1f %12d %12.1f" all \
  [dict get $total failing] [dict get $total tns] \
  [dict get $total under] [dict get $total short]]

# Ends by slack, to tell the ends that only the margin sends to repair
set edges [list -1000000 -100 -50 -20 0 $margin]
set counts [lrepeat [expr {[llength $edges] - 1}] 0]
foreach end $ends {
  set slack [get_property $end slack]
  for {set index 1} {$index < [llength $edges]} {incr index} {
    if {$slack < [lindex $edges $index]} {
      lset counts [expr {$index - 1}] [expr {[lindex $counts [expr {$index - 1}]] + 1}]
      break
    }
  }
}
puts $report "ends by hold slack at $corner"
for {set index 1} {$index < [llength $edges]} {incr index} {
  puts $report [format "  %8s to %4s ps %10d" [lindex $edges [expr {$index - 1}]] \
    [lindex $edges $index] [lindex $counts [expr {$index - 1}]]]
}

# ----------------------------------------------------------------------------
# Clock latency
# ----------------------------------------------------------------------------

with_output_to_variable latency {
  report_clock_latency -corner $corner
}
puts $report "clock latency at $corner"
puts $report $latency

# ----------------------------------------------------------------------------
# Hold buffers
# ----------------------------------------------------------------------------

# Hold repair names each buffer it adds holdN. Each is counted with the kind
# of the path of least hold slack through its output. Where that would take
# longer than CGHN_HOLD_SECONDS, every Nth buffer is counted instead.
set budget [expr {[info exists ::env(CGHN_HOLD_SECONDS)] ? $::env(CGHN_HOLD_SECONDS) : 1200}]
set buffers [list]
foreach inst [[ord::get_db_block] getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    lappend buffers [$inst getName]
  }
}

proc buffer_kind {name} {
  global corner
  set pin [get_pins $name/Y]
  set path [lindex [find_timing_paths -path_delay min -corner $corner -through $pin] 0]
  if {$path eq ""} {
    return "unconstrained -"
  }
  return "[start_kind [get_property $path startpoint]] [end_kind [get_property $path endpoint]]"
}

set buffer_kinds [dict create]
set counted 0
set stride 1
set begin [clock milliseconds]
for {set index 0} {$index < [llength $buffers]} {incr index $stride} {
  dict incr buffer_kinds [buffer_kind [lindex $buffers $index]]
  incr counted
  if {$counted == 100} {
    set spent [expr {([clock milliseconds] - $begin) / 1000.0}]
    set needed [expr {$spent * [llength $buffers] / 100.0}]
    set stride [expr {max(1, int(ceil($needed / $budget)))}]
  }
}
puts $report "hold buffers [llength $buffers], counted $counted (every ${stride}th after the first 100)"
foreach kind [lsort [dict keys $buffer_kinds]] {
  puts $report [format "  %-10s %-10s %10d" {*}$kind [dict get $buffer_kinds $kind]]
}

close $report
