// =============================================================================
// ksl_fault_dead_link.sv : test fault, one level-1 router made dead
// =============================================================================
// +ksl_dead_link=<r> holds the leaf acknowledges and the output valid of
// level-1 router r at zero from the first clock edge, so subtree r goes
// silent while every link still keeps its handshake rules.
// +ksl_dead_link_release=<n> releases the fault at clock edge n.

module ksl_fault_dead_link (
    input wire clk
);

  integer router;
  integer release_edge;
  integer edge_count;

  initial begin
    router       = -1;
    release_edge = 0;
    edge_count   = 0;
    if (!$value$plusargs("ksl_dead_link=%d", router)) begin
      router = -1;
    end
    if (!$value$plusargs("ksl_dead_link_release=%d", release_edge)) begin
      release_edge = 0;
    end
  end

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
  end

  genvar r;
  generate
    for (r = 0; r < `KSL_ALM_SUBTREE_N; r = r + 1) begin : g_router
      always @(posedge clk) begin
        if (router == r && edge_count == 0) begin
          force g_level1[r].u_router.in_ack_o = 4'd0;
          force g_level1[r].u_router.out_valid_o = 1'b0;
        end
        if (router == r && release_edge != 0 && edge_count == release_edge) begin
          release g_level1[r].u_router.in_ack_o;
          release g_level1[r].u_router.out_valid_o;
        end
      end
    end
  endgenerate

endmodule

bind ksl_alarm_tree ksl_fault_dead_link u_ksl_fault_dead_link (.clk(clk));
