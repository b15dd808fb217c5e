// =============================================================================
// ksl_shadow_upset.sv : test-only upsets of the protected flops
// =============================================================================

module ksl_shadow_upset (
    input logic clk
);

  // Codeword mask of flop word 0 pc, 1 count, 2 mtvec or 3 mstatus, cleared
  // by the bench once read.
  import "DPI-C" function longint ksl_shadow_upset_mask(input int word);

  logic [63:0] mask[4];

  // The force and release pair leaves the flipped value in the register until
  // the design writes it again.
  always @(negedge clk) begin
    for (int word = 0; word < 4; word++) mask[word] = ksl_shadow_upset_mask(word);
    if (mask[0] != 0) begin
      force u_commit.pc_code_reg = u_commit.pc_code_reg ^ mask[0][38:0];
      release u_commit.pc_code_reg;
    end
    if (mask[1] != 0) begin
      force u_commit.count_code_reg = u_commit.count_code_reg ^ mask[1][38:0];
      release u_commit.count_code_reg;
    end
    if (mask[2] != 0) begin
      force u_commit.mtvec_code_reg = u_commit.mtvec_code_reg ^ mask[2][38:0];
      release u_commit.mtvec_code_reg;
    end
    if (mask[3] != 0) begin
      force u_commit.mstatus_data_reg = u_commit.mstatus_data_reg ^ mask[3][3:0];
      force u_commit.mstatus_check_reg = u_commit.mstatus_check_reg ^ mask[3][38:32];
      release u_commit.mstatus_data_reg;
      release u_commit.mstatus_check_reg;
    end
  end

endmodule

bind ksl_shadow ksl_shadow_upset u_ksl_shadow_upset (.clk(clk));
