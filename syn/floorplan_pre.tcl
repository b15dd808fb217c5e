# =============================================================================
# floorplan_pre.tcl : leave the unbuffered reset out of floorplan repair
# =============================================================================
# The reset fans out to every register before placement buffers it. This
# exception is removed again by floorplan_post.tcl before the constraints are
# written for placement.
set_false_path -from [get_ports rst_n]
