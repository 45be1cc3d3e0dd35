module kmr_link_txq_chk #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic [WIDTH-1:0] m_head,
    input logic [WIDTH-1:0] m_second,
    input logic m_has_one,
    input logic m_has_two,
    input logic [1:0] s_pop
);

  logic [WIDTH-1:0] model[$];

  // reference queue
  always_ff @(posedge clk) begin
    if (rst) begin
      model.delete();
    end else begin
      for (int i = 0; i < int'(s_pop) && model.size() != 0; i++) void'(model.pop_front());
      if (s_valid && s_ready) model.push_back(s_data);
    end
  end

  a_pop_held :
  assert property (@(posedge clk) disable iff (rst)
      s_pop != 2'd3 && (s_pop != 2'd2 || m_has_two) && (s_pop != 2'd1 || m_has_one));
  a_flags :
  assert property (@(posedge clk) disable iff (rst)
      m_has_one == (model.size() >= 1) && m_has_two == (model.size() >= 2)
      && s_ready == (model.size() < DEPTH));
  a_head :
  assert property (@(posedge clk) disable iff (rst) m_has_one |-> m_head == model[0]);
  a_second :
  assert property (@(posedge clk) disable iff (rst) m_has_two |-> m_second == model[1]);

endmodule

bind kmr_link_txq kmr_link_txq_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_kmr_link_txq_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_head(m_head),
    .m_second(m_second),
    .m_has_one(m_has_one),
    .m_has_two(m_has_two),
    .s_pop(s_pop)
);
