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
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $clk_hold_uncertainty  [get_clocks clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# Neighbouring blocks launch and capture every port on registers of clk.
# The late bound leaves them a fifth of the period. The early bound on inputs
# is their clock-to-output time, and that on outputs is the hold time of the
# capturing register.
set input_delay_max   600
set input_delay_min    50
set output_delay_max  600
set output_delay_min  -20
set port_load           4
set port_driver       BUFx2_ASAP7_75t_R

# The neighbours launch through a clock tree like this one, so their early
# inputs come no sooner than its early latency at the fast corner (262 ps
# after clock tree synthesis), rounded down. Without it, hold repair pads
# every input path by the whole tree.
set neighbour_latency_min 250

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min [expr {$input_delay_min + $neighbour_latency_min}] \
                 -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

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
