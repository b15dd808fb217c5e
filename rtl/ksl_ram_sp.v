// =============================================================================
// ksl_ram_sp.v : single-port 64x64 SRAM wrapper with bit mask
// =============================================================================

`include "ksl_defs.vh"

module ksl_ram_sp (
    input  wire                        clk,
    input  wire                        en_i,
    input  wire                        we_i,
    input  wire [`KSL_SRAM_ADDR_W-1:0] addr_i,
    input  wire [`KSL_SRAM_DATA_W-1:0] wdata_i,
    input  wire [`KSL_SRAM_DATA_W-1:0] wmask_i,
    output wire [`KSL_SRAM_DATA_W-1:0] rdata_o
);

  // Read enable stays low in write cycles so that the output holds the last
  // read word and a write never passes through to rdata_o.
  wire read_enable = en_i & ~we_i;

  RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (en_i),
      .A_WEN      (we_i),
      .A_REN      (read_enable),
      .A_ADDR     (addr_i),
      .A_DIN      (wdata_i),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata_o),
      .A_BM       (wmask_i),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR({`KSL_SRAM_ADDR_W{1'b0}}),
      .A_BIST_DIN ({`KSL_SRAM_DATA_W{1'b0}}),
      .A_BIST_BM  ({`KSL_SRAM_DATA_W{1'b0}})
  );

endmodule
