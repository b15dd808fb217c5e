# =============================================================================
# cts_post.tcl : hold repair after the clock tree
# =============================================================================
# Every input reaches its registers about one clock insertion delay too early
# for hold. The resizer pads a net once at its driver, behind the input
# buffer, for all of its hold-violating loads together. An input that also
# reaches an output combinationally has a load with little setup slack, so
# there each hold-violating register input is first given a buffer of its own
# and padded alone.
estimate_parasitics -placement

# -----------------------------------------------------------------------------
# Inputs with a combinational path to an output
# -----------------------------------------------------------------------------
# The flow sources this file inside a procedure, so the cache is global.
array set ::through_ports {}
proc reaches_output {port} {
  set name [get_full_name $port]
  if {![info exists ::through_ports($name)]} {
    set paths [find_timing_paths -from $port -to [all_outputs] -path_delay max]
    set ::through_ports($name) [expr {[llength $paths] > 0}]
  }
  return $::through_ports($name)
}

# -----------------------------------------------------------------------------
# Split hold-violating loads of those inputs
# -----------------------------------------------------------------------------
# Endpoints and start points are read out first, because every later path
# search frees the path ends of the one before.
set path_ends [find_timing_paths -path_delay min -group_path_count 100000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -slack_max $::env(HOLD_SLACK_MARGIN)]
set endpoints {}
foreach path_end $path_ends {
  set pin [$path_end pin]
  set start [lindex [[$path_end path] pins] end]
  if {[get_property $pin direction] eq "input" && [$start is_top_level_port]} {
    lappend endpoints $pin $start
  }
}

set split_count 0
foreach {pin start} $endpoints {
  if {![reaches_output $start]} {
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
set through_count 0
foreach {name reaches} [array get ::through_ports] {
  incr through_count $reaches
}
puts "Inputs with a path to an output: $through_count of [array size ::through_ports] checked"
puts "Split $split_count hold-violating loads off their nets"

# -----------------------------------------------------------------------------
# Repair and legalize
# -----------------------------------------------------------------------------
# Where an input reaches an output, hold is first repaired within the setup
# slack, which pads each split-off load behind its own buffer. That pass is
# slow (half of the dual build's endpoints in 12 minutes), so it is run only
# then. The rest of the hold repair may cost setup slack, and setup is
# repaired again after it.
estimate_parasitics -placement
repair_timing_helper -setup
if {$through_count > 0} {
  repair_timing_helper -hold -max_buffer_percent 40
}
repair_timing_helper -hold -allow_setup_violations -max_buffer_percent 40
repair_timing_helper -setup
detailed_placement
check_placement -verbose
