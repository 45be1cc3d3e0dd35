module kmr_rr_arb #(
    parameter N = 4
) (
    input clk,
    input rst,

    input [N-1:0] s_request,
    input s_accept,

    output m_valid,
    output [N-1:0] m_grant,
    output [(N > 1 ? $clog2(N) : 1)-1:0] m_index
);

  localparam INDEX_W = N > 1 ? $clog2(N) : 1;
  localparam WIDE = 2 * N;
  localparam LEVELS = $clog2(WIDE);

  function [N-1:0] index_mask;
    input integer encoded_bit;
    integer requester;
    begin
      index_mask = {N{1'b0}};
      for (requester = 0; requester < N; requester = requester + 1) begin
        index_mask[requester] = ((requester >> encoded_bit) & 1) != 0;
      end
    end
  endfunction

  // requesters above the last accepted grant
  reg [N-1:0] mask_reg;

  wire [WIDE-1:0] candidates;
  wire [WIDE-1:0] seen;
  wire [WIDE-1:0] below;
  wire [WIDE-1:0] first;
  wire [N-1:0] mask_next;

  // the masked copy sits below the plain one, so one priority pass wraps around
  assign candidates = {s_request, s_request & mask_reg};

  // prefix or in log2 levels, one vector per level so that no vector feeds itself
  genvar level;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [WIDE-1:0] prefix;
      if (level == 0) begin : g_first
        assign prefix = candidates;
      end else begin : g_next
        assign prefix = g_level[level-1].prefix | (g_level[level-1].prefix << (1 << (level - 1)));
      end
    end
  endgenerate

  assign seen = g_level[LEVELS].prefix;
  assign below = {seen[WIDE-2:0], 1'b0};
  assign first = candidates & ~below;

  assign m_valid = |s_request;
  assign m_grant = first[N-1:0] | first[WIDE-1:N];

  genvar index_bit;
  generate
    for (index_bit = 0; index_bit < INDEX_W; index_bit = index_bit + 1) begin : g_index
      localparam [N-1:0] INDEX_MASK = index_mask(index_bit);
      assign m_index[index_bit] = |(m_grant & INDEX_MASK);
    end
  endgenerate

  // priority moves past the winner only when its grant is taken
  assign mask_next = seen[N-1] ? below[N-1:0] : below[WIDE-1:N];

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b1}};
    end else if (s_accept & m_valid) begin
      mask_reg <= mask_next;
    end
  end

endmodule
