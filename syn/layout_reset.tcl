# ============================================================================
# layout_reset.tcl : time the reset net after floorplan
# ============================================================================

unset_path_exceptions -from [get_cells {u_rst_sync.sync_release_q* u_rst_sync/sync_release_q*}]
