// =============================================================================
// ksl_collector_probe.sv : testbench probe on the fault collector ports
// =============================================================================

`include "ksl_defs.vh"

module ksl_collector_probe (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [            `KSL_SRC_INT_N-1:0] src_int_i,
    input logic [`KSL_SRC_INT_N*`KSL_INFO_W-1:0] src_info_i,
    input logic                                  alarm_valid_i,
    input logic                                  alarm_ack_o,
    input logic [                           6:0] alarm_src_i,
    input logic [                           1:0] alarm_kind_i,
    input logic                                  loopback_valid_o,
    input logic [                           6:0] loopback_src_o,
    input logic                                  nmi_req_o,
    input logic                                  rollback_req_o
);

  import "DPI-C" function void ksl_probe_event(
    input longint edge_count,
    input int     kind,
    input int     value,
    input int     info
  );

  // Event kinds
  localparam int KindAlarm    = 0;
  localparam int KindSource   = 1;
  localparam int KindLoopback = 2;
  localparam int KindNmi      = 3;
  localparam int KindRollback = 4;
  localparam int KindRelease  = 5;

  longint edges;
  logic   rst_n_last;

  initial begin
    edges      = 0;
    rst_n_last = 1'b0;
  end

  // Report at each edge what the collector saw in the cycle it ends
  always @(posedge clk) begin
    if (rst_n && !rst_n_last) ksl_probe_event(edges, KindRelease, 0, 0);
    if (rst_n && alarm_valid_i && alarm_ack_o) ksl_probe_event(edges, KindAlarm, {23'd0, alarm_kind_i, alarm_src_i}, 0);
    if (rst_n) begin
      for (int s = 0; s < `KSL_SRC_INT_N; s++) begin
        if (src_int_i[s]) ksl_probe_event(edges, KindSource, s, src_info_i[`KSL_INFO_W*s+:`KSL_INFO_W]);
      end
    end
    if (rst_n && loopback_valid_o) ksl_probe_event(edges, KindLoopback, {25'd0, loopback_src_o}, 0);
    if (rst_n && nmi_req_o) ksl_probe_event(edges, KindNmi, 0, 0);
    if (rst_n && rollback_req_o) ksl_probe_event(edges, KindRollback, 0, 0);
    rst_n_last = rst_n;
    edges      = edges + 1;
  end

endmodule

bind ksl_fault_collector ksl_collector_probe u_ksl_collector_probe (.*);
