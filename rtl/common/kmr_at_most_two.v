module kmr_at_most_two #(
    parameter WIDTH = 16
) (
    input [WIDTH-1:0] s_vector,
    output m_at_most_two
);

  localparam LEAVES = 1 << $clog2(WIDTH);

  // flags of one, two and three or more ones per subtree
  function at_most_two;
    input [LEAVES-1:0] vector;
    integer node;
    reg [2*LEAVES-1:0] one;
    reg [2*LEAVES-1:0] two;
    reg [2*LEAVES-1:0] three;
    begin
      one   = {vector, {LEAVES{1'b0}}};
      two   = {2 * LEAVES{1'b0}};
      three = {2 * LEAVES{1'b0}};
      for (node = LEAVES - 1; node >= 1; node = node - 1) begin
        one[node] = one[2*node] | one[2*node+1];
        two[node] = two[2*node] | two[2*node+1] | (one[2*node] & one[2*node+1]);
        three[node] = three[2*node] | three[2*node+1] | (two[2*node] & one[2*node+1])
            | (one[2*node] & two[2*node+1]);
      end
      at_most_two = ~three[1];
    end
  endfunction

  reg [LEAVES-1:0] leaves;

  always @* begin
    leaves = {LEAVES{1'b0}};
    leaves[WIDTH-1:0] = s_vector;
  end

  assign m_at_most_two = at_most_two(leaves);

endmodule
