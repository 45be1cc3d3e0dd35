`include "kmr_defs.vh"

module kmr_remote_reqq #(
    parameter DEPTH = 8
) (
    input clk,
    input rst,

    // sources in priority order, one stream per home except the Evict, which names its home
    input [`KMR_LINKS:0] s_wb_valid,
    output [`KMR_LINKS:0] s_wb_ready,
    input [(`KMR_LINKS+1)*`KMR_LMSG_W-1:0] s_wb_msg,
    input s_evict_valid,
    output s_evict_ready,
    input [`KMR_LINK_W-1:0] s_evict_link,
    input [`KMR_LMSG_W-1:0] s_evict_msg,
    input [`KMR_LINKS:0] s_esc_valid,
    output [`KMR_LINKS:0] s_esc_ready,
    input [(`KMR_LINKS+1)*`KMR_LMSG_W-1:0] s_esc_msg,

    // one stream per home, links 0-2 and the loopback
    output [`KMR_LINKS:0] m_valid,
    input [`KMR_LINKS:0] m_ready,
    output [(`KMR_LINKS+1)*`KMR_LMSG_W-1:0] m_msg
);

  localparam QUEUES = `KMR_LINKS + 1;
  localparam MSG_W = `KMR_LMSG_W;
  localparam LINK_W = `KMR_LINK_W;

  wire [QUEUES-1:0] queue_ready;
  reg [QUEUES-1:0] push_wb;
  reg [QUEUES-1:0] push_evict;
  reg [QUEUES-1:0] push_esc;
  reg [QUEUES-1:0] queue_push;
  reg [QUEUES*MSG_W-1:0] queue_data;

  // One push per queue and cycle, WriteBack before Evict before escalation. WriteBacks and
  // escalations wait in their own queues upstream, so this order keeps a request of a line behind
  // every WriteBack and Evict handed over before it.
  always @* begin : b_push
    integer queue;

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      push_wb[queue] = s_wb_valid[queue] & queue_ready[queue];
      push_evict[queue] = s_evict_valid & (s_evict_link == queue[LINK_W-1:0]) & queue_ready[queue]
          & ~push_wb[queue];
      push_esc[queue] = s_esc_valid[queue] & queue_ready[queue] & ~push_wb[queue]
          & ~push_evict[queue];
      queue_push[queue] = push_wb[queue] | push_evict[queue] | push_esc[queue];
      queue_data[queue*MSG_W+:MSG_W] = push_wb[queue] ? s_wb_msg[queue*MSG_W+:MSG_W]
          : push_evict[queue] ? s_evict_msg : s_esc_msg[queue*MSG_W+:MSG_W];
    end
  end

  assign s_wb_ready = push_wb;
  assign s_evict_ready = |push_evict;
  assign s_esc_ready = push_esc;

  // the queue heads leave on their own streams, so a home without credit holds no other
  genvar slot;
  generate
    for (slot = 0; slot < QUEUES; slot = slot + 1) begin : g_queue
      wire [$clog2(DEPTH+1)-1:0] unused_count;
      wire unused_full;
      wire unused_empty;

      kmr_fifo #(
          .WIDTH(MSG_W),
          .DEPTH(DEPTH)
      ) u_queue (
          .clk(clk),
          .rst(rst),
          .s_valid(queue_push[slot]),
          .s_ready(queue_ready[slot]),
          .s_data(queue_data[slot*MSG_W+:MSG_W]),
          .m_valid(m_valid[slot]),
          .m_ready(m_ready[slot]),
          .m_data(m_msg[slot*MSG_W+:MSG_W]),
          .count(unused_count),
          .full(unused_full),
          .empty(unused_empty)
      );
    end
  endgenerate

endmodule
