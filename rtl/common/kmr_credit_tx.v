module kmr_credit_tx #(
    parameter MAX = 16
) (
    input clk,
    input rst,

    input s_credit_return,
    input s_send,

    output has_credit,
    output [$clog2(MAX+1)-1:0] count
);

  localparam COUNT_W = $clog2(MAX + 1);
  localparam [COUNT_W-1:0] ONE_COUNT = 1;

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg has_credit_reg;
  reg has_credit_next;

  assign has_credit = ~rst & has_credit_reg;
  assign count = count_reg;

  always @* begin
    count_next = count_reg;
    has_credit_next = has_credit_reg;
    if (s_credit_return & ~s_send) begin
      count_next = count_reg + 1'b1;
      has_credit_next = 1'b1;
    end else if (s_send & ~s_credit_return) begin
      count_next = count_reg - 1'b1;
      has_credit_next = count_reg != ONE_COUNT;
    end
  end

  // the receiver returns the initial credits after its own reset
  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
      has_credit_reg <= 1'b0;
    end else begin
      count_reg <= count_next;
      has_credit_reg <= has_credit_next;
    end
  end

endmodule
