`include "kmr_defs.vh"

module kmr_remote_tracker_chk (
    input logic clk,
    input logic rst,
    input logic [`KMR_RT_ENTRIES-1:0] valid_reg,
    input logic [`KMR_RT_ENTRIES-1:0] seen0_reg,
    input logic [`KMR_RT_ENTRIES-1:0] seen1_reg,
    input logic [`KMR_LTT_REQ_ENTRIES-1:0] ltt_active_reg,
    input logic allocate,
    input logic [$clog2(`KMR_RT_ENTRIES)-1:0] free_entry,
    input logic grant_push,
    input logic grant_ready,
    input logic rsp_push,
    input logic rsp_ready,
    input logic dat_push,
    input logic fail_push,
    input logic fail_turn_reg,
    input logic [`KMR_RT_ENTRIES-1:0] failing,
    input logic [`KMR_RT_ENTRIES-1:0] expire,
    input logic [`KMR_RT_ENTRIES-1:0] waiting,
    input logic [2:0] link_down,
    input logic [2:0] m_contain_link
);

  // one entry per active LTT request entry
  a_entries_match_ltt :
  assert property (@(posedge clk) disable iff (rst) $countones(valid_reg) == $countones(ltt_active_reg));
  a_allocate_free :
  assert property (@(posedge clk) disable iff (rst) allocate |-> !valid_reg[free_entry]);

  // the grant and CompAck stages are never pushed while full
  a_grant_room :
  assert property (@(posedge clk) disable iff (rst) grant_push |-> grant_ready);
  a_rsp_room :
  assert property (@(posedge clk) disable iff (rst) rsp_push |-> rsp_ready);

  // a Data beat and an error grant never share a cycle, and an error grant whose turn has come is
  // not held back by Data
  a_one_grant_source :
  assert property (@(posedge clk) disable iff (rst) !(dat_push && fail_push));
  a_fail_turn :
  assert property (@(posedge clk) disable iff (rst) fail_turn_reg && |failing && grant_ready |-> fail_push);

  // only an entry that waits on a live link times out, and containment names only such links
  a_expire_waiting :
  assert property (@(posedge clk) disable iff (rst) (expire & ~waiting) == '0);
  a_contain_live :
  assert property (@(posedge clk) disable iff (rst) (m_contain_link & $past(link_down)) == '0);

  c_timeout :
  cover property (@(posedge clk) disable iff (rst) |expire);
  c_fail_beside_data :
  cover property (@(posedge clk) disable iff (rst) fail_push && $past(dat_push));
  c_waiting_ack :
  cover property (@(posedge clk) disable iff (rst) |(valid_reg & seen0_reg & seen1_reg));
  c_full :
  cover property (@(posedge clk) disable iff (rst) &valid_reg);

endmodule

bind kmr_remote_tracker kmr_remote_tracker_chk u_kmr_remote_tracker_chk (
    .clk(clk),
    .rst(rst),
    .valid_reg(valid_reg),
    .seen0_reg(seen0_reg),
    .seen1_reg(seen1_reg),
    .ltt_active_reg(ltt_active_reg),
    .allocate(allocate),
    .free_entry(free_entry),
    .grant_push(grant_push),
    .grant_ready(grant_ready),
    .rsp_push(rsp_push),
    .rsp_ready(rsp_ready),
    .dat_push(dat_push),
    .fail_push(fail_push),
    .fail_turn_reg(fail_turn_reg),
    .failing(failing),
    .expire(u_timeout.expire),
    .waiting(u_timeout.waiting),
    .link_down(link_down),
    .m_contain_link(m_contain_link)
);
