`include "kmr_defs.vh"

module kmr_link_switch_queue_chk #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 32
) (
    input logic clk,
    input logic rst,
    input logic s_down,
    input logic s_valid,
    input logic s_ready,
    input logic [`KMR_SLICE_W-1:0] s_slice,
    input logic [`KMR_SLICES-1:0] m_valid,
    input logic [`KMR_SLICES-1:0] m_ready,
    input logic [`KMR_SLICES*$clog2(DEPTH+1)-1:0] count,
    input logic [`KMR_SLICES-1:0] full,
    input logic [`KMR_SLICES-1:0] in_flight,
    input logic [`KMR_SLICES-1:0] head_room,
    input logic [`KMR_SLICES-1:0] read_here,
    input logic [`KMR_SLICES-1:0] push_here
);

  localparam int SLICES = `KMR_SLICES;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  initial begin
    a_depth_power_of_two :
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("kmr_link_switch_queue: DEPTH must be a power of two");
  end

  a_closed_in_reset :
  assert property (@(posedge clk) rst |-> !s_ready && m_valid == '0);
  a_closed_when_down :
  assert property (@(posedge clk) disable iff (rst) s_down |-> !s_ready && m_valid == '0);
  a_one_read :
  assert property (@(posedge clk) disable iff (rst) $onehot0(read_here));

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice++) begin : g_slice
      logic [COUNT_W-1:0] slice_count;

      assign slice_count = count[slice*COUNT_W+:COUNT_W];

      // regions
      a_count_bound :
      assert property (@(posedge clk) disable iff (rst) int'(slice_count) <= DEPTH);
      a_full_flag :
      assert property (@(posedge clk) disable iff (rst || s_down)
          full[slice] == (int'(slice_count) == DEPTH));
      a_no_read_empty :
      assert property (@(posedge clk) disable iff (rst) read_here[slice] |-> slice_count != '0);
      a_no_write_full :
      assert property (@(posedge clk) disable iff (rst) push_here[slice] |-> !full[slice]);

      // a head buffer always takes the data of its read
      a_head_room :
      assert property (@(posedge clk) disable iff (rst || s_down) in_flight[slice] |-> head_room[slice]);

      // the slice sees its head until it takes it
      a_head_held :
      assert property (@(posedge clk) disable iff (rst || s_down)
          m_valid[slice] && !m_ready[slice] |=> m_valid[slice] || s_down);
    end
  endgenerate

endmodule

bind kmr_link_switch_queue kmr_link_switch_queue_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_kmr_link_switch_queue_chk (
    .clk(clk),
    .rst(rst),
    .s_down(s_down),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_slice(s_slice),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .count(count_reg),
    .full(full_reg),
    .in_flight(in_flight_reg),
    .head_room({g_head[3].room, g_head[2].room, g_head[1].room, g_head[0].room}),
    .read_here(read_here),
    .push_here(push_here)
);
