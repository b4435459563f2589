# ============================================================================
# synth.tcl : synthesis of one build with timing reports
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

# Words are key=value; lists are separated by spaces.
set settings [dict create threads 1 dont_use {} blackboxes {} sources {} \
                  stages {}]
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    puts stderr "synth.tcl: word without key: $word"
    exit 2
  }
  dict set settings $key $value
}
foreach key {top flist sdc out libs} {
  if {![dict exists $settings $key]} {
    puts stderr "synth.tcl: missing setting $key"
    exit 2
  }
}
set out [dict get $settings out]
file mkdir $out

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------

# Collect defines and sources of a list, nested lists included.
proc read_list {path} {
  global defines sources
  set channel [open $path r]
  set words [list]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}$line
  }
  close $channel
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      read_list [lindex $words $i]
    } elseif {[string match +define+* $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } elseif {[string match {[-+]*} $word]} {
      puts stderr "synth.tcl: option not taken in $path: $word"
      exit 2
    } else {
      lappend sources $word
    }
  }
}

set defines [list]
set sources [list]
read_list [dict get $settings flist]
lappend sources {*}[dict get $settings sources]

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------

set_thread_count [dict get $settings threads]

# The first library sets the time unit, so the macro libraries come last.
read_liberty {*}[dict get $settings libs]
if {[llength [dict get $settings dont_use]] > 0} {
  set_dont_use [dict get $settings dont_use]
}

# Registers keep their polarity, so that the equivalence check can pair them.
set_design_rules -same_polarity

set rtl_options [list -top [dict get $settings top] -ignore_assertions]
foreach define $defines {
  lappend rtl_options -define $define
}
foreach module [dict get $settings blackboxes] {
  lappend rtl_options -blackbox $module
}
read_rtl {*}$rtl_options {*}$sources

read_sdc [dict get $settings sdc]

# ----------------------------------------------------------------------------
# Synthesis and reports
# ----------------------------------------------------------------------------

if {[dict get $settings stages] ne ""} {
  synthesize -check -stages [dict get $settings stages]
} else {
  synthesize -check
}

write_netlist $out/netlist.v
report_results                                       > $out/results.rpt
report_design_area                                   > $out/area.rpt
report_cell_usage                                    > $out/cells.rpt
report_worst_slack -max                              > $out/slack.rpt
report_wns -max                                      > $out/wns.rpt
report_tns -max                                      > $out/tns.rpt
report_checks -path_delay max -group_path_count 20   > $out/timing.rpt
report_check_types -max_slew -max_capacitance -violators > $out/limits.rpt
