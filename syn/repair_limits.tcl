# =============================================================================
# repair_limits.tcl : resizer caps for the hold repair
# =============================================================================
# Every input needs about 2 ns of padding against the clock tree's insertion
# delay, which takes more buffers than the resizer's default cap of 20% of
# the instances. Hold is repaired after setup and in a bounded number of
# passes, because the last few endpoints gain nothing from further passes.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -setup {*}$args
    orfs_repair_timing_helper -hold -max_buffer_percent 40 -max_passes 6 {*}$args
  }
}
