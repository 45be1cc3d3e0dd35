module kmr_link_datq_chk #(
    parameter int WIDTH = 282,
    parameter int DEPTH = 64
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data
);

  logic [WIDTH-1:0] model[$];

  // reference queue
  always_ff @(posedge clk) begin
    if (rst) begin
      model.delete();
    end else begin
      if (m_valid && m_ready && model.size() != 0) void'(model.pop_front());
      if (s_valid) model.push_back(s_data);
    end
  end

  // the partner never sends more beats than the credits it was given
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) s_valid |-> model.size() < DEPTH + int'(m_valid && m_ready));
  a_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
  a_data :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> model.size() != 0 && m_data == model[0]);
  a_no_stall :
  assert property (@(posedge clk) disable iff (rst) model.size() != 0 |-> ##[0:3] m_valid);

endmodule

bind kmr_link_datq kmr_link_datq_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_kmr_link_datq_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data)
);
