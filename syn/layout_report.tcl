# ============================================================================
# layout_report.tcl : routing, DRC and slack of the final layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  estimate_parasitics -placement
}

set summary [open $::env(REPORTS_DIR)/cghn_summary.txt w]
set failed 0

proc record {name value pass} {
  global summary failed
  set result [expr {$pass ? "pass" : "FAIL"}]
  if {!$pass} {
    set failed 1
  }
  puts $summary [format "%-22s %12s  %s" $name $value $result]
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with more than one pin and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
record "unrouted nets" $unrouted [expr {$unrouted == 0}]

# The router writes one "violation type" line for each DRC violation.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type} [read $channel]]
  close $channel
  record "router DRC violations" $violations [expr {$violations == 0}]
} else {
  record "router DRC violations" missing 0
}

# ----------------------------------------------------------------------------
# Hold buffers
# ----------------------------------------------------------------------------

# Hold repair names each buffer it adds holdN. The count is given, not judged.
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
}
puts $summary [format "%-22s %12s" "hold buffers" $hold_buffers]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# Every port but the clock needs its own minimum and maximum delay in the
# constraints that the layout wrote out.
set sdc_file $::env(RESULTS_DIR)/6_final.sdc
if {[file exists $sdc_file]} {
  set channel [open $sdc_file r]
  set sdc_text [read $channel]
  close $channel
  set bounds [dict create]
  foreach {line kind bound port} [regexp -all -inline -line \
      {^set_(input|output)_delay\s.*-(min|max)\s.*get_ports \{([^\}]+)\}\]} $sdc_text] {
    dict set bounds "$kind $port $bound" 1
  }
  set clock_ports [list]
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_ports [get_full_name $source]
    }
  }
  set missing 0
  foreach bterm [[ord::get_db_block] getBTerms] {
    if {[$bterm getSigType] in {POWER GROUND}} {
      continue
    }
    set name [$bterm getName]
    if {$name in $clock_ports} {
      continue
    }
    set kind [expr {[$bterm getIoType] eq "OUTPUT" ? "output" : "input"}]
    if {![dict exists $bounds "$kind $name min"] || ![dict exists $bounds "$kind $name max"]} {
      incr missing
    }
  }
  record "ports without min/max" $missing [expr {$missing == 0}]
} else {
  record "ports without min/max" missing 0
}

# ----------------------------------------------------------------------------
# Slack at each corner
# ----------------------------------------------------------------------------

# The slack-only format prints one line for each path group.
foreach corner $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    with_output_to_variable text {
      report_checks -path_delay $kind -corner $corner -format slack_only
    }
    set slacks [regexp -all -inline -line {^\S+\s+(-?[0-9.]+)\s*$} $text]
    set worst ""
    foreach {line slack} $slacks {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      record "$check slack $corner" missing 0
    } else {
      record "$check slack $corner" "$worst ps" [expr {$worst >= 0}]
    }
  }
}

# ----------------------------------------------------------------------------
# Port paths at each corner
# ----------------------------------------------------------------------------

# The neighbours' clock is the clock at the pin that the constraints reference
# their port delays to. Its latency is given, not judged. The search returns
# the worst path of each path group, so the least slack of them is taken.
set data_inputs [all_inputs -no_clocks]
foreach corner $::env(CORNERS) {
  with_output_to_variable text {
    report_arrival -scene $corner [get_pins $::env(CGHN_PORT_CLOCK_PIN)]
  }
  if {[regexp {\^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late]} {
    puts $summary [format "%-22s %12s" "port clock $corner" "$early:$late ps"]
  } else {
    record "port clock $corner" missing 0
  }
  foreach {name kind ends} [list \
      "input setup"  max [list -from $data_inputs] \
      "input hold"   min [list -from $data_inputs] \
      "output setup" max [list -to [all_outputs]] \
      "output hold"  min [list -to [all_outputs]]] {
    set worst ""
    foreach path [find_timing_paths -path_delay $kind -corner $corner {*}$ends] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      record "$name $corner" missing 0
    } else {
      set worst [format %.2f $worst]
      record "$name $corner" "$worst ps" [expr {$worst >= 0}]
    }
  }
}

puts $summary [expr {$failed ? "layout: FAILED" : "layout: met"}]
close $summary
