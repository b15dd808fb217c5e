// =============================================================================
// ksl_core_reset_sva.sv : no response toward a core in its reset
// =============================================================================

module ksl_core_reset_sva #(
    parameter integer COPIES = 2
) (
    input wire              clk,
    input wire              rst_n,
    input wire [COPIES-1:0] core_rst_n,
    input wire [COPIES-1:0] instr_rvalid,
    input wire [COPIES-1:0] data_rvalid,
    input wire [COPIES-1:0] data_bvalid
);

  // ---------------------------------------------------------------------------
  // First reset edge
  // ---------------------------------------------------------------------------
  // The ports hold power-up values until the first edge that samples rst_n
  // low, so the check is armed one edge after it. A later rst_n pulse is
  // checked from its first cycle.
  reg reset_seen_reg;
  reg armed_reg;

  initial begin
    reset_seen_reg = 1'b0;
    armed_reg      = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
    armed_reg <= reset_seen_reg;
  end

  // ---------------------------------------------------------------------------
  // Response valids
  // ---------------------------------------------------------------------------
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      a_no_response_in_reset :
      assert property (@(posedge clk) (armed_reg && !core_rst_n[copy]) |->
        !(instr_rvalid[copy] || data_rvalid[copy] || data_bvalid[copy]))
      else $error("core %0d is shown a response while its reset is low", copy);
    end
  endgenerate

endmodule

// -----------------------------------------------------------------------------
// Binds
// -----------------------------------------------------------------------------
bind ksl_dual_top ksl_core_reset_sva #(
    .COPIES(2)
) u_ksl_core_reset_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .core_rst_n  ({c1_rst_n_o, c0_rst_n_o}),
    .instr_rvalid({s_c1_instr_rvalid, s_c0_instr_rvalid}),
    .data_rvalid ({s_c1_data_rvalid, s_c0_data_rvalid}),
    .data_bvalid ({s_c1_data_bvalid, s_c0_data_bvalid})
);

bind ksl_triple_top ksl_core_reset_sva #(
    .COPIES(3)
) u_ksl_core_reset_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .core_rst_n  ({c2_rst_n_o, c1_rst_n_o, c0_rst_n_o}),
    .instr_rvalid({s_c2_instr_rvalid, s_c1_instr_rvalid, s_c0_instr_rvalid}),
    .data_rvalid ({s_c2_data_rvalid, s_c1_data_rvalid, s_c0_data_rvalid}),
    .data_bvalid ({s_c2_data_bvalid, s_c1_data_bvalid, s_c0_data_bvalid})
);
