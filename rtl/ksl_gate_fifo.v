// =============================================================================
// ksl_gate_fifo.v : small register FIFO with two push ports
// =============================================================================
module ksl_gate_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 2,
    parameter integer PTR_W = 1,
    parameter integer PORTS = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             flush_i,
    // port a is older than port b when both push in one cycle
    input  wire             push_a_i,
    input  wire [WIDTH-1:0] data_a_i,
    input  wire             push_b_i,
    input  wire [WIDTH-1:0] data_b_i,
    input  wire             pop_i,
    output wire             valid_o,
    output wire [WIDTH-1:0] data_o,
    output wire [  PTR_W:0] count_o
);

  // ---------------------------------------------------------------------------
  // Storage and pointers
  // ---------------------------------------------------------------------------
  wire [WIDTH-1:0] entry           [0:DEPTH-1];
  reg  [PTR_W-1:0] read_ptr_reg;
  reg  [PTR_W-1:0] write_ptr_reg;
  reg  [  PTR_W:0] count_reg;

  wire [PTR_W-1:0] write_ptr_next1;
  wire [  PTR_W:0] push_count;
  wire             pop_ok;

  wire             push_b;

  assign push_b          = (PORTS > 1) && push_b_i;
  assign write_ptr_next1 = write_ptr_reg + 1'b1;
  assign push_count      = {{PTR_W{1'b0}}, push_a_i} + {{PTR_W{1'b0}}, push_b};
  assign pop_ok          = pop_i && (count_reg != {(PTR_W + 1) {1'b0}});

  assign valid_o         = (count_reg != {(PTR_W + 1) {1'b0}});
  assign data_o          = entry[read_ptr_reg];
  assign count_o         = count_reg;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || flush_i) begin
      read_ptr_reg  <= {PTR_W{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
      count_reg     <= {(PTR_W + 1) {1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_reg + push_count[PTR_W-1:0];
      if (pop_ok) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + push_count - {{PTR_W{1'b0}}, pop_ok};
    end
  end

  // ---------------------------------------------------------------------------
  // Payload, no reset, one clock gate per entry
  // ---------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      wire             take_a;
      wire             take_b;
      wire             entry_clk;
      reg  [WIDTH-1:0] data_reg;

      assign take_a = push_a_i && (write_ptr_reg == g[PTR_W-1:0]);
      assign take_b = push_b && (push_a_i ? (write_ptr_next1 == g[PTR_W-1:0]) :
                                            (write_ptr_reg == g[PTR_W-1:0]));

      ksl_clock_gate u_gate (
          .clk_i(clk),
          .en_i (take_a || take_b),
          .clk_o(entry_clk)
      );

      if (PORTS > 1) begin : g_two_ports
        always @(posedge entry_clk) begin
          data_reg <= take_a ? data_a_i : data_b_i;
        end
      end else begin : g_one_port
        always @(posedge entry_clk) begin
          data_reg <= data_a_i;
        end
      end

      assign entry[g] = data_reg;
    end
  endgenerate

  // Port b is left open in the one-port form
  wire unused_port_b = (PORTS < 2) && (push_b_i || (|data_b_i));

endmodule
