# =============================================================================
# floorplan_post.tcl : time the reset again from placement on
# =============================================================================
unset_path_exceptions -from [get_ports rst_n]
