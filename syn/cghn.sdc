# ============================================================================
# cghn.sdc : clock, port delays and reset timing
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# ASAP7 libraries count time in picoseconds and load in femtofarads.
# Setup carries jitter and skew variation. Hold launches and captures on
# the same edge, so no jitter applies and only skew variation is left.
set clk_period             3000
set clk_setup_uncertainty    50
set clk_hold_uncertainty     10

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Neighbours' clock
# ----------------------------------------------------------------------------

# The neighbouring blocks clock every port from registers of clk behind a
# clock tree like this one. Their clock is therefore taken to reach their
# registers when clk reaches this block's, at each corner, and port delays
# count from that time, so the tree's latency cancels on every port path.
#
# The layout names a register clock pin of this tree in CGHN_PORT_CLOCK_PIN
# and the delays are referenced to it, which follows the tree at each corner
# and is the ideal edge before the tree is built. Synthesis has no tree to
# reference and takes the virtual clock clk_io, whose delays it counts from
# the edge at the registers.
if {[info exists ::env(CGHN_PORT_CLOCK_PIN)]} {
  set port_pins [get_pins $::env(CGHN_PORT_CLOCK_PIN)]
  if {[llength $port_pins] != 1} {
    error "CGHN_PORT_CLOCK_PIN names [llength $port_pins] pins, not one"
  }
  set port_clock        clk
  set port_reference    [list -reference_pin $port_pins]
} else {
  create_clock -name clk_io -period $clk_period
  set port_clock        clk_io
  set port_reference    [list]
}

set clocks [get_clocks [lsort -unique [list clk $port_clock]]]
set_clock_uncertainty -setup $clk_setup_uncertainty $clocks
set_clock_uncertainty -hold  $clk_hold_uncertainty  $clocks

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# The late bounds leave the neighbours a fifth of the period on each side.
# The early bound on inputs is their clock-to-output time, and that on
# outputs is the hold time of their capturing register (20 ps).
set input_delay_max   600
set input_delay_min    50
set output_delay_max  600
set output_delay_min  -20
set port_load           4
set port_driver       BUFx2_ASAP7_75t_R

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock $port_clock {*}$port_reference $data_inputs
set_input_delay  -min $input_delay_min  -clock $port_clock {*}$port_reference $data_inputs
set_output_delay -max $output_delay_max -clock $port_clock {*}$port_reference [all_outputs]
set_output_delay -min $output_delay_min -clock $port_clock {*}$port_reference [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# rst_n reaches only the two stages of the reset synchronizer and is timed
# there with the port delays above. The synchronized reset then drives every
# register, and its recovery and removal are timed at their reset pins.
# The synchronizer is flat in synthesis of the full design and a module of
# its own in the layout netlist, so both names are given.
set reset_release [get_cells {u_rst_sync.sync_release_q* u_rst_sync/sync_release_q*}]

# The synchronized reset gets its buffer tree only at placement, so until then
# only data pins are timed. The layout removes this exception after floorplan.
set_false_path -from $reset_release
