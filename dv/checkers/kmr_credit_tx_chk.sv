module kmr_credit_tx_chk #(
    parameter MAX = 16
) (
    input logic clk,
    input logic rst,
    input logic s_credit_return,
    input logic s_send,
    input logic has_credit,
    input logic [$clog2(MAX+1)-1:0] count
);

  a_no_credit_in_reset :
  assert property (@(posedge clk) rst |-> !has_credit);
  a_zero_after_reset :
  assert property (@(posedge clk) rst |=> count == 0);
  a_send_needs_credit :
  assert property (@(posedge clk) disable iff (rst) s_send |-> has_credit);
  a_count_limit :
  assert property (@(posedge clk) disable iff (rst) count <= MAX);
  a_no_return_past_max :
  assert property (@(posedge clk) disable iff (rst) s_credit_return && !s_send |-> count < MAX);
  a_has_credit_matches :
  assert property (@(posedge clk) disable iff (rst) has_credit == (count != 0));

endmodule

bind kmr_credit_tx kmr_credit_tx_chk #(
    .MAX(MAX)
) u_kmr_credit_tx_chk (
    .clk(clk),
    .rst(rst),
    .s_credit_return(s_credit_return),
    .s_send(s_send),
    .has_credit(has_credit),
    .count(count)
);
