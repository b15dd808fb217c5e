# =============================================================================
# ksl_log_once.sby : logged accesses replayed once, I/O log
# =============================================================================
[tasks]
bmc

[options]
mode bmc
# bounded, two steps per clock cycle: 8 cycles
depth 17
multiclock on

[engines]
abc bmc3

[script]
read_slang -I . ksl_clock_gate.v ksl_io_log.v ksl_log_once.sv
prep -top ksl_log_once

[files]
../rtl/include/ksl_defs.vh
../rtl/include/ksl_seq.vh
../rtl/ksl_clock_gate.v
../rtl/ksl_io_log.v
ksl_log_once.sv
