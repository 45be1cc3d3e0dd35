`include "kmr_defs.vh"

module kmr_engine_queue_chk #(
    parameter int DEPTH   = 4,
    parameter int SLOT_W  = 64,
    parameter int SET_LSB = 0
) (
    input logic clk,
    input logic rst,
    input logic issue,
    input logic chain,
    input logic [`KMR_SF_SET_W-1:0] issue_set,
    input logic [DEPTH-1:0] slot_valid,
    input logic [DEPTH*SLOT_W-1:0] slots,
    input logic push,
    input logic [`KMR_SF_SET_W-1:0] push_set
);

  logic [DEPTH-1:0] waiting;

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      waiting[slot] = slot_valid[slot] && slots[slot*SLOT_W+SET_LSB+:`KMR_SF_SET_W] == issue_set;
    end
  end

  // every write of the event queue that was pushed before the issue cycle holds a lookup of its set
  a_issue_after_queued_write :
  assert property (@(posedge clk) disable iff (rst) issue && !chain |-> waiting == '0);

  // a write pushed in the issue cycle of its set is not seen by that lookup
  c_write_pushed_with_issue :
  cover property (@(posedge clk) disable iff (rst) issue && !chain && push && push_set == issue_set);

endmodule

bind kmr_engine kmr_engine_queue_chk #(
    .DEPTH  (`KMR_LTT_EVENT_WRITES),
    .SLOT_W (`KMR_CLUSTER_W + `KMR_SF_SET_W + `KMR_SF_WAY_W + 2 * `KMR_SF_DATA_W),
    .SET_LSB(2 * `KMR_SF_DATA_W + `KMR_SF_WAY_W)
) u_kmr_engine_queue_chk (
    .clk(clk),
    .rst(rst),
    .issue(u_lookup.issue),
    .chain(u_lookup.u_issue.chain),
    .issue_set(u_lookup.u_issue.c_set_reg),
    .slot_valid(u_update_queue.upd_slot_valid_reg),
    .slots(u_update_queue.upd_slot_reg),
    .push(u_update_queue.upd_push),
    .push_set(u_update_queue.s_set)
);
