# =============================================================================
# ksl.sdc : 96 MHz clock and port constraints
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Neighbour clock
# -----------------------------------------------------------------------------
# The neighbours' flops sit on the island's one balanced clock tree, so they
# are clocked at about the block's own insertion delay Lb, within a skew
# allowance s. Port delays are therefore taken against a virtual clock whose
# source latency spans Lb - s to Lb + s, so that every port check takes its
# worst edge. A minimum delay of 0 ns against the propagated clock would model
# a neighbour clocked a whole insertion delay ahead of every flop in the block.
#
# Lb is the mean clock latency at the block's registers in the clock tree
# report of the layout flow (4_cts), per build and corner. The latency of a
# clock cannot be set per corner in one SDC of this OpenSTA, so the window
# runs from the fast corner's Lb - s to the slow corner's Lb + s. This covers
# both corners' windows and is conservative for every check.
set skew_allowance 0.15

#                    build           slow   fast
set insertion_delay {
                     ksl_dual_top    1.55   0.72
                     ksl_triple_top  1.55   0.72
}
set design ksl_dual_top
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
foreach {name slow fast} $insertion_delay {
  if {$name eq $design} {
    set lb_slow $slow
    set lb_fast $fast
  }
}

create_clock -name neighbour_clk -period $clk_period
set_clock_latency -source -min [expr {$lb_fast - $skew_allowance}] [get_clocks neighbour_clk]
set_clock_latency -source -max [expr {$lb_slow + $skew_allowance}] [get_clocks neighbour_clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# Neighbouring logic takes a fifth of the period on either side of every
# port, and the reset is timed like any other synchronous input.
set io_delay_max [expr {0.2 * $clk_period}]
set io_delay_min 0.0
set data_inputs  [all_inputs -no_clocks]

set_input_delay  -clock neighbour_clk -max $io_delay_max $data_inputs
set_input_delay  -clock neighbour_clk -min $io_delay_min $data_inputs
set_output_delay -clock neighbour_clk -max $io_delay_max [all_outputs]
set_output_delay -clock neighbour_clk -min $io_delay_min [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
