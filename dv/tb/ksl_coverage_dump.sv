// =============================================================================
// ksl_coverage_dump.sv : coverage data written when a model ends
// =============================================================================

module ksl_coverage_dump;

  import "DPI-C" function void ksl_coverage_write(input string scope);

  final ksl_coverage_write($sformatf("%m"));

endmodule

// Every module that is the top of a build
bind ksl_dual_top ksl_coverage_dump u_coverage_dump ();
bind ksl_triple_top ksl_coverage_dump u_coverage_dump ();
bind ksl_compare ksl_coverage_dump u_coverage_dump ();
bind ksl_commit_gate ksl_coverage_dump u_coverage_dump ();
bind ksl_io_log ksl_coverage_dump u_coverage_dump ();
bind ksl_shadow ksl_coverage_dump u_coverage_dump ();
bind ksl_fault_collector ksl_coverage_dump u_coverage_dump ();
bind ksl_config ksl_coverage_dump u_coverage_dump ();
bind ksl_fanout ksl_coverage_dump u_coverage_dump ();
bind ksl_rollback ksl_coverage_dump u_coverage_dump ();
bind ksl_selftest ksl_coverage_dump u_coverage_dump ();
bind ksl_voter ksl_coverage_dump u_coverage_dump ();
bind ksl_voter_restore ksl_coverage_dump u_coverage_dump ();
bind ksl_gate_skid ksl_coverage_dump u_coverage_dump ();
bind ksl_alarm_router ksl_coverage_dump u_coverage_dump ();
bind ksl_alarm_tree ksl_coverage_dump u_coverage_dump ();
bind ksl_split_port ksl_coverage_dump u_coverage_dump ();
