`include "kmr_defs.vh"

module kmr_remote_wb_chk (
    input logic clk,
    input logic rst,
    input logic [`KMR_WB_ENTRIES-1:0] valid_reg,
    input logic [`KMR_WB_ENTRIES-1:0] full_reg,
    input logic [`KMR_WB_ENTRIES-1:0] go_reg,
    input logic [`KMR_WB_ENTRIES-1:0] cancelled_reg,
    input logic [`KMR_WB_ENTRIES-1:0] snooping_reg,
    input logic [`KMR_WB_ENTRIES-1:0] launched_reg,
    input logic [`KMR_WB_ENTRIES-1:0] search_hit,
    input logic allocate,
    input logic [$clog2(`KMR_WB_ENTRIES)-1:0] free_entry,
    input logic issue,
    input logic unused_pending_ready,
    input logic read_valid,
    input logic unused_out_ready,
    input logic launch_load,
    input logic [$clog2(`KMR_WB_ENTRIES)-1:0] launch_entry,
    input logic [`KMR_WB_ENTRIES-1:0] dropping,
    input logic snoop_load,
    input logic [$clog2(`KMR_WB_ENTRIES)-1:0] s_wbsnp_index,
    input logic m_lost_valid,
    input logic m_lost_ready,
    input logic [39:0] m_lost_line,
    input logic [`KMR_WB_ENTRIES-1:0] expire,
    input logic [`KMR_WB_ENTRIES-1:0] waiting,
    input logic [`KMR_WB_ENTRIES-1:0] report_reg,
    input logic m_timeout_valid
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

  // lost line reports are a held stream, and a timeout is reported for an entry that waited
  a_lost_held :
  assert property (@(posedge clk) disable iff (rst) m_lost_valid && !m_lost_ready |=> m_lost_valid
      && $stable(m_lost_line));
  a_expire_waiting :
  assert property (@(posedge clk) disable iff (rst) (expire & ~waiting) == '0);
  a_timeout_reported :
  assert property (@(posedge clk) disable iff (rst) |report_reg |-> m_timeout_valid);

  // the search names at most one entry
  a_one_hit :
  assert property (@(posedge clk) disable iff (rst) $onehot0(search_hit));

  // reads are issued only with room reserved downstream
  a_pending_room :
  assert property (@(posedge clk) disable iff (rst) issue |-> unused_pending_ready);
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) read_valid |-> unused_out_ready);

  c_dropped :
  cover property (@(posedge clk) disable iff (rst) |dropping);
  c_timeout :
  cover property (@(posedge clk) disable iff (rst) |expire);
  c_lost_stalled :
  cover property (@(posedge clk) disable iff (rst) m_lost_valid && !m_lost_ready);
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
    .s_wbsnp_index(s_wbsnp_index),
    .m_lost_valid(m_lost_valid),
    .m_lost_ready(m_lost_ready),
    .m_lost_line(m_lost_line),
    .expire(u_timeout.expire),
    .waiting(u_timeout.waiting),
    .report_reg(u_timeout.report_reg),
    .m_timeout_valid(m_timeout_valid)
);
