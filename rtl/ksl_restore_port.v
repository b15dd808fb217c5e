// =============================================================================
// ksl_restore_port.v : restore stream ownership and core write port
// =============================================================================

`include "ksl_defs.vh"

module ksl_restore_port (
    input  wire                       clk,
    input  wire                       rst_n,
    // sequencer steps
    input  wire                       start_i,
    input  wire                       stay_i,
    input  wire                       open_i,
    // restore stream
    output reg                        rs_start_o,
    input  wire                       rs_valid_i,
    input  wire [                1:0] rs_kind_i,
    input  wire [`KSL_CSR_ADDR_W-1:0] rs_addr_i,
    input  wire [    `KSL_DATA_W-1:0] rs_data_i,
    input  wire                       rs_last_i,
    // stream state
    output reg                        busy_o,
    output reg                        live_o,
    output reg                        pc_done_o,
    // core restore port
    output reg                        reg_we_o,
    output wire [`KSL_REG_ADDR_W-1:0] reg_addr_o,
    output wire [    `KSL_DATA_W-1:0] reg_data_o,
    output reg                        csr_we_o,
    output wire [`KSL_CSR_ADDR_W-1:0] csr_addr_o,
    output wire [    `KSL_DATA_W-1:0] csr_data_o,
    output reg                        pc_we_o,
    output wire [    `KSL_ADDR_W-1:0] pc_o
);

  // ---------------------------------------------------------------------------
  // Stream ownership
  // ---------------------------------------------------------------------------
  // The stream stays busy until its last item even when a restart orphans it,
  // so a new stream is requested only after the old one has ended.
  wire stream_end;

  assign stream_end = rs_valid_i & rs_last_i;

  always @(posedge clk) begin
    if (!rst_n) begin
      rs_start_o <= 1'b0;
      busy_o     <= 1'b0;
      live_o     <= 1'b0;
      pc_done_o  <= 1'b0;
    end else begin
      rs_start_o <= start_i;

      if (start_i) begin
        busy_o <= 1'b1;
      end else if (stream_end) begin
        busy_o <= 1'b0;
      end

      if (start_i) begin
        live_o <= 1'b1;
      end else if (stream_end || !stay_i) begin
        live_o <= 1'b0;
      end

      if (start_i) begin
        pc_done_o <= 1'b0;
      end else if (pc_we_o) begin
        pc_done_o <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  // Stream items are forwarded one cycle after arrival. Items of a stream
  // that a restart has orphaned are dropped, so a core in reset is never
  // written.
  wire forward;

  assign forward = rs_valid_i & live_o & open_i;

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_we_o <= 1'b0;
      csr_we_o <= 1'b0;
      pc_we_o  <= 1'b0;
    end else begin
      reg_we_o <= forward & (rs_kind_i == `KSL_RS_GPR);
      csr_we_o <= forward & (rs_kind_i == `KSL_RS_CSR);
      pc_we_o  <= forward & (rs_kind_i == `KSL_RS_PC);
    end
  end

  // One address and one data register serve the three write ports, because
  // at most one write enable is high in a cycle.
  reg [`KSL_CSR_ADDR_W-1:0] item_addr_reg;
  reg [    `KSL_DATA_W-1:0] item_data_reg;

  always @(posedge clk) begin
    item_addr_reg <= rs_addr_i;
    item_data_reg <= rs_data_i;
  end

  assign reg_addr_o = item_addr_reg[`KSL_REG_ADDR_W-1:0];
  assign reg_data_o = item_data_reg;
  assign csr_addr_o = item_addr_reg;
  assign csr_data_o = item_data_reg;
  assign pc_o       = item_data_reg;

endmodule
