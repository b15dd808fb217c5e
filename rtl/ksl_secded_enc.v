// =============================================================================
// ksl_secded_enc.v : (39,32) Hsiao SECDED encoder
// =============================================================================

`include "ksl_defs.vh"

module ksl_secded_enc #(
    parameter integer USED_W = `KSL_ECC_DATA_W
) (
    input  wire [`KSL_ECC_DATA_W-1:0] data_i,
    output wire [`KSL_ECC_CODE_W-1:0] code_o
);

  localparam integer DATA_W = `KSL_ECC_DATA_W;
  localparam integer CHECK_W = `KSL_ECC_CODE_W - `KSL_ECC_DATA_W;

  // ---------------------------------------------------------------------------
  // Check matrix rows
  // ---------------------------------------------------------------------------
  // Every data column has weight three. The decoder holds the same table.
  localparam [DATA_W-1:0] ROW0 = 32'h0000_1FFF;
  localparam [DATA_W-1:0] ROW1 = 32'h007F_E00F;
  localparam [DATA_W-1:0] ROW2 = 32'h1F81_E0F0;
  localparam [DATA_W-1:0] ROW3 = 32'h638E_2311;
  localparam [DATA_W-1:0] ROW4 = 32'hACB2_4D22;
  localparam [DATA_W-1:0] ROW5 = 32'hD554_9644;
  localparam [DATA_W-1:0] ROW6 = 32'hFA69_1888;

  // Data bits from USED_W up are taken as zero, so that a short word keeps
  // only its own parity terms when the hierarchy is kept.
  localparam [DATA_W-1:0] USED_MASK = {DATA_W{1'b1}} >> (DATA_W - USED_W);

  wire [ DATA_W-1:0] data = data_i & USED_MASK;
  wire [CHECK_W-1:0] check;

  assign check[0] = ^(data & ROW0);
  assign check[1] = ^(data & ROW1);
  assign check[2] = ^(data & ROW2);
  assign check[3] = ^(data & ROW3);
  assign check[4] = ^(data & ROW4);
  assign check[5] = ^(data & ROW5);
  assign check[6] = ^(data & ROW6);

  assign code_o   = {check, data};

endmodule
