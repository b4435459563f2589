# ============================================================================
# layout_reset.tcl : time the reset net after floorplan
# ============================================================================

unset_path_exceptions -from [get_ports rst_n]
