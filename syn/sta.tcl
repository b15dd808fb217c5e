# =============================================================================
# sta.tcl : OpenSTA setup check of the synthesized netlist
# =============================================================================

# -----------------------------------------------------------------------------
# Libraries, netlist and constraints
# -----------------------------------------------------------------------------
set lib_root $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set build    $::env(BUILD)
set top      ksl_dual_top
if {[info exists ::env(TOP)]} {
  set top $::env(TOP)
}

read_liberty $lib_root/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty $lib_root/sg13g2_sram/lib/RM_IHPSG13_1P_64x64_c2_bm_bist_slow_1p08V_125C.lib
read_verilog $build/$top.v
link_design $top
read_sdc [file join [file dirname [info script]] ksl.sdc]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# No wire load before placement, so the slack is an optimistic bound. Fanout
# limits are left to the placement flow's buffering.
check_setup -verbose
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 3
report_check_types -max_slew -max_capacitance -violators
report_tns -digits 3
report_worst_slack -max -digits 3

if {[worst_slack -max] < 0} {
  puts "setup slack is negative"
  exit 1
}
