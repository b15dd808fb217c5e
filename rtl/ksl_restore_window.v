// =============================================================================
// ksl_restore_window.v : restore count and escalation window
// =============================================================================

module ksl_restore_window (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        begin_i,
    input  wire [31:0] window_i,
    output wire        hit_o,
    output wire [15:0] count_o
);

  // ---------------------------------------------------------------------------
  // Count
  // ---------------------------------------------------------------------------
  reg [15:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 16'd0;
    end else if (begin_i && count_reg != 16'hFFFF) begin
      count_reg <= count_reg + 16'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Window of the last two starts
  // ---------------------------------------------------------------------------
  // Each start loads its own counter with the window and hands the previous
  // one down. The older counter is above one while the start two back was
  // fewer than window_i cycles ago. The counters carry no reset, their valid
  // flags do.
  // Saturating decrement with a log-depth borrow network, which keeps the
  // 32-bit counters off the critical path and maps smaller than a subtractor.
  function [31:0] saturating_dec;
    input [31:0] value;
    reg     [31:0] lower_zero;
    reg     [31:0] level_next;
    integer        level;
    integer        index;
    begin
      lower_zero = {~value[30:0], 1'b1};
      for (level = 1; level < 32; level = level * 2) begin
        level_next = lower_zero;
        for (index = level; index < 32; index = index + 1) begin
          level_next[index] = lower_zero[index] & lower_zero[index-level];
        end
        lower_zero = level_next;
      end

      if (lower_zero[31] && !value[31]) begin
        saturating_dec = 32'd0;
      end else begin
        saturating_dec = value ^ lower_zero;
      end
    end
  endfunction

  reg  [31:0] recent_reg;
  reg  [31:0] older_reg;
  reg         recent_valid_reg;
  reg         older_valid_reg;
  wire [31:0] recent_dec;
  wire [31:0] older_dec;

  assign recent_dec = saturating_dec(recent_reg);
  assign older_dec  = saturating_dec(older_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      recent_valid_reg <= 1'b0;
      older_valid_reg  <= 1'b0;
    end else if (begin_i) begin
      recent_valid_reg <= 1'b1;
      older_valid_reg  <= recent_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (begin_i) begin
      recent_reg <= window_i;
      older_reg  <= recent_dec;
    end else begin
      recent_reg <= recent_dec;
      older_reg  <= older_dec;
    end
  end

  assign hit_o   = begin_i & older_valid_reg & (|older_reg[31:1]);
  assign count_o = count_reg;

endmodule
