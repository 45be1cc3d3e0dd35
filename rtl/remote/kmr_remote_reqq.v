`include "kmr_defs.vh"

module kmr_remote_reqq #(
    parameter DEPTH = 8,
    parameter EVICT_DEPTH = 8
) (
    input clk,
    input rst,

    // WriteBacks and reads, one stream per home, WriteBack first
    input [`KMR_LINKS:0] s_wb_valid,
    output [`KMR_LINKS:0] s_wb_ready,
    input [(`KMR_LINKS+1)*`KMR_LMSG_W-1:0] s_wb_msg,
    input [`KMR_LINKS:0] s_esc_valid,
    output [`KMR_LINKS:0] s_esc_ready,
    input [(`KMR_LINKS+1)*`KMR_LMSG_W-1:0] s_esc_msg,

    // posted Evicts, taken in every cycle and dropped while their home's queue is full
    input s_evict_valid,
    input [`KMR_LINK_W-1:0] s_evict_link,
    input [`KMR_LINE_W-1:0] s_evict_line,

    // one stream per home, links 0-2 and the loopback
    output [`KMR_LINKS:0] m_valid,
    input [`KMR_LINKS:0] m_ready,
    output [(`KMR_LINKS+1)*`KMR_LMSG_W-1:0] m_msg
);

  localparam QUEUES = `KMR_LINKS + 1;
  localparam MSG_W = `KMR_LMSG_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam LINK_W = `KMR_LINK_W;

  // Each home has a queue for its WriteBacks and reads and one for its Evicts. An Evict leaves ahead
  // of the other queue's head unless that head is already offered, so a read never passes an
  // earlier Evict of its line, and the Evicts of a home without REQ credit are dropped rather
  // than held, so that they never stop the Evicts of the other homes.
  genvar home;
  generate
    for (home = 0; home < QUEUES; home = home + 1) begin : g_home
      localparam [LINK_W-1:0] THIS_LINK = home;

      wire request_ready;
      wire request_push;
      wire [MSG_W-1:0] request_data;
      wire request_valid;
      wire [MSG_W-1:0] request_msg;
      wire [$clog2(DEPTH+1)-1:0] unused_request_count;
      wire unused_request_full;
      wire unused_request_empty;
      wire evict_full;
      wire evict_push;
      wire unused_evict_ready;
      wire evict_valid;
      wire [LINE_W-1:0] evict_line;
      wire [$clog2(EVICT_DEPTH+1)-1:0] unused_evict_count;
      wire unused_evict_empty;
      wire send_evict;
      reg held_reg;
      reg held_evict_reg;
      reg [MSG_W-1:0] evict_msg;

      // one push per cycle, WriteBack before read
      assign s_wb_ready[home] = s_wb_valid[home] & request_ready;
      assign s_esc_ready[home] = s_esc_valid[home] & request_ready & ~s_wb_valid[home];
      assign request_push = s_wb_ready[home] | s_esc_ready[home];
      assign request_data = s_wb_valid[home] ? s_wb_msg[home*MSG_W+:MSG_W]
          : s_esc_msg[home*MSG_W+:MSG_W];

      kmr_fifo #(
          .WIDTH(MSG_W),
          .DEPTH(DEPTH)
      ) u_request (
          .clk(clk),
          .rst(rst),
          .s_valid(request_push),
          .s_ready(request_ready),
          .s_data(request_data),
          .m_valid(request_valid),
          .m_ready(m_ready[home] & ~send_evict),
          .m_data(request_msg),
          .count(unused_request_count),
          .full(unused_request_full),
          .empty(unused_request_empty)
      );

      assign evict_push = s_evict_valid & (s_evict_link == THIS_LINK) & ~evict_full;

      kmr_fifo #(
          .WIDTH(LINE_W),
          .DEPTH(EVICT_DEPTH)
      ) u_evict (
          .clk(clk),
          .rst(rst),
          .s_valid(evict_push),
          .s_ready(unused_evict_ready),
          .s_data(s_evict_line),
          .m_valid(evict_valid),
          .m_ready(m_ready[home] & send_evict),
          .m_data(evict_line),
          .count(unused_evict_count),
          .full(evict_full),
          .empty(unused_evict_empty)
      );

      // the message offered last cycle and not taken is offered again
      assign send_evict = held_reg ? held_evict_reg : evict_valid;

      always @(posedge clk) begin
        if (rst) begin
          held_reg <= 1'b0;
          held_evict_reg <= 1'b0;
        end else begin
          held_reg <= m_valid[home] & ~m_ready[home];
          held_evict_reg <= send_evict;
        end
      end

      always @* begin
        evict_msg = {MSG_W{1'b0}};
        evict_msg[`KMR_LMSG_LINE] = evict_line;
        evict_msg[`KMR_LMSG_OP] = `KMR_LOP_EVICT;
      end

      assign m_valid[home] = evict_valid | request_valid;
      assign m_msg[home*MSG_W+:MSG_W] = send_evict ? evict_msg : request_msg;
    end
  endgenerate

endmodule
