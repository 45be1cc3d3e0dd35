module kmr_link_switch_merge_chk #(
    parameter int N = 4,
    parameter int PAIRS = 0
) (
    input logic clk,
    input logic rst,
    input logic [N-1:0] s_valid,
    input logic [N-1:0] s_ready,
    input logic [N-1:0] s_first,
    input logic [N-1:0] s_last,
    input logic [N-1:0] s_unlock,
    input logic lock_valid,
    input logic [N-1:0] lock
);

  a_one_taken :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_ready));
  a_taken_valid :
  assert property (@(posedge clk) disable iff (rst) (s_ready & ~s_valid) == '0);
  a_lock_one_hot :
  assert property (@(posedge clk) disable iff (rst) lock_valid |-> $onehot(lock));
  a_lock_only_holder :
  assert property (@(posedge clk) disable iff (rst) lock_valid |-> (s_ready & ~lock) == '0);
  a_lock_set :
  assert property (@(posedge clk) disable iff (rst)
      PAIRS != 0 && !lock_valid && (s_ready & s_valid & s_first) != '0 |=> lock_valid);
  a_lock_cleared :
  assert property (@(posedge clk) disable iff (rst)
      lock_valid && (s_ready & s_valid & s_last) != '0 |=> !lock_valid);
  a_lock_dropped :
  assert property (@(posedge clk) disable iff (rst)
      lock_valid && (lock & s_unlock) != '0 |=> !lock_valid);

endmodule

bind kmr_link_switch_merge kmr_link_switch_merge_chk #(
    .N(N),
    .PAIRS(PAIRS)
) u_kmr_link_switch_merge_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_first(s_first),
    .s_last(s_last),
    .s_unlock(s_unlock),
    .lock_valid(lock_valid),
    .lock(lock)
);
