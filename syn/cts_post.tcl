# =============================================================================
# cts_post.tcl : hold repair after the clock tree
# =============================================================================
# Inputs reach registers directly and, on the same nets, through combinational
# paths to outputs that have little setup slack. The resizer buffers a net for
# all of its hold-violating loads at once, so such a net is never repaired.
# Each hold-violating register input on a shared net is first given a buffer
# of its own, and the usual repair then pads that branch alone.
estimate_parasitics -placement

# -----------------------------------------------------------------------------
# Split shared nets at hold-violating endpoints
# -----------------------------------------------------------------------------
set split_count 0
set path_ends [find_timing_paths -path_delay min -group_path_count 100000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max $::env(HOLD_SLACK_MARGIN)]
foreach path_end $path_ends {
  set pin [$path_end pin]
  if {[get_property $pin direction] ne "input"} {
    continue
  }
  set net [get_nets -of_objects $pin]
  set loads [get_pins -of_objects $net -filter "direction == input"]
  if {[llength $loads] < 2} {
    continue
  }
  insert_buffer -buffer_cell sg13g2_buf_1 -load_pins [list $pin] \
    -buffer_name hold_split_$split_count -net_name hold_split_net_$split_count
  incr split_count
}
puts "Split $split_count hold-violating loads off shared nets"

# -----------------------------------------------------------------------------
# Repair and legalize
# -----------------------------------------------------------------------------
source [file join [file dirname [info script]] repair_limits.tcl]
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
