// =============================================================================
// ksl_clock_gate.v : latch-based clock gate wrapper
// =============================================================================

`include "ksl_defs.vh"

module ksl_clock_gate (
    input  wire clk_i,
    input  wire en_i,
    output wire clk_o
);

`ifdef KSL_ASIC

  // ---------------------------------------------------------------------------
  // Library cell
  // ---------------------------------------------------------------------------
  sg13g2_lgcp_1 u_cell (
      .CLK (clk_i),
      .GATE(en_i),
      .GCLK(clk_o)
  );

`else

  // ---------------------------------------------------------------------------
  // Simulation model
  // ---------------------------------------------------------------------------
  // The enable latch is transparent while the clock is low, so a change of
  // en_i in the high phase cannot glitch the gated clock.
  reg enable_latch;

  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk_i) begin
      enable_latch = en_i;
    end
  end
  /* verilator lint_on LATCH */

  assign clk_o = clk_i & enable_latch;

`endif

endmodule
