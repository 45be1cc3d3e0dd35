module kmr_remote_wb_chk (
    input logic clk,
    input logic rst,
    input logic [31:0] valid_reg,
    input logic [31:0] full_reg,
    input logic [31:0] go_reg,
    input logic [31:0] cancelled_reg,
    input logic [31:0] snooping_reg,
    input logic [31:0] launched_reg,
    input logic [31:0] search_hit,
    input logic allocate,
    input logic [4:0] free_entry,
    input logic issue,
    input logic unused_pending_ready,
    input logic [1:0] read_valid,
    input logic unused_out_ready,
    input logic launch_load,
    input logic [4:0] launch_entry,
    input logic [31:0] dropping,
    input logic snoop_load,
    input logic [4:0] s_wbsnp_index
);

  a_allocate_free :
  assert property (@(posedge clk) disable iff (rst) allocate |-> !valid_reg[free_entry]);

  // WbData starts only after WbGo, with both beats in and no snoop answer reading the entry
  a_launch :
  assert property (@(posedge clk) disable iff (rst) launch_load |-> go_reg[launch_entry]
      && full_reg[launch_entry] && !snooping_reg[launch_entry]);
  a_launched_after_go :
  assert property (@(posedge clk) disable iff (rst) (valid_reg & launched_reg & ~go_reg) == '0);
  a_snooped_cancelled :
  assert property (@(posedge clk) disable iff (rst) (valid_reg & snooping_reg & ~cancelled_reg) == '0);

  // a line of a lost home is never dropped while its data is read
  a_drop_not_launched :
  assert property (@(posedge clk) disable iff (rst) launch_load |-> !dropping[launch_entry]);
  a_drop_not_snooped :
  assert property (@(posedge clk) disable iff (rst) snoop_load |-> !dropping[s_wbsnp_index]);

  // the search names at most one entry
  a_one_hit :
  assert property (@(posedge clk) disable iff (rst) $onehot0(search_hit));

  // reads are issued only with room reserved downstream
  a_pending_room :
  assert property (@(posedge clk) disable iff (rst) issue |-> unused_pending_ready);
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) read_valid[0] |-> unused_out_ready);

  c_dropped :
  cover property (@(posedge clk) disable iff (rst) |dropping);
  c_full :
  cover property (@(posedge clk) disable iff (rst) &valid_reg);

endmodule

bind kmr_remote_wb kmr_remote_wb_chk u_kmr_remote_wb_chk (
    .clk(clk),
    .rst(rst),
    .valid_reg(valid_reg),
    .full_reg(full_reg),
    .go_reg(go_reg),
    .cancelled_reg(cancelled_reg),
    .snooping_reg(snooping_reg),
    .launched_reg(launched_reg),
    .search_hit(search_hit),
    .allocate(allocate),
    .free_entry(free_entry),
    .issue(issue),
    .unused_pending_ready(unused_pending_ready),
    .read_valid(read_valid),
    .unused_out_ready(unused_out_ready),
    .launch_load(launch_load),
    .launch_entry(launch_entry),
    .dropping(dropping),
    .snoop_load(snoop_load),
    .s_wbsnp_index(s_wbsnp_index)
);
