# =============================================================================
# grt_pre.tcl : global routing from the pin shapes
# =============================================================================
# The detailed router works out pin access again for itself. The same pass
# before global routing took 24 minutes of a three-core run for the dual
# build, so it is left out and the global router takes each pin from its
# shapes.
proc pin_access {args} {
  puts "Pin access is left to the detailed router"
}
