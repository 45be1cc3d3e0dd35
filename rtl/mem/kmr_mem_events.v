module kmr_mem_events #(
    parameter SOURCES = 2,
    parameter WIDTH   = 8,
    parameter COUNT_W = 3
) (
    input clk,
    input rst,

    input [SOURCES-1:0] s_valid,
    input [SOURCES*WIDTH-1:0] s_data,

    // events of the cycle and the data of the lowest source among them
    output [COUNT_W-1:0] m_count,
    output [  WIDTH-1:0] m_data
);

  reg [COUNT_W-1:0] count_reg;
  reg [  WIDTH-1:0] data_reg;
  reg [COUNT_W-1:0] count;
  reg [  WIDTH-1:0] data;

  always @* begin : p_sum
    integer source;
    reg found;

    count = {COUNT_W{1'b0}};
    data  = {WIDTH{1'b0}};
    found = 1'b0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      count = count + {{(COUNT_W - 1) {1'b0}}, s_valid[source]};
      if (s_valid[source] & ~found) begin
        data  = s_data[source*WIDTH+:WIDTH];
        found = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count;
    end
    data_reg <= data;
  end

  assign m_count = count_reg & {COUNT_W{~rst}};
  assign m_data  = data_reg;

endmodule
