# =============================================================================
# ksl_gate_release.sby : release only after agreement, commit gate
# =============================================================================
[tasks]
bmc

[options]
mode bmc
# bounded, two steps per clock cycle: 10 cycles
depth 21
multiclock on

[engines]
abc bmc3

[script]
read_slang -I . ksl_clock_gate.v ksl_gate_fifo.v ksl_gate_fetch.v ksl_gate_hold.v ksl_gate_reads.v ksl_commit_gate.v ksl_gate_release.sv
prep -top ksl_gate_release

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
