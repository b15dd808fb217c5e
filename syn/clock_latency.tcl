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
source [file join [file dirname [info script]] register_latency.tcl]
set figures [register_latency]
foreach corner {slow fast} {
  puts [format "latency %-4s mean %.3f min %.3f max %.3f ns over %d clock pins" $corner \
    [dict get $figures $corner mean] [dict get $figures $corner min] \
    [dict get $figures $corner max] [dict get $figures count]]
}

# -----------------------------------------------------------------------------
# Reference register of the port delays
# -----------------------------------------------------------------------------
set references {}
foreach line [split [read [open $results/4_cts.sdc r]] "\n"] {
  if {[regexp -- {-reference_pin \[get_pins \{([^\}]*)\}\]} $line -> name]} {
    lappend references $name
  }
}
foreach name [lsort -unique $references] {
  set pin [get_pins $name]
  puts [format "reference %s slow %.3f fast %.3f ns" $name \
    [get_property $pin arrival_max_rise] [get_property $pin arrival_min_rise]]
}

report_clock_latency -clock clk -scenes slow
report_clock_latency -clock clk -scenes fast
