module kmr_fifo_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter OUTPUT_REG = 0
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic full,
    input logic empty
);

  logic [WIDTH-1:0] expected[$];

  initial begin
    assert (WIDTH * DEPTH <= 4096)
    else $error("kmr_fifo_chk: %0d x %0d bits is over the flop limit", DEPTH, WIDTH);
  end

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_ready && !m_valid);
  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> count == 0 && empty && !full);

  // occupancy
  a_count_limit :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);
  a_full_flag :
  assert property (@(posedge clk) disable iff (rst) full == (count == DEPTH));
  a_empty_flag :
  assert property (@(posedge clk) disable iff (rst) empty == (count == 0));
  a_valid_when_occupied :
  assert property (@(posedge clk) disable iff (rst) m_valid == !empty);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) full && !m_ready |-> !s_ready);
  a_ready_when_room :
  assert property (@(posedge clk) disable iff (rst) !full |-> s_ready);

  // output handshake
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid);
  a_data_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> $stable(m_data));

  // data order
  always @(posedge clk) begin
    if (rst) begin
      expected.delete();
    end else begin
      if (m_valid) begin
        assert (expected.size() != 0)
        else $error("kmr_fifo_chk: m_valid with nothing stored");
        if (expected.size() != 0) begin
          assert (m_data == expected[0])
          else $error("kmr_fifo_chk: m_data %h, expected %h", m_data, expected[0]);
        end
      end
      if (m_valid && m_ready && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (s_valid && s_ready) begin
        expected.push_back(s_data);
      end
    end
  end

endmodule

bind kmr_fifo kmr_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .OUTPUT_REG(OUTPUT_REG)
) u_kmr_fifo_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count),
    .full(full),
    .empty(empty)
);
