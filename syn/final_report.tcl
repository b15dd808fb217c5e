# =============================================================================
# final_report.tcl : per-corner slack and routing summary for pnr-check
# =============================================================================
set report_file $::env(REPORTS_DIR)/6_ksl_signoff.rpt
set out [open $report_file w]

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  set setup_ws  [sta::worst_slack -scene $corner -max]
  set setup_tns [sta::total_negative_slack -scene $corner -max]
  set hold_ws   [sta::worst_slack -scene $corner -min]
  set hold_tns  [sta::total_negative_slack -scene $corner -min]
  puts $out [format "corner %-5s setup_ws %.6f setup_tns %.6f hold_ws %.6f hold_tns %.6f" \
    $corner $setup_ws $setup_tns $hold_ws $hold_tns]
}

# -----------------------------------------------------------------------------
# Clock latency at the registers per corner
# -----------------------------------------------------------------------------
source [file join [file dirname [info script]] register_latency.tcl]
set figures [register_latency]
foreach corner {slow fast} {
  puts $out [format "latency %s mean %.3f min %.3f max %.3f pins %d" $corner \
    [dict get $figures $corner mean] [dict get $figures $corner min] \
    [dict get $figures $corner max] [dict get $figures count]]
}

# Reference register and the spread around it
set reference_name [reference_pin_name $::env(RESULTS_DIR)/6_1_fill.sdc]
set reference      [pin_latency $reference_name]
foreach corner {slow fast} {
  puts $out [format "reference %s latency %.3f min %.3f max %.3f pin %s" $corner \
    [dict get $reference $corner] [dict get $figures $corner min] \
    [dict get $figures $corner max] $reference_name]
}

# -----------------------------------------------------------------------------
# Routed signal nets
# -----------------------------------------------------------------------------
# A net with fewer than two pins needs no wire.
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $out "nets signal $signal_nets routed $routed_nets"
puts $out "design_is_routed [design_is_routed -verbose]"

# -----------------------------------------------------------------------------
# Cells by kind
# -----------------------------------------------------------------------------
set physical_masters [find_physical_only_masters]
array set cells {logic 0 tie 0 physical 0 macro 0}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set name   [$master getName]
  if {[$master isBlock]} {
    incr cells(macro)
  } elseif {$name in $physical_masters || [string match sg13g2_fill* $name]
            || [string match sg13g2_decap* $name]} {
    incr cells(physical)
  } elseif {[string match sg13g2_tie* $name]} {
    incr cells(tie)
  } else {
    incr cells(logic)
  }
}
puts $out "cells logic $cells(logic) tie $cells(tie) physical $cells(physical) macro $cells(macro)"
close $out

# -----------------------------------------------------------------------------
# Worst paths per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -scenes $corner -path_delay $delay -group_path_count 5 \
      -fields {slew cap fanout} -digits 3 >> $report_file
  }
}

# -----------------------------------------------------------------------------
# Worst port paths per corner
# -----------------------------------------------------------------------------
# Each path shows the neighbour clock's edge with its source latency, so the
# check can confirm that the latency window survives the clock tree.
foreach corner $::env(CORNERS) {
  foreach kind {input output} {
    foreach delay {min max} {
      if {$kind eq "input"} {
        set ends [list -from [all_inputs -no_clocks]]
      } else {
        set ends [list -to [all_outputs]]
      }
      set out [open $report_file a]
      puts $out "port path $corner $kind $delay"
      close $out
      report_checks {*}$ends -scenes $corner -path_delay $delay -format full_clock \
        -digits 3 >> $report_file
      set out [open $report_file a]
      puts $out "end port path"
      close $out
    }
  }
}
