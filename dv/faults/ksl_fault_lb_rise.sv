// =============================================================================
// ksl_fault_lb_rise.sv : test stimulus, pin edge at a set cycle of a loopback
// =============================================================================
// +ksl_lb_rise_leaf=<leaf> +ksl_lb_rise_offset=<n> raises the pin of that
// leaf n cycles after the cycle in which the self-test requests the leaf's
// first loopback, and holds it for +ksl_lb_rise_cycles=<m> cycles (6 if not
// given). The pin is forced at the leaf input and released afterwards, so
// the testbench's own pin value, held low, returns.

`include "ksl_defs.vh"

module ksl_fault_lb_rise (
    input wire clk
);

  integer leaf;
  integer offset;
  integer cycles;
  integer countdown;
  integer remaining;
  reg     armed;

  initial begin
    leaf      = -1;
    offset    = 0;
    cycles    = 6;
    countdown = -1;
    remaining = 0;
    armed     = 1'b0;
    if ($value$plusargs("ksl_lb_rise_leaf=%d", leaf)) armed = 1'b1;
    if (!$value$plusargs("ksl_lb_rise_offset=%d", offset)) offset = 0;
    if (!$value$plusargs("ksl_lb_rise_cycles=%d", cycles)) cycles = 6;
  end

  genvar k;
  generate
    for (k = 0; k < `KSL_ALARM_N; k = k + 1) begin : g_pin
      always @(negedge clk) begin
        if (leaf == k && remaining > 0) begin
          force ksl_alarm_tree.g_leaf[k].u_leaf.pin_i = 1'b1;
        end else if (leaf == k) begin
          release ksl_alarm_tree.g_leaf[k].u_leaf.pin_i;
        end
      end
    end
  endgenerate

  // Counted on the rising edges, so the pin is high from the cycle that
  // starts n edges after the request cycle.
  always @(posedge clk) begin
    if (armed && ksl_alarm_tree.lb_valid_i && ksl_alarm_tree.lb_leaf_i == leaf[6:0]) begin
      armed     <= 1'b0;
      countdown <= offset;
    end else if (countdown > 0) begin
      countdown <= countdown - 1;
    end
    if (countdown == 0) begin
      countdown <= -1;
      remaining <= cycles;
    end else if (remaining > 0) begin
      remaining <= remaining - 1;
    end
  end

endmodule

bind ksl_alarm_tree ksl_fault_lb_rise u_ksl_fault_lb_rise (.clk(clk));
