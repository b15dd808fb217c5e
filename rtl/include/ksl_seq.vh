// =============================================================================
// ksl_seq.vh : modular order of sequence numbers
// =============================================================================
`ifndef KSL_SEQ_VH
`define KSL_SEQ_VH

`include "ksl_defs.vh"

// -----------------------------------------------------------------------------
// Sequence order
// -----------------------------------------------------------------------------
// Place KSL_SEQ_FUNCTIONS inside the module body. A Verilog-2005 function
// cannot stand at file scope, and a guard around a bare function would drop
// it from every module compiled after the first, because defines outlive the
// file.
//
// ksl_seq_older(a, b) is 1 when a is older than b, that is when b - a modulo
// 2^KSL_SEQ_W lies in 1 to 2^(KSL_SEQ_W-1) - 1.
`define KSL_SEQ_FUNCTIONS \
  function automatic ksl_seq_older; \
    input [`KSL_SEQ_W-1:0] a; \
    input [`KSL_SEQ_W-1:0] b; \
    reg [`KSL_SEQ_W-1:0] delta; \
    begin \
      delta         = b - a; \
      ksl_seq_older = (delta != {`KSL_SEQ_W{1'b0}}) && !delta[`KSL_SEQ_W-1]; \
    end \
  endfunction

`endif
