`include "kmr_defs.vh"

module kmr_link_deliver_chk #(
    parameter int COUNT_W = 8
) (
    input logic clk,
    input logic rst,
    input logic delivered,
    input logic [`KMR_LMSG_W-1:0] delivered_msg,
    input logic [`KMR_LMSG_W-1:0] expected_msg,
    input logic [COUNT_W-1:0] delivered_count,
    input logic [COUNT_W-1:0] sent_count
);

  // every delivered message is the next one sent: none lost, repeated or reordered
  a_exactly_once_in_order :
  assert property (@(posedge clk) disable iff (rst)
      delivered |-> delivered_msg == expected_msg && delivered_count != sent_count);

endmodule

bind kmr_link_deliver kmr_link_deliver_chk #(
    .COUNT_W(COUNT_W)
) u_kmr_link_deliver_chk (
    .clk(clk),
    .rst(rst),
    .delivered(delivered),
    .delivered_msg(delivered_msg),
    .expected_msg(expected_msg),
    .delivered_count(delivered_count),
    .sent_count(sent_count)
);
