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

# -----------------------------------------------------------------------------
# Design repair margins
# -----------------------------------------------------------------------------
# The design repair of this stage is the last, and detailed routing then
# lengthens some wires. With no margin an SRAM read data pin of the triple
# build ended at 0.0675 pF against its 0.064 pF limit, and the dual build's
# worst pin just over it, so this repair aims a fifth below each capacitance
# and slew limit. The margins are set here and not for the placement repair,
# where the extra buffers left the dual build's global route over capacity
# after antenna repair.
set ::env(CAP_MARGIN)  20
set ::env(SLEW_MARGIN) 20
