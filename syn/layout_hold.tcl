# ============================================================================
# layout_hold.tcl : hold repair after clock tree synthesis
# ============================================================================

# The short register-to-register paths of the FIFOs and stages miss hold at
# the fast corner by more than the default share of added buffers can mend,
# so repair runs again with a larger share, and the new buffers are legalized.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50
detailed_placement
check_placement -verbose
