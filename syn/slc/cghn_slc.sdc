# ============================================================================
# cghn_slc.sdc : system cache slice clock, port delays and reset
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

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# rst_n reaches only the two stages of the reset synchronizer. The
# synchronized reset drives every register, and it is buffered only at
# placement, so until then only data pins are timed.
set reset_release [get_cells {u_rst_sync.sync_release_q* u_rst_sync/sync_release_q*}]
set_false_path -from $reset_release
