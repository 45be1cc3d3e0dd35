`include "kmr_defs.vh"

module kmr_dir_write_chk #(
    parameter int STAGE = 4
) (
    input logic clk,
    input logic rst,
    input logic s_update_valid,
    input logic s_update_ready,
    input logic s_issue_valid,
    input logic [`KMR_DIR_SET_W-1:0] s_issue_set,
    input logic s_repair_valid,
    input logic [`KMR_DIR_SET_W-1:0] s_repair_set,
    input logic s_inject_arm,
    input logic m_inject_done,
    input logic armed,
    input logic hold_marked,
    input logic [STAGE-1:0] valid,
    input logic [STAGE-1:0] marks,
    input logic [STAGE*`KMR_DIR_SET_W-1:0] sets,
    input logic [STAGE*`KMR_DIR_WAY_W-1:0] ways,
    input logic [2*STAGE-1:0] picks,
    input logic [1:0] drain_go,
    input logic [STAGE-1:0] drained
);

  localparam int SET_W = `KMR_DIR_SET_W;
  localparam int WAY_W = `KMR_DIR_WAY_W;

  // a set and way is staged at most once, so drain order within the staging never matters
  genvar slot;
  genvar other;
  generate
    for (slot = 0; slot < STAGE; slot++) begin : g_unique
      for (other = slot + 1; other < STAGE; other++) begin : g_pair
        a_staged_once :
        assert property (@(posedge clk) disable iff (rst)
            !(valid[slot] && valid[other]
              && sets[slot*SET_W+:SET_W] == sets[other*SET_W+:SET_W]
              && ways[slot*WAY_W+:WAY_W] == ways[other*WAY_W+:WAY_W]));
      end
    end
  endgenerate

  a_ready_has_room :
  assert property (@(posedge clk) disable iff (rst) s_update_ready |-> !(&valid));
  a_pick_one_hot_low :
  assert property (@(posedge clk) disable iff (rst) $onehot0(picks[STAGE-1:0]));
  a_pick_one_hot_high :
  assert property (@(posedge clk) disable iff (rst) $onehot0(picks[2*STAGE-1:STAGE]));
  a_pick_valid :
  assert property (@(posedge clk) disable iff (rst)
      ((picks[STAGE-1:0] | picks[2*STAGE-1:STAGE]) & ~valid) == '0);
  a_drain_not_issue_half :
  assert property (@(posedge clk) disable iff (rst)
      s_issue_valid |-> !drain_go[s_issue_set[SET_W-1]]);
  a_drain_not_repair_half :
  assert property (@(posedge clk) disable iff (rst)
      s_repair_valid |-> !drain_go[s_repair_set[SET_W-1]]);
  a_drained_valid :
  assert property (@(posedge clk) disable iff (rst) (drained & ~valid) == '0);
  a_inject_once :
  assert property (@(posedge clk) disable iff (rst) m_inject_done |-> s_inject_arm || $past(
      s_inject_arm
  ));

  // one injection per arming
  logic injected;

  always @(posedge clk) begin
    if (rst || !s_inject_arm) begin
      injected <= 1'b0;
    end else if (m_inject_done) begin
      injected <= 1'b1;
    end
  end

  a_inject_once_per_arm :
  assert property (@(posedge clk) disable iff (rst) injected && s_inject_arm |-> !m_inject_done);

  // while an error is armed, no access forwards a write that may carry it
  a_inject_no_issue :
  assert property (@(posedge clk) disable iff (rst) armed && |(valid & marks) |-> !s_issue_valid);
  a_inject_marked_hold :
  assert property (@(posedge clk) disable iff (rst) hold_marked == (armed && |(valid & marks)));
  a_inject_no_forward :
  assert property (@(posedge clk) disable iff (rst)
      armed && s_update_valid && s_update_ready |-> !s_issue_valid && !$past(
      s_issue_valid, 1
  ) && !$past(
      s_issue_valid, 2
  ) && !$past(
      s_issue_valid, 3
  ));

endmodule

bind kmr_dir_write kmr_dir_write_chk #(
    .STAGE(STAGE)
) u_kmr_dir_write_chk (
    .clk(clk),
    .rst(rst),
    .s_update_valid(s_update_valid),
    .s_update_ready(s_update_ready),
    .s_issue_valid(s_issue_valid),
    .s_issue_set(s_issue_set),
    .s_repair_valid(s_repair_valid),
    .s_repair_set(s_repair_set),
    .s_inject_arm(s_inject_arm),
    .m_inject_done(m_inject_done),
    .armed(armed_reg),
    .hold_marked(hold_marked),
    .valid(valid_reg),
    .marks(mark_reg),
    .sets(m_stage_set),
    .ways(m_stage_way),
    .picks({pick_reg[1], pick_reg[0]}),
    .drain_go(drain_go),
    .drained(drained)
);
