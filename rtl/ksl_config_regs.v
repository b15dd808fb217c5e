// =============================================================================
// ksl_config_regs.v : safety settings held as true and inverted copies
// =============================================================================

`include "ksl_defs.vh"

module ksl_config_regs #(
    parameter [`KSL_P2_N*32-1:0] MASK  = {(`KSL_P2_N * 32) {1'b1}},
    parameter [`KSL_P2_N*32-1:0] RESET = {(`KSL_P2_N * 32) {1'b0}}
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [   `KSL_P2_N-1:0] write_en_i,
    input  wire [   `KSL_P2_N-1:0] inject_en_i,
    input  wire [            31:0] wdata_i,
    output wire [`KSL_P2_N*32-1:0] true_o,
    output wire [`KSL_P2_N*32-1:0] inv_o
);

  localparam integer P2_N = `KSL_P2_N;

  // ===========================================================================
  // Word banks
  // ===========================================================================
  // Each copy of a word loads through its own clock gate. The gates stay
  // open during reset because the reset is synchronous. Bits that are not
  // implemented are constant, 0 in the true copy and 1 in the inverted one,
  // so the two copies of every word are bitwise complements. A word without
  // a stored bit has neither flops nor gates.
  genvar gw;
  generate
    for (gw = 0; gw < P2_N; gw = gw + 1) begin : g_word
      localparam [31:0] WORD_MASK = MASK[gw*32+:32];
      localparam [31:0] WORD_RESET = RESET[gw*32+:32] & WORD_MASK;

      if (WORD_MASK == 32'd0) begin : g_empty
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_enables = write_en_i[gw] | inject_en_i[gw];
        /* verilator lint_on UNUSEDSIGNAL */

        assign true_o[gw*32+:32] = 32'h0000_0000;
        assign inv_o[gw*32+:32]  = 32'hFFFF_FFFF;
      end else begin : g_stored
        wire        true_clk;
        wire        inv_clk;
        reg  [31:0] true_reg;
        reg  [31:0] inv_reg;

        ksl_clock_gate u_true_gate (
            .clk_i(clk),
            .en_i (~rst_n | write_en_i[gw]),
            .clk_o(true_clk)
        );

        ksl_clock_gate u_inv_gate (
            .clk_i(clk),
            .en_i (~rst_n | write_en_i[gw] | inject_en_i[gw]),
            .clk_o(inv_clk)
        );

        always @(posedge true_clk) begin
          if (!rst_n) begin
            true_reg <= WORD_RESET;
          end else begin
            true_reg <= wdata_i & WORD_MASK;
          end
        end

        always @(posedge inv_clk) begin
          if (!rst_n) begin
            inv_reg <= ~WORD_RESET;
          end else begin
            inv_reg <= ~(wdata_i & WORD_MASK);
          end
        end

        assign true_o[gw*32+:32] = true_reg;
        assign inv_o[gw*32+:32]  = inv_reg;
      end
    end
  endgenerate

endmodule
