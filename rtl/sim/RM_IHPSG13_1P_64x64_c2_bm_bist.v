// =============================================================================
// RM_IHPSG13_1P_64x64_c2_bm_bist.v : behavioural model of the SRAM macro
// =============================================================================

module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input  wire        A_CLK,
    input  wire        A_MEN,
    input  wire        A_WEN,
    input  wire        A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [63:0] A_DIN,
    input  wire        A_DLY,
    output wire [63:0] A_DOUT,
    input  wire [63:0] A_BM,
    input  wire        A_BIST_CLK,
    input  wire        A_BIST_EN,
    input  wire        A_BIST_MEN,
    input  wire        A_BIST_WEN,
    input  wire        A_BIST_REN,
    input  wire [ 5:0] A_BIST_ADDR,
    input  wire [63:0] A_BIST_DIN,
    input  wire [63:0] A_BIST_BM
);

  localparam integer WORDS = 64;

  // A_DLY only trims the internal read timing of the silicon macro.
  wire        unused_delay = A_DLY;

  reg  [63:0] memory                                         [0:WORDS-1];
  reg  [63:0] dout_reg;

  // ---------------------------------------------------------------------------
  // BIST port select
  // ---------------------------------------------------------------------------
  wire        clock = A_BIST_EN ? A_BIST_CLK : A_CLK;
  wire        enable = A_BIST_EN ? A_BIST_MEN : A_MEN;
  wire        write = A_BIST_EN ? A_BIST_WEN : A_WEN;
  wire        read = A_BIST_EN ? A_BIST_REN : A_REN;
  wire [ 5:0] addr = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  wire [63:0] din = A_BIST_EN ? A_BIST_DIN : A_DIN;
  wire [63:0] mask = A_BIST_EN ? A_BIST_BM : A_BM;

  // ---------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------
  // A write with read enable also set returns the written word, as the macro
  // does. Without enable the output keeps its last value.
  wire [63:0] merged = (memory[addr] & ~mask) | (din & mask);

  always @(posedge clock) begin
    if (enable && write) begin
      memory[addr] <= merged;
      if (read) begin
        dout_reg <= merged;
      end
    end else if (enable && read) begin
      dout_reg <= memory[addr];
    end
  end

  assign A_DOUT = dout_reg;

endmodule
