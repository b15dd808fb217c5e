// =============================================================================
// ksl_sync.v : multi-flop synchronizer wrapper
// =============================================================================

`include "ksl_defs.vh"

module ksl_sync #(
    parameter integer WIDTH  = 1,
    parameter integer STAGES = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] d_i,
    output wire [WIDTH-1:0] q_o
);

  // ---------------------------------------------------------------------------
  // Flop chain
  // ---------------------------------------------------------------------------
  // Behavioural flops. A library synchronizer cell can replace this body
  // without touching the users.
  reg [STAGES*WIDTH-1:0] chain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_reg <= {STAGES * WIDTH{1'b0}};
    end else begin
      chain_reg <= {chain_reg[(STAGES-1)*WIDTH-1:0], d_i};
    end
  end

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
