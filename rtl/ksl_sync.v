// =============================================================================
// ksl_sync.v : multi-flop synchronizer wrapper
// =============================================================================

`include "ksl_defs.vh"

module ksl_sync #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 2,
    parameter integer RESET  = 1
) (
    input  wire             clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [WIDTH-1:0] d_i,
    output wire [WIDTH-1:0] q_o
);

  // ---------------------------------------------------------------------------
  // Flop chain
  // ---------------------------------------------------------------------------
  // Behavioural flops. A library synchronizer cell can replace this body
  // without touching the users. With RESET at 0 the user clears the chain
  // through its input.
  reg [STAGES*WIDTH-1:0] chain_reg;

  generate
    if (RESET != 0) begin : g_reset
      always @(posedge clk) begin
        if (!rst_n) begin
          chain_reg <= {STAGES * WIDTH{1'b0}};
        end else begin
          chain_reg <= {chain_reg[(STAGES-1)*WIDTH-1:0], d_i};
        end
      end
    end else begin : g_free
      always @(posedge clk) begin
        chain_reg <= {chain_reg[(STAGES-1)*WIDTH-1:0], d_i};
      end
    end
  endgenerate

  assign q_o = chain_reg[STAGES*WIDTH-1-:WIDTH];

  // ---------------------------------------------------------------------------
  // Parameter check
  // ---------------------------------------------------------------------------
  generate
    if (STAGES < 2) begin : g_bad_stages
      ksl_sync_needs_two_stages u_error ();
    end
  endgenerate

endmodule
