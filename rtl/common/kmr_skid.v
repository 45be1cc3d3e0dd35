module kmr_skid #(
    parameter WIDTH = 64
) (
    input clk,
    input rst,

    input s_valid,
    output s_ready,
    input [WIDTH-1:0] s_data,

    output m_valid,
    input m_ready,
    output [WIDTH-1:0] m_data
);

  // A transfer passes straight through while the hold register is empty and is parked there when it
  // is not taken. Ready is the empty hold register alone, so it does not depend on the arbitration of
  // the cycle, and a stream still moves one transfer per cycle.
  reg hold_valid_reg;
  reg [WIDTH-1:0] hold_reg;

  assign s_ready = ~hold_valid_reg & ~rst;
  assign m_valid = (hold_valid_reg | s_valid) & ~rst;
  assign m_data  = hold_valid_reg ? hold_reg : s_data;

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= m_valid & ~m_ready;
    end
    if (~hold_valid_reg) begin
      hold_reg <= s_data;
    end
  end

endmodule
