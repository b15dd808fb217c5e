// =============================================================================
// ksl_secded_dec.v : (39,32) Hsiao SECDED decoder and corrector
// =============================================================================

`include "ksl_defs.vh"

module ksl_secded_dec #(
    parameter integer USED_W = `KSL_ECC_DATA_W
) (
    input  wire [`KSL_ECC_CODE_W-1:0] code_i,
    output wire [`KSL_ECC_DATA_W-1:0] data_o,
    output wire [`KSL_ECC_CODE_W-1:0] code_o,
    output wire                       ce_o,
    output wire                       ue_o
);

  localparam integer DATA_W = `KSL_ECC_DATA_W;
  localparam integer CHECK_W = `KSL_ECC_CODE_W - `KSL_ECC_DATA_W;

  // ---------------------------------------------------------------------------
  // Check matrix rows
  // ---------------------------------------------------------------------------
  // Same table as the encoder.
  localparam [DATA_W-1:0] ROW0 = 32'h0000_1FFF;
  localparam [DATA_W-1:0] ROW1 = 32'h007F_E00F;
  localparam [DATA_W-1:0] ROW2 = 32'h1F81_E0F0;
  localparam [DATA_W-1:0] ROW3 = 32'h638E_2311;
  localparam [DATA_W-1:0] ROW4 = 32'hACB2_4D22;
  localparam [DATA_W-1:0] ROW5 = 32'hD554_9644;
  localparam [DATA_W-1:0] ROW6 = 32'hFA69_1888;

  // Data bits from USED_W up are taken as zero and are never corrected, so a
  // syndrome that names one of them is uncorrectable in a short word.
  localparam [DATA_W-1:0] USED_MASK = {DATA_W{1'b1}} >> (DATA_W - USED_W);

  wire [ DATA_W-1:0] data = code_i[DATA_W-1:0] & USED_MASK;
  wire [CHECK_W-1:0] check = code_i[`KSL_ECC_CODE_W-1:DATA_W];

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------
  wire [CHECK_W-1:0] syndrome;

  assign syndrome[0] = ^(data & ROW0) ^ check[0];
  assign syndrome[1] = ^(data & ROW1) ^ check[1];
  assign syndrome[2] = ^(data & ROW2) ^ check[2];
  assign syndrome[3] = ^(data & ROW3) ^ check[3];
  assign syndrome[4] = ^(data & ROW4) ^ check[4];
  assign syndrome[5] = ^(data & ROW5) ^ check[5];
  assign syndrome[6] = ^(data & ROW6) ^ check[6];

  // ---------------------------------------------------------------------------
  // Error position
  // ---------------------------------------------------------------------------
  wire [ DATA_W-1:0] data_flip;
  wire [CHECK_W-1:0] check_flip;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin : g_data_flip
      localparam [CHECK_W-1:0] COLUMN = {
        ROW6[bit_index],
        ROW5[bit_index],
        ROW4[bit_index],
        ROW3[bit_index],
        ROW2[bit_index],
        ROW1[bit_index],
        ROW0[bit_index]
      };
      assign data_flip[bit_index] = (bit_index < USED_W) && (syndrome == COLUMN);
    end

    for (bit_index = 0; bit_index < CHECK_W; bit_index = bit_index + 1) begin : g_check_flip
      localparam [CHECK_W-1:0] COLUMN = 1 << bit_index;
      assign check_flip[bit_index] = (syndrome == COLUMN);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  wire single = (|data_flip) | (|check_flip);

  assign data_o = data ^ data_flip;
  assign code_o = {check ^ check_flip, data ^ data_flip};
  assign ce_o   = single;
  assign ue_o   = (|syndrome) & ~single;

endmodule
