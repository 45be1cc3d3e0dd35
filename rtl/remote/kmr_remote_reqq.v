`include "kmr_defs.vh"

module kmr_remote_reqq #(
    parameter DEPTH = 8
) (
    input clk,
    input rst,

    // sources in decision priority, each with its destination
    input s_wb_valid,
    output s_wb_ready,
    input [`KMR_LINK_W-1:0] s_wb_link,
    input [`KMR_LMSG_W-1:0] s_wb_msg,
    input s_evict_valid,
    output s_evict_ready,
    input [`KMR_LINK_W-1:0] s_evict_link,
    input [`KMR_LMSG_W-1:0] s_evict_msg,
    input s_esc_valid,
    output s_esc_ready,
    input [`KMR_LINK_W-1:0] s_esc_link,
    input [`KMR_LMSG_W-1:0] s_esc_msg,

    output m_valid,
    input m_ready,
    output [`KMR_LINK_W-1:0] m_link,
    output [`KMR_LMSG_W-1:0] m_msg
);

  localparam QUEUES = `KMR_LINKS + 1;
  localparam MSG_W = `KMR_LMSG_W;
  localparam LINK_W = `KMR_LINK_W;
  localparam OUT_W = LINK_W + MSG_W;

  wire [QUEUES-1:0] queue_ready;
  wire [QUEUES-1:0] queue_valid;
  wire [QUEUES*MSG_W-1:0] queue_msg;
  wire [QUEUES-1:0] queue_pop;
  reg [QUEUES-1:0] push_wb;
  reg [QUEUES-1:0] push_evict;
  reg [QUEUES-1:0] push_esc;
  reg [QUEUES-1:0] queue_push;
  reg [QUEUES*MSG_W-1:0] queue_data;

  // one push per queue and cycle, writeback before evict before escalation
  always @* begin : b_push
    integer queue;

    for (queue = 0; queue < QUEUES; queue = queue + 1) begin
      push_wb[queue] = s_wb_valid & (s_wb_link == queue[LINK_W-1:0]) & queue_ready[queue];
      push_evict[queue] = s_evict_valid & (s_evict_link == queue[LINK_W-1:0]) & queue_ready[queue]
          & ~push_wb[queue];
      push_esc[queue] = s_esc_valid & (s_esc_link == queue[LINK_W-1:0]) & queue_ready[queue]
          & ~push_wb[queue] & ~push_evict[queue];
      queue_push[queue] = push_wb[queue] | push_evict[queue] | push_esc[queue];
      queue_data[queue*MSG_W+:MSG_W] = push_wb[queue] ? s_wb_msg
          : push_evict[queue] ? s_evict_msg : s_esc_msg;
    end
  end

  assign s_wb_ready = |push_wb;
  assign s_evict_ready = |push_evict;
  assign s_esc_ready = |push_esc;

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
          .m_valid(queue_valid[slot]),
          .m_ready(queue_pop[slot]),
          .m_data(queue_msg[slot*MSG_W+:MSG_W]),
          .count(unused_count),
          .full(unused_full),
          .empty(unused_empty)
      );
    end
  endgenerate

  // round robin over the queue heads into the output stage
  wire out_ready;
  wire arb_valid;
  wire [QUEUES-1:0] grant;
  wire [$clog2(QUEUES)-1:0] grant_index;
  reg [OUT_W-1:0] out_data;
  reg [MSG_W-1:0] out_message;

  kmr_rr_arb #(
      .N(QUEUES)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .s_request(queue_valid),
      .s_accept(out_ready),
      .m_valid(arb_valid),
      .m_grant(grant),
      .m_index(grant_index)
  );

  assign queue_pop = grant & {QUEUES{out_ready}};

  always @* begin : b_select
    integer source;

    out_message = {MSG_W{1'b0}};
    for (source = 0; source < QUEUES; source = source + 1) begin
      out_message = out_message | (queue_msg[source*MSG_W+:MSG_W] & {MSG_W{grant[source]}});
    end
    out_data = {grant_index, out_message};
  end

  wire [1:0] unused_out_count;
  wire unused_out_full;
  wire unused_out_empty;

  kmr_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s_valid(arb_valid),
      .s_ready(out_ready),
      .s_data(out_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data({m_link, m_msg}),
      .count(unused_out_count),
      .full(unused_out_full),
      .empty(unused_out_empty)
  );

endmodule
