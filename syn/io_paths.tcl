# =============================================================================
# io_paths.tcl : combinational input-to-output paths of a netlist
# =============================================================================
yosys -import

set lib_root $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set build    $::env(BUILD)
set top      ksl_dual_top
if {[info exists ::env(TOP)]} {
  set top $::env(TOP)
}

read_liberty -lib $lib_root/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -lib $lib_root/sg13g2_sram/lib/RM_IHPSG13_1P_64x64_c2_bm_bist_slow_1p08V_125C.lib
read_verilog $build/$top.v
hierarchy -top $top

# -----------------------------------------------------------------------------
# Storage cells end a path
# -----------------------------------------------------------------------------
# Flops, latches, the clock gate and the SRAM macro are removed, so that the
# input cone of an output port holds only combinational cells.
delete t:sg13g2_df* t:sg13g2_sdf* t:sg13g2_dl* t:sg13g2_lgcp* t:sg13g2_slgcp* t:RM_IHPSG13*

# -----------------------------------------------------------------------------
# Input ports in the cone of each output port
# -----------------------------------------------------------------------------
proc read_list {file} {
  set handle [open $file r]
  set names {}
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^\S+/(\S+)$} $line -> name]} {
      lappend names $name
    }
  }
  close $handle
  return $names
}

set scratch $build/io_paths.tmp
tee -q -o $scratch select -list o:*
set report [open $build/io_paths.txt w]
foreach out [lsort [read_list $scratch]] {
  tee -q -o $scratch select -list w:$out %ci* i:* %i
  set sources [lsort [read_list $scratch]]
  if {[llength $sources] > 0} {
    puts $report "$out <- [join $sources { }]"
  }
}
close $report
file delete $scratch
