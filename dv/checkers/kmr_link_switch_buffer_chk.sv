module kmr_link_switch_buffer_chk #(
    parameter int WIDTH = 64
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic head_valid,
    input logic tail_valid
);

  a_closed_in_reset :
  assert property (@(posedge clk) rst |-> !s_ready);
  a_ready_has_room :
  assert property (@(posedge clk) disable iff (rst) s_ready |-> !tail_valid);
  a_tail_behind_head :
  assert property (@(posedge clk) disable iff (rst) tail_valid |-> head_valid);
  a_output_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
  a_full_rate :
  assert property (@(posedge clk) disable iff (rst) !tail_valid |-> s_ready);

endmodule

bind kmr_link_switch_buffer kmr_link_switch_buffer_chk #(
    .WIDTH(WIDTH)
) u_kmr_link_switch_buffer_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .head_valid(head_valid_reg),
    .tail_valid(tail_valid_reg)
);
