# =============================================================================
# clock_latency.tcl : insertion delay per corner after the clock tree
# =============================================================================
# Run by openroad with RESULTS_DIR, PLATFORM_DIR and the flow's library lists
# in the environment, as the pnr-latency target sets them.
set results $::env(RESULTS_DIR)

define_corners slow fast
foreach corner {slow fast} {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/4_cts.odb
read_sdc $results/4_cts.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement

# -----------------------------------------------------------------------------
# Latency at every register clock pin
# -----------------------------------------------------------------------------
# The late arrival over both corners is the slow corner's, and the early one
# the fast corner's.
set sum(slow) 0.0
set sum(fast) 0.0
set low(slow) 1e9
set low(fast) 1e9
set high(slow) -1e9
set high(fast) -1e9
set count 0
foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock"] {
  set arrival(slow) [get_property $pin arrival_max_rise]
  set arrival(fast) [get_property $pin arrival_min_rise]
  if {$arrival(slow) eq "" || $arrival(fast) eq ""} {
    continue
  }
  foreach corner {slow fast} {
    set sum($corner) [expr {$sum($corner) + $arrival($corner)}]
    set low($corner) [expr {min($low($corner), $arrival($corner))}]
    set high($corner) [expr {max($high($corner), $arrival($corner))}]
  }
  incr count
}
if {$count == 0} {
  error "no register clock pin with a clock arrival"
}
foreach corner {slow fast} {
  puts [format "latency %-4s mean %.3f min %.3f max %.3f ns over %d clock pins" \
    $corner [expr {$sum($corner) / $count}] $low($corner) $high($corner) $count]
}
report_clock_latency -clock clk -scenes slow
report_clock_latency -clock clk -scenes fast
