module kmr_slice_in_chk #(
    parameter int WIDTH = 64,
    parameter int DESTS = 1,
    parameter int OP_LSB = 56,
    parameter logic [3:0] FIRST_OP = 4'd0
) (
    input logic clk,
    input logic rst,
    input logic s_link_valid,
    input logic s_link_ready,
    input logic [1:0] s_link_link,
    input logic [WIDTH-1:0] s_link_data,
    input logic s_loop_valid,
    input logic s_loop_ready,
    input logic [WIDTH-1:0] s_loop_data,
    input logic [DESTS-1:0] m_valid,
    input logic [DESTS-1:0] m_ready,
    input logic [DESTS*2-1:0] m_link,
    input logic [DESTS*WIDTH-1:0] m_data
);

  // the registers hold their reset values from the second cycle of reset on
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= rst;

  a_quiet_in_reset :
  assert property (@(posedge clk) rst && in_reset |-> !s_link_ready && !s_loop_ready && m_valid == '0);

  function automatic int dest_of(input logic [WIDTH-1:0] data);
    if (DESTS == 1) return 0;
    return data[OP_LSB+:4] == FIRST_OP ? 0 : 1;
  endfunction

  // each destination gets exactly its messages, in the order taken, with the loopback as link 3
  logic [WIDTH+1:0] expected[DESTS][$];
  logic [WIDTH+1:0] head;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int dest = 0; dest < DESTS; dest++) expected[dest].delete();
    end else begin
      for (int dest = 0; dest < DESTS; dest++) begin
        if (m_valid[dest] && m_ready[dest]) begin
          assert (expected[dest].size() != 0)
          else $error("kmr_slice_in_chk: destination %0d got a message nobody sent it", dest);
          if (expected[dest].size() != 0) begin
            head = expected[dest].pop_front();
            assert (head == {m_link[dest*2+:2], m_data[dest*WIDTH+:WIDTH]})
            else $error("kmr_slice_in_chk: destination %0d got a changed or reordered message", dest);
          end
        end
      end
      if (s_link_valid && s_link_ready) begin
        assert (s_link_link != 2'd3)
        else $error("kmr_slice_in_chk: link 3 from the link switch");
        expected[dest_of(s_link_data)].push_back({s_link_link, s_link_data});
      end
      if (s_loop_valid && s_loop_ready) expected[dest_of(s_loop_data)].push_back({2'd3, s_loop_data});
    end
  end

  genvar dest;
  generate
    for (dest = 0; dest < DESTS; dest++) begin : g_dest
      a_held :
      assert property (@(posedge clk) disable iff (rst) m_valid[dest] && !m_ready[dest] |=> m_valid[dest]
          && $stable({m_link[dest*2+:2], m_data[dest*WIDTH+:WIDTH]}));
    end
  endgenerate

endmodule

bind kmr_slice_in kmr_slice_in_chk #(
    .WIDTH(WIDTH),
    .DESTS(DESTS),
    .OP_LSB(OP_LSB),
    .FIRST_OP(FIRST_OP)
) u_kmr_slice_in_chk (
    .clk(clk),
    .rst(rst),
    .s_link_valid(s_link_valid),
    .s_link_ready(s_link_ready),
    .s_link_link(s_link_link),
    .s_link_data(s_link_data),
    .s_loop_valid(s_loop_valid),
    .s_loop_ready(s_loop_ready),
    .s_loop_data(s_loop_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_link(m_link),
    .m_data(m_data)
);
