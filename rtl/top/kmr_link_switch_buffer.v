module kmr_link_switch_buffer #(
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

  // two entries, so a registered ready still takes a transfer every cycle. The ready register is
  // set in reset and masked by rst, so the first cycle after reset takes a transfer.
  reg head_valid_reg;
  reg tail_valid_reg;
  reg head_valid_next;
  reg tail_valid_next;
  reg [WIDTH-1:0] head_reg;
  reg [WIDTH-1:0] tail_reg;
  reg ready_reg;

  wire push;
  wire pop;

  assign s_ready = ready_reg & ~rst;
  assign m_valid = head_valid_reg;
  assign m_data  = head_reg;
  assign push    = s_valid & s_ready;
  assign pop     = head_valid_reg & m_ready;

  always @* begin
    head_valid_next = head_valid_reg;
    tail_valid_next = tail_valid_reg;
    if (pop) begin
      head_valid_next = tail_valid_reg | push;
      tail_valid_next = tail_valid_reg & push;
    end else if (push) begin
      head_valid_next = 1'b1;
      tail_valid_next = head_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_valid_reg <= 1'b0;
      tail_valid_reg <= 1'b0;
      ready_reg <= 1'b1;
    end else begin
      head_valid_reg <= head_valid_next;
      tail_valid_reg <= tail_valid_next;
      ready_reg <= ~tail_valid_next;
    end
    if (pop) begin
      head_reg <= tail_valid_reg ? tail_reg : s_data;
    end else if (push & ~head_valid_reg) begin
      head_reg <= s_data;
    end
    if (push & head_valid_reg & ~pop) begin
      tail_reg <= s_data;
    end
  end

endmodule
