# =============================================================================
# gls_netlist.tcl : flat netlist of library functions for Verilator
# =============================================================================
yosys -import

set lib_root $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set netlist  $::env(NETLIST)
set output   $::env(OUTPUT)
set top      $::env(TOP)

# -----------------------------------------------------------------------------
# Cells from their Liberty functions, the SRAM macro from its model
# -----------------------------------------------------------------------------
# Yosys does not read the clock gate's state table, so that cell comes from a
# model of its own.
read_verilog [file join [file dirname [info script]] sg13g2_lgcp_1.v]
read_liberty -ignore_miss_func $lib_root/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
read_liberty -lib $lib_root/sg13g2_sram/lib/RM_IHPSG13_1P_64x64_c2_bm_bist_typ_1p20V_25C.lib
read_verilog $netlist
hierarchy -check -top $top
yosys proc

# -----------------------------------------------------------------------------
# Signals the dual harness reads inside the design
# -----------------------------------------------------------------------------
# Each is taken from the Q pins of the registers that drive it in the RTL,
# whose instance names the layout keeps with the cell type of synthesis
# appended ($_DFF_P_, $_SDFF_PN0_). Bits are listed from bit 0 up.
set probes {}
if {$top eq "ksl_dual_top"} {
  set probes {
    mismatch_valid {u_compare.mm_valid_o}
    rollback_busy  {u_rollback.busy_o}
    mismatch_code  {
      u_compare.mm_code_o[0] u_compare.mm_code_o[1] u_compare.mm_code_o[2]
      u_compare.mm_code_o[3] u_compare.mm_code_o[4] u_compare.mm_code_o[5]
      u_compare.mm_code_o[6]
    }
  }
}

yosys cd $top
foreach {probe registers} $probes {
  set bits {}
  foreach register $registers {
    set pattern "[string map {[ \\[ ] \\]} $register]\\\$_*"
    set nets [tee -q -s result.string select -list c:$pattern %co:+\[Q\] w:* %i]
    set nets [lsearch -all -inline -not [split [string trim $nets] "\n"] ""]
    if {[llength $nets] != 1} {
      error "register $register of $probe not found on one net"
    }
    set bits [linsert $bits 0 "\\[lindex [split [lindex $nets 0] /] end]"]
  }
  if {$bits eq [list "\\$probe"]} {
    continue
  }
  add -wire $probe [llength $bits]
  connect -set $probe [join $bits ,]
}
yosys cd ..

flatten
opt_clean
write_verilog -noattr $output
