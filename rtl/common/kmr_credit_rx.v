module kmr_credit_rx #(
    parameter CREDITS = 16
) (
    input clk,
    input rst,

    input s_enable,
    input s_free,

    output m_credit_return
);

  localparam COUNT_W = $clog2(CREDITS + 1);
  localparam [COUNT_W-1:0] CREDITS_COUNT = CREDITS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE_COUNT = 1;

  reg [COUNT_W-1:0] pending_reg;
  reg [COUNT_W-1:0] pending_next;
  reg pending_any_reg;
  reg pending_any_next;

  // the initial credits wait in the pending count until s_enable is asserted
  assign m_credit_return = ~rst & s_enable & pending_any_reg;

  always @* begin
    pending_next = pending_reg;
    pending_any_next = pending_any_reg;
    if (s_free & ~m_credit_return) begin
      pending_next = pending_reg + 1'b1;
      pending_any_next = 1'b1;
    end else if (m_credit_return & ~s_free) begin
      pending_next = pending_reg - 1'b1;
      pending_any_next = pending_reg != ONE_COUNT;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pending_reg <= CREDITS_COUNT;
      pending_any_reg <= CREDITS != 0;
    end else begin
      pending_reg <= pending_next;
      pending_any_reg <= pending_any_next;
    end
  end

endmodule
