# =============================================================================
# repair_limits.tcl : resizer caps for the hold repair
# =============================================================================
# Every input needs about 2 ns of padding against the clock tree's insertion
# delay, which takes more buffers than the resizer's default cap of 20% of
# the instances. The iteration cap ends a pass that no longer gains.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -max_buffer_percent 40 -max_iterations 2500 {*}$args
  }
}
