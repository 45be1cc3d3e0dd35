module kmr_skid #(
    parameter WIDTH = 64,
    parameter REGISTERED = 0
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

  wire pass_valid;
  wire pass_ready;
  wire [WIDTH-1:0] pass_data;

  assign s_ready = ~hold_valid_reg & ~rst;
  assign pass_valid = (hold_valid_reg | s_valid) & ~rst;
  assign pass_data = hold_valid_reg ? hold_reg : s_data;

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= pass_valid & ~pass_ready;
    end
    if (~hold_valid_reg) begin
      hold_reg <= s_data;
    end
  end

  // A registered skid adds an output register behind the hold register, which makes two entries, so
  // its valid and data also leave from registers and it still takes a transfer every cycle. Its
  // valid is not gated with rst.
  generate
    if (REGISTERED != 0) begin : g_registered
      reg out_valid_reg;
      reg [WIDTH-1:0] out_reg;

      assign pass_ready = ~out_valid_reg | m_ready;

      always @(posedge clk) begin
        if (rst) begin
          out_valid_reg <= 1'b0;
        end else if (pass_ready) begin
          out_valid_reg <= pass_valid;
        end
        if (pass_ready & pass_valid) begin
          out_reg <= pass_data;
        end
      end

      assign m_valid = out_valid_reg;
      assign m_data  = out_reg;
    end else begin : g_direct
      assign pass_ready = m_ready;
      assign m_valid = pass_valid;
      assign m_data = pass_data;
    end
  endgenerate

endmodule
