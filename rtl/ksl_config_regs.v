// =============================================================================
// ksl_config_regs.v : safety settings held as true and inverted copies
// =============================================================================

`include "ksl_defs.vh"

module ksl_config_regs (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [   `KSL_P2_N-1:0] write_en_i,
    input  wire [   `KSL_P2_N-1:0] inject_en_i,
    input  wire [            31:0] wdata_i,
    output wire [`KSL_P2_N*32-1:0] true_o,
    output wire [`KSL_P2_N*32-1:0] inv_o
);

  // ===========================================================================
  // Register table
  // ===========================================================================
  localparam integer P2_N = `KSL_P2_N;

  // Implemented bits of each register, in P2 index order
  function [31:0] implemented_bits;
    input integer index;
    begin
      if (index == `KSL_P2_CTRL) begin
        implemented_bits = 32'h0000_000F;
      end else if (index == `KSL_P2_RB_WINDOW || index == `KSL_P2_WDG_OPEN ||
                   index == `KSL_P2_WDG_CLOSE || index >= `KSL_P2_ALARM_EN0) begin
        implemented_bits = 32'hFFFF_FFFF;
      end else if (index < `KSL_P2_WIN0) begin
        implemented_bits = 32'h0000_FFFF;
      end else if (index < `KSL_P2_REACT_INT0) begin
        implemented_bits = ((index - `KSL_P2_WIN0) % 2 == 0) ? 32'hFFFF_F001 : 32'hFFFF_F000;
      end else begin
        implemented_bits = 32'h7777_7777;
      end
    end
  endfunction

  // Reset value of each register, in P2 index order
  function [31:0] reset_value;
    input integer index;
    begin
      case (index)
        `KSL_P2_CTRL:           reset_value = `KSL_RST_CTRL;
        `KSL_P2_RB_WINDOW:      reset_value = `KSL_RST_RB_WINDOW;
        `KSL_P2_DRAIN_TMO:      reset_value = `KSL_RST_DRAIN_TMO;
        `KSL_P2_HALT_TMO:       reset_value = `KSL_RST_HALT_TMO;
        `KSL_P2_SCRUB_RATE:     reset_value = `KSL_RST_SCRUB_RATE;
        `KSL_P2_SELFTEST_CFG:   reset_value = `KSL_RST_SELFTEST_CFG;
        `KSL_P2_WDG_OPEN:       reset_value = `KSL_RST_WDG_OPEN;
        `KSL_P2_WDG_CLOSE:      reset_value = `KSL_RST_WDG_CLOSE;
        `KSL_P2_REACT_INT0:     reset_value = `KSL_RST_REACT_INT0;
        `KSL_P2_REACT_INT0 + 1: reset_value = `KSL_RST_REACT_INT1;
        `KSL_P2_REACT_INT0 + 2: reset_value = `KSL_RST_REACT_INT2;
        `KSL_P2_REACT_INT0 + 3: reset_value = `KSL_RST_REACT_INT3;
        default: begin
          if (index >= `KSL_P2_ALARM_EN0) begin
            reset_value = `KSL_RST_ALARM_EN;
          end else if (index >= `KSL_P2_REACT_EXT0) begin
            reset_value = `KSL_RST_REACT_EXT;
          end else begin
            reset_value = 32'h0000_0000;
          end
        end
      endcase
    end
  endfunction

  // ===========================================================================
  // Word banks
  // ===========================================================================
  // Each copy of a word loads through its own clock gate. The gates stay
  // open during reset because the reset is synchronous. Bits that are not
  // implemented are constant, 0 in the true copy and 1 in the inverted one,
  // so the two copies of every word are bitwise complements.
  genvar gw;
  generate
    for (gw = 0; gw < P2_N; gw = gw + 1) begin : g_word
      localparam [31:0] MASK = implemented_bits(gw);
      localparam [31:0] RESET = reset_value(gw) & MASK;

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
          true_reg <= RESET;
        end else begin
          true_reg <= wdata_i & MASK;
        end
      end

      always @(posedge inv_clk) begin
        if (!rst_n) begin
          inv_reg <= ~RESET;
        end else begin
          inv_reg <= ~(wdata_i & MASK);
        end
      end

      assign true_o[gw*32+:32] = true_reg;
      assign inv_o[gw*32+:32]  = inv_reg;
    end
  endgenerate

endmodule
