# =============================================================================
# ksl_log_once.sby : logged accesses replayed once, I/O log
# =============================================================================
[tasks]
prove
full
cover

[options]
prove: mode prove
full: mode prove
cover: mode cover
# one step per clock cycle
prove: depth 8
full: depth 8
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices
full: smtbmc bitwuzla

[script]
prove: read_slang -D KSL_FORMAL_SMALL -I . ksl_clock_gate.v ksl_io_log.v ksl_log_once.sv
cover: read_slang -D KSL_FORMAL_SMALL -I . ksl_clock_gate.v ksl_io_log.v ksl_log_once.sv
full: read_slang -I . ksl_clock_gate.v ksl_io_log.v ksl_log_once.sv
prep -top ksl_log_once
flatten
formalff -declockgate

[files]
../rtl/include/ksl_defs.vh
../rtl/include/ksl_seq.vh
../rtl/ksl_clock_gate.v
../rtl/ksl_io_log.v
ksl_log_once.sv
