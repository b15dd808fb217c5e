# =============================================================================
# register_latency.tcl : clock latency at the registers per corner
# =============================================================================
# Returns a dictionary of mean, min and max per corner and the pin count. The
# late arrival over both corners is the slow corner's, and the early one the
# fast corner's. Pins without a clock arrival of their own are left out.
proc register_latency {} {
  set figures [dict create count 0]
  foreach corner {slow fast} {
    dict set figures $corner [dict create sum 0.0 min 1e9 max -1e9]
  }
  foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock"] {
    set arrival(slow) [get_property $pin arrival_max_rise]
    set arrival(fast) [get_property $pin arrival_min_rise]
    if {![string is double -strict $arrival(slow)] || ![string is double -strict $arrival(fast)]
        || abs($arrival(slow)) > 1e3 || abs($arrival(fast)) > 1e3} {
      continue
    }
    foreach corner {slow fast} {
      dict with figures $corner {
        set sum [expr {$sum + $arrival($corner)}]
        set min [expr {min($min, $arrival($corner))}]
        set max [expr {max($max, $arrival($corner))}]
      }
    }
    dict incr figures count
  }
  set count [dict get $figures count]
  if {$count == 0} {
    error "no register clock pin with a clock arrival"
  }
  foreach corner {slow fast} {
    dict set figures $corner mean [expr {[dict get $figures $corner sum] / $count}]
  }
  return $figures
}
