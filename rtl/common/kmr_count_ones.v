module kmr_count_ones #(
    parameter WIDTH   = 16,
    parameter COUNT_W = 5
) (
    input  [  WIDTH-1:0] s_vector,
    output [COUNT_W-1:0] m_count
);

  localparam LEAVES = 1 << $clog2(WIDTH);

  // balanced adder tree, node n holding the count of its subtree
  function [COUNT_W-1:0] count_ones;
    input [LEAVES-1:0] vector;
    integer node;
    reg [2*LEAVES*COUNT_W-1:0] count;
    begin
      count = {(2 * LEAVES * COUNT_W) {1'b0}};
      for (node = 0; node < LEAVES; node = node + 1) begin
        count[(LEAVES+node)*COUNT_W] = vector[node];
      end
      for (node = LEAVES - 1; node >= 1; node = node - 1) begin
        count[node*COUNT_W+:COUNT_W] = count[2*node*COUNT_W+:COUNT_W]
            + count[(2*node+1)*COUNT_W+:COUNT_W];
      end
      count_ones = count[COUNT_W+:COUNT_W];
    end
  endfunction

  reg [LEAVES-1:0] leaves;

  always @* begin
    leaves = {LEAVES{1'b0}};
    leaves[WIDTH-1:0] = s_vector;
  end

  assign m_count = count_ones(leaves);

endmodule
