# =============================================================================
# ksl_gate_release.sby : release only after agreement, commit gate
# =============================================================================
[tasks]
prove
full
cover

[options]
prove: mode prove
full: mode prove
cover: mode cover
# One step per clock cycle. The full-size induction closes at 7 steps, and
# depth 8 keeps one spare step inside the run's time limit.
prove: depth 10
full: depth 8
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices
full: smtbmc bitwuzla

[script]
prove: read_slang -D KSL_FORMAL_SMALL -I . ksl_clock_gate.v ksl_gate_fifo.v ksl_gate_fetch.v ksl_gate_hold.v ksl_gate_reads.v ksl_commit_gate.v ksl_gate_release.sv
cover: read_slang -D KSL_FORMAL_SMALL -I . ksl_clock_gate.v ksl_gate_fifo.v ksl_gate_fetch.v ksl_gate_hold.v ksl_gate_reads.v ksl_commit_gate.v ksl_gate_release.sv
full: read_slang -I . ksl_clock_gate.v ksl_gate_fifo.v ksl_gate_fetch.v ksl_gate_hold.v ksl_gate_reads.v ksl_commit_gate.v ksl_gate_release.sv
prep -top ksl_gate_release
flatten
formalff -declockgate

[files]
../rtl/include/ksl_defs.vh
../rtl/include/ksl_seq.vh
../rtl/ksl_clock_gate.v
../rtl/ksl_gate_fifo.v
../rtl/ksl_gate_fetch.v
../rtl/ksl_gate_hold.v
../rtl/ksl_gate_reads.v
../rtl/ksl_commit_gate.v
ksl_gate_release.sv
