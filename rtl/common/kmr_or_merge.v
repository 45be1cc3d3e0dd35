module kmr_or_merge #(
    parameter COUNT = 2,
    parameter WIDTH = 1
) (
    input clk,
    input rst,
    input [COUNT*WIDTH-1:0] s_fields,
    output [WIDTH-1:0] m_merged
);

  // fields of every source merged by an OR, registered
  reg [WIDTH-1:0] merged;
  reg [WIDTH-1:0] merged_reg;

  always @* begin : b_merge
    integer index;

    merged = {WIDTH{1'b0}};
    for (index = 0; index < COUNT; index = index + 1) begin
      merged = merged | s_fields[index*WIDTH+:WIDTH];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      merged_reg <= {WIDTH{1'b0}};
    end else begin
      merged_reg <= merged;
    end
  end

  assign m_merged = merged_reg;

endmodule
