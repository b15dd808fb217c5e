# =============================================================================
# cts_post.tcl : reference register and timing repair after the clock tree
# =============================================================================
# The port delays are taken from the clock edge at one register, which must
# stand for the block's insertion delay at both corners. Which register lies
# near the mean is known only once the tree exists, so it is chosen here and
# the constraints are read again before timing is repaired.
estimate_parasitics -placement
source [file join [file dirname [info script]] register_latency.tcl]
set figures [register_latency]
set mean(slow) [dict get $figures slow mean]
set mean(fast) [dict get $figures fast mean]

# -----------------------------------------------------------------------------
# Register nearest the mean at both corners
# -----------------------------------------------------------------------------
set best_pin    {}
set best_offset 1e9
foreach pin [get_pins -of_objects [all_registers -edge_triggered] -filter "is_clock"] {
  if {[string match RM_* [get_property [get_cells -of_objects $pin] ref_name]]} {
    continue
  }
  set slow [get_property $pin arrival_max_rise]
  set fast [get_property $pin arrival_min_rise]
  if {![string is double -strict $slow] || ![string is double -strict $fast]
      || abs($slow) > 1e3 || abs($fast) > 1e3} {
    continue
  }
  set offset [expr {max(abs($slow - $mean(slow)), abs($fast - $mean(fast)))}]
  if {$offset < $best_offset} {
    set best_pin    $pin
    set best_offset $offset
  }
}
if {$best_pin eq {}} {
  error "cts_post.tcl: no register clock pin with a clock arrival"
}
set ::ksl_reference_pin [get_full_name $best_pin]
puts [format "Reference register %s, slow %.3f fast %.3f ns, mean slow %.3f fast %.3f ns" \
  $::ksl_reference_pin [get_property $best_pin arrival_max_rise] \
  [get_property $best_pin arrival_min_rise] $mean(slow) $mean(fast)]

read_sdc [file join [file dirname [info script]] ksl.sdc]
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Repair and legalize
# -----------------------------------------------------------------------------
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
