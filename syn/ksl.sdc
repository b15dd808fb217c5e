# =============================================================================
# ksl.sdc : 96 MHz clock and port constraints
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 10.417
create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# Neighbouring logic is given a fifth of the period on either side of every
# port, and the reset is timed like any other synchronous input.
set io_delay_max [expr {0.2 * $clk_period}]
set io_delay_min 0.0
set data_inputs  [all_inputs -no_clocks]

set_input_delay  -clock clk -max $io_delay_max $data_inputs
set_input_delay  -clock clk -min $io_delay_min $data_inputs
set_output_delay -clock clk -max $io_delay_max [all_outputs]
set_output_delay -clock clk -min $io_delay_min [all_outputs]

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 [all_outputs]
