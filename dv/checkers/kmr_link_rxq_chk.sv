module kmr_link_rxq_chk #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 32,
    parameter int SLOTS = 5
) (
    input logic clk,
    input logic rst,
    input logic [SLOTS-1:0] s_write,
    input logic [3*SLOTS-1:0] s_rank,
    input logic [2:0] s_count,
    input logic [SLOTS*WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data
);

  logic [WIDTH-1:0] model[$];

  // reference queue, slots in order
  always_ff @(posedge clk) begin
    if (rst) begin
      model.delete();
    end else begin
      if (m_valid && m_ready && model.size() != 0) void'(model.pop_front());
      for (int i = 0; i < SLOTS; i++) begin
        if (s_write[i]) model.push_back(s_data[i*WIDTH+:WIDTH]);
      end
    end
  end

  function automatic bit ranks_in_order(logic [SLOTS-1:0] write, logic [3*SLOTS-1:0] rank,
                                        logic [2:0] count);
    int seen = 0;
    for (int i = 0; i < SLOTS; i++) begin
      if (write[i]) begin
        if (int'(rank[3*i+:3]) != seen) return 0;
        seen++;
      end
    end
    return seen == int'(count);
  endfunction

  // the partner never sends more than the credits it was given
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) model.size() + int'(s_count) <= DEPTH + int'(m_valid && m_ready));
  a_ranks :
  assert property (@(posedge clk) disable iff (rst) ranks_in_order(s_write, s_rank, s_count));
  a_hold :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
  a_data :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> model.size() != 0 && m_data == model[0]);
  a_no_stall :
  assert property (@(posedge clk) disable iff (rst) model.size() != 0 |-> ##[0:2] m_valid);

endmodule

bind kmr_link_rxq kmr_link_rxq_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .SLOTS(SLOTS)
) u_kmr_link_rxq_chk (
    .clk(clk),
    .rst(rst),
    .s_write(s_write),
    .s_rank(s_rank),
    .s_count(s_count),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data)
);
