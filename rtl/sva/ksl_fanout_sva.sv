// =============================================================================
// ksl_fanout_sva.sv : fan-out delay and NMI latch checker
// =============================================================================

`include "ksl_defs.vh"

module ksl_fanout_sva #(
    parameter integer COPIES = 2,
    parameter integer STEP   = `KSL_SKEW
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [                `KSL_CI_W-1:0] lead_i,
    input wire [               `KSL_IRQ_N-1:0] irq_i,
    input wire                                 nmi_i,
    input wire                                 nmi_react_i,
    input wire                                 nmi_taken_i,
    input wire                                 irq_mask_i,
    input wire [         COPIES*`KSL_CI_W-1:0] copy_o,
    input wire                                 nmi_pending_o,
    input wire [(COPIES-1)*STEP*`KSL_CI_W-1:0] line_reg
);

  // ---------------------------------------------------------------------------
  // Constants and helpers
  // ---------------------------------------------------------------------------
  localparam integer WIDTH = `KSL_CI_W;
  localparam integer DEPTH = (COPIES - 1) * STEP;

  localparam [WIDTH-1:0] CONTROL_MASK =
      ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_I_ARREADY)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_I_RVALID)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_D_AWREADY)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_D_WREADY)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_D_BVALID)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_D_ARREADY)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_D_RVALID)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_HALT_REQ)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_REG_WE)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_CSR_WE)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_PC_WE)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_RESUME)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_NMI)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_RST_N);

  localparam [WIDTH-1:0] INTERRUPT_MASK =
      ({{(WIDTH-`KSL_IRQ_N){1'b0}}, {`KSL_IRQ_N{1'b1}}} << `KSL_CI_IRQ)
    | ({{(WIDTH-1){1'b0}}, 1'b1} << `KSL_CI_NMI);

  wire [WIDTH-1:0] copy0 = copy_o[WIDTH-1:0];

  // Cycles since reset ended, saturating
  reg  [     31:0] warm_reg;
  reg              nmi_pin_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      warm_reg    <= 32'd0;
      nmi_pin_reg <= 1'b0;
    end else begin
      if (warm_reg != 32'hFF) warm_reg <= warm_reg + 32'd1;
      nmi_pin_reg <= nmi_i;
    end
  end

  wire nmi_set = (nmi_i && !nmi_pin_reg) || nmi_react_i;

  // ---------------------------------------------------------------------------
  // Copy 0 and interrupt mask
  // ---------------------------------------------------------------------------
  a_copy0_passes_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
    (copy0 & ~INTERRUPT_MASK) == (lead_i & ~INTERRUPT_MASK))
  else $error("copy 0 differs from the leading bundle");

  a_copy0_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy0[`KSL_CI_IRQ+:`KSL_IRQ_N] == (irq_mask_i ? {`KSL_IRQ_N{1'b0}} : $past(irq_i)))
  else $error("copy 0 interrupt lines not masked as required");

  a_copy0_nmi :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy0[`KSL_CI_NMI] == (nmi_pending_o && !irq_mask_i))
  else $error("copy 0 NMI differs from the masked latch");

  // ---------------------------------------------------------------------------
  // NMI latch
  // ---------------------------------------------------------------------------
  a_nmi_set :
  assert property (@(posedge clk) disable iff (!rst_n) nmi_set |=> nmi_pending_o)
  else $error("NMI request not latched");

  a_nmi_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (nmi_taken_i && !nmi_set) |=> !nmi_pending_o)
  else $error("NMI latch not cleared on trap entry");

  a_nmi_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!nmi_taken_i && !nmi_set) |=> (nmi_pending_o == $past(
      nmi_pending_o
  )))
  else $error("NMI latch changed without cause");

  a_nmi_reset :
  assert property (@(posedge clk) !rst_n |=> !nmi_pending_o)
  else $error("NMI latch not cleared by reset");

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  genvar copy;
  genvar stage;
  generate
    for (copy = 1; copy < COPIES; copy = copy + 1) begin : g_copy
      localparam integer DELAY = copy * STEP;
      wire [WIDTH-1:0] copy_k = copy_o[copy*WIDTH+:WIDTH];

      a_copy_delay :
      assert property (@(posedge clk) disable iff (!rst_n) (warm_reg >= DELAY) |-> (copy_k == $past(
          copy0, DELAY
      )))
      else $error("copy %0d is not copy 0 delayed by %0d cycles", copy, DELAY);

      a_copy_reset_idle :
      assert property (@(posedge clk) !rst_n |=> ((copy_k & CONTROL_MASK) == {WIDTH{1'b0}}))
      else $error("copy %0d control bits not idle after reset", copy);
    end

    for (stage = 1; stage <= DEPTH; stage = stage + 1) begin : g_stage
      wire [WIDTH-1:0] stored = line_reg[(stage-1)*WIDTH+:WIDTH];

      if (stage % 2 == 1) begin : g_inverted
        a_stage_polarity :
        assert property (@(posedge clk) disable iff (!rst_n)
          (warm_reg >= stage) |-> (stored == ~$past(
            copy0, stage
        )))
        else $error("stage %0d not stored inverted", stage);
      end else begin : g_true
        a_stage_polarity :
        assert property (@(posedge clk) disable iff (!rst_n)
          (warm_reg >= stage) |-> (stored == $past(
            copy0, stage
        )))
        else $error("stage %0d not stored in true polarity", stage);
      end
    end
  endgenerate

endmodule

bind ksl_fanout ksl_fanout_sva #(
    .COPIES(COPIES),
    .STEP  (STEP)
) u_ksl_fanout_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .lead_i       (lead_i),
    .irq_i        (irq_i),
    .nmi_i        (nmi_i),
    .nmi_react_i  (nmi_react_i),
    .nmi_taken_i  (nmi_taken_i),
    .irq_mask_i   (irq_mask_i),
    .copy_o       (copy_o),
    .nmi_pending_o(nmi_pending_o),
    .line_reg     (line_reg)
);
