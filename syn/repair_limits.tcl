# =============================================================================
# repair_limits.tcl : hold repair that may cost setup slack
# =============================================================================
# Every input needs about 2 ns of padding against the clock tree's insertion
# delay. Where an input also feeds a combinational path to an output, the
# resizer otherwise stops with the hold violation left in place, so hold is
# repaired even at the cost of setup slack, which the setup repair and the
# final report then show on the path to the output.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -setup {*}$args
    orfs_repair_timing_helper -hold -allow_setup_violations -max_buffer_percent 40 {*}$args
    orfs_repair_timing_helper -setup {*}$args
  }
}
