# =============================================================================
# ksl.sdc : 96 MHz clock and port constraints
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Neighbour clock edge
# -----------------------------------------------------------------------------
# The neighbours' flops sit on the island's one balanced clock tree, so they
# are clocked at about the block's own insertion delay Lb, within a skew
# allowance s. Every port delay is therefore taken from the clock edge at a
# register of the block's own tree and widened by s on both sides, so that
# the neighbour's edge lies anywhere from Lb - s to Lb + s at each corner and
# each check takes its worst edge. A minimum delay of 0 ns against the
# propagated clock would model a neighbour clocked a whole insertion delay
# ahead of every flop in the block.
#
# The window is placed by a reference pin and not by the latency of a
# virtual clock, because one SDC of this OpenSTA cannot set a clock latency
# per corner, and one window covering both corners costs about 1 ns of hold
# padding on every port.
#
# Before the clock tree every register is clocked at 0 ns and the register
# named below serves. After the tree, cts_post.tcl takes the register nearest
# the mean clock latency at both corners, sets ksl_reference_pin and reads
# this file again before timing is repaired. Lb is that register's latency
# in the routed layout of the RTL last laid out, with the mean, least and
# greatest latency over every register clock pin, from the sign-off report
# of make pnr (6_ksl_signoff.rpt):
#
#   build            corner  Lb (ns)  register mean  min    max
#   ksl_dual_top     slow    1.838    1.786          1.666  2.010
#   ksl_dual_top     fast    0.859    0.833          0.780  0.923
#   ksl_dual_split   slow    1.765    1.763          1.656  1.927
#   ksl_dual_split   fast    0.832    0.835          0.790  0.912
#   ksl_triple_top   slow    1.826    1.749          1.692  1.905
#   ksl_triple_top   fast    0.863    0.826          0.796  0.888
#
# The allowance covers the block's own tree as well. With clock routing on
# Metal4 and Metal5 and buffered trunks, the routed layouts at s = 0.15 ns
# still had registers from 0.09 ns below to 0.22 ns above the reference
# register at the slow corner (dual build), and from 0.18 ns below to
# 0.16 ns above (split-lock configuration), so s is raised to 0.25 ns, which
# widens every port window on both sides.
set skew_allowance 0.25
set reference_name {u_collector.wdg_count_reg[0]}

set reference_pin {}
if {[info exists ::ksl_reference_pin]} {
  set reference_pin [get_pins $::ksl_reference_pin]
}
foreach cell [get_cells -quiet "[string map {[ ? ] ?} $reference_name]*"] {
  set clock_pin [get_pins -quiet -of_objects $cell -filter "is_clock"]
  if {$reference_pin eq {} && [string first $reference_name [get_full_name $cell]] == 0
      && [llength $clock_pin] == 1} {
    lappend reference_pin $clock_pin
  }
}

# A netlist read from Verilog keeps the brackets of a cell name escaped, so
# the pattern above finds no cell there and the register is found by the net
# that it drives.
if {$reference_pin eq {}} {
  set driver [get_pins -quiet -of_objects [get_nets -quiet $reference_name] -filter "direction == output"]
  if {[llength $driver] == 1} {
    set reference_pin [get_pins -quiet -of_objects [get_cells -of_objects $driver] -filter "is_clock"]
  }
}
if {[llength $reference_pin] != 1} {
  error "ksl.sdc: [llength $reference_pin] registers match $reference_name"
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# Neighbouring logic takes a fifth of the period on either side of every
# port, and the reset is timed like any other synchronous input.
set io_delay_max [expr {0.2 * $clk_period + $skew_allowance}]
set io_delay_min [expr {-$skew_allowance}]
set data_inputs  [all_inputs -no_clocks]

set_input_delay  -clock clk -reference_pin $reference_pin -max $io_delay_max $data_inputs
set_input_delay  -clock clk -reference_pin $reference_pin -min $io_delay_min $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin -max $io_delay_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min $io_delay_min [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
