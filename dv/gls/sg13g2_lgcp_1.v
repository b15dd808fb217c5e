// =============================================================================
// sg13g2_lgcp_1.v : clock-gate cell model for the Verilator netlist
// =============================================================================

module sg13g2_lgcp_1 (
    input  wire CLK,
    input  wire GATE,
    output wire GCLK
);

  // The enable latch is transparent while the clock is low
  reg enable_latch;

  /* verilator lint_off LATCH */
  always @(*) begin
    if (!CLK) begin
      enable_latch = GATE;
    end
  end
  /* verilator lint_on LATCH */

  assign GCLK = CLK & enable_latch;

endmodule
