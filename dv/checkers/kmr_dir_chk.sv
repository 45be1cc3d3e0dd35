`include "kmr_defs.vh"

module kmr_dir_chk (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic init_active,

    input logic s_lookup_valid,
    input logic s_lookup_ready,
    input logic s_lookup_release,
    input logic [`KMR_LINE_W-1:0] s_lookup_line,
    input logic s_walk_valid,
    input logic s_walk_ready,
    input logic [`KMR_DIR_SET_W-1:0] s_walk_set,
    input logic s_scrub_valid,
    input logic s_scrub_ready,
    input logic [`KMR_DIR_SET_W-1:0] s_scrub_set,
    input logic s_update_valid,
    input logic s_update_ready,
    input logic [`KMR_DIR_SET_W-1:0] s_update_set,
    input logic [`KMR_DIR_WAY_W-1:0] s_update_way,
    input logic [`KMR_DIR_DATA_W-1:0] s_update_entry,

    input logic issue_valid,
    input logic [`KMR_DIR_SET_W-1:0] issue_set,
    input logic walk_issue,
    input logic scrub_issue,
    input logic check_issue,
    input logic may_repair,
    input logic repair_valid,
    input logic [2*`KMR_DIR_WAYS-1:0] write_ways,

    input logic m_busy_valid,
    input logic [`KMR_DIR_SET_W-1:0] m_busy_set,

    input logic m_result_valid,
    input logic [1:0] m_result_op,
    input logic [`KMR_DIR_SET_W-1:0] m_result_set,
    input logic m_result_hit,
    input logic [`KMR_DIR_WAY_W-1:0] m_result_hit_way,
    input logic m_result_victim_valid,
    input logic m_result_victim_free,
    input logic [`KMR_DIR_WAY_W-1:0] m_result_victim_way,
    input logic [`KMR_DIR_WAYS*`KMR_DIR_DATA_W-1:0] m_result_entries,
    input logic [`KMR_DIR_WAYS-1:0] m_result_busy,
    input logic m_err_ce_valid,
    input logic m_err_ue_valid,
    input logic m_inject_done
);

  localparam int WAYS = `KMR_DIR_WAYS;
  localparam int DATA_W = `KMR_DIR_DATA_W;
  localparam int SET_W = `KMR_DIR_SET_W;
  localparam int LATENCY = 7;
  localparam int SWEEP = `KMR_DIR_SLICE_SETS / 2;
  localparam int CLAIM_WINDOW = 3;
  localparam int STATE_LSB = `KMR_DIR_E_OWNED + 1;
  localparam logic [1:0] OP_LOOKUP = 2'd0;

  logic lookup_accept;
  logic walk_accept;
  logic [1:0] victim_state;
  logic [1:0] hit_state;
  logic [WAYS-1:0] bcast_ways;

  assign lookup_accept = s_lookup_valid && s_lookup_ready;
  assign walk_accept = s_walk_valid && s_walk_ready;
  assign victim_state = m_result_entries[m_result_victim_way*DATA_W+STATE_LSB+:2];
  assign hit_state = m_result_entries[m_result_hit_way*DATA_W+STATE_LSB+:2];

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      bcast_ways[way] = m_result_entries[way*DATA_W+STATE_LSB+:2] == `KMR_DIR_ST_BCAST;
    end
  end

  // reset and sweep
  a_closed_in_reset :
  assert property (@(posedge clk)
      rst |-> !s_lookup_ready && !s_walk_ready && !s_scrub_ready && !s_update_ready);
  a_closed_before_init :
  assert property (@(posedge clk)
      (s_lookup_ready || s_walk_ready || s_scrub_ready || s_update_ready) |-> init_done);
  a_sweep_length :
  assert property (@(posedge clk) disable iff (rst) $fell(
      rst
  ) |-> !init_done [* SWEEP] ##1 init_done);
  a_init_stays :
  assert property (@(posedge clk) disable iff (rst) init_done |=> init_done);

  // input handshakes
  a_lookup_stable :
  assert property (@(posedge clk) disable iff (rst)
      s_lookup_valid && !s_lookup_ready |=> s_lookup_valid && $stable(
      s_lookup_line
  ) && $stable(
      s_lookup_release
  ));
  a_walk_stable :
  assert property (@(posedge clk) disable iff (rst)
      s_walk_valid && !s_walk_ready |=> s_walk_valid && $stable(
      s_walk_set
  ));
  a_scrub_stable :
  assert property (@(posedge clk) disable iff (rst)
      s_scrub_valid && !s_scrub_ready |=> s_scrub_valid && $stable(
      s_scrub_set
  ));
  a_update_stable :
  assert property (@(posedge clk) disable iff (rst)
      s_update_valid && !s_update_ready |=> s_update_valid && $stable(
      {s_update_set, s_update_way, s_update_entry}
  ));
  a_update_state :
  assert property (@(posedge clk) disable iff (rst)
      s_update_valid |-> s_update_entry[`KMR_DIR_E_STATE] ==
  `KMR_DIR_ST_INV
  || s_update_entry[`KMR_DIR_E_STATE] == `KMR_DIR_ST_VALID);

  // issue and fixed latency, a walk issued from the port or from its register
  a_one_issue :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      {lookup_accept, walk_issue, scrub_issue, check_issue}
  ));
  a_issue_matches :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid == (lookup_accept || walk_issue || scrub_issue || check_issue));
  a_latency :
  assert property (@(posedge clk) disable iff (rst) issue_valid |-> ##LATENCY m_result_valid);
  a_only_issued :
  assert property (@(posedge clk) disable iff (rst) m_result_valid |-> $past(issue_valid, LATENCY));
  a_result_set :
  assert property (@(posedge clk) disable iff (rst) m_result_valid |-> m_result_set == $past(
      issue_set, LATENCY
  ));
  a_busy_query :
  assert property (@(posedge clk) disable iff (rst) m_busy_valid |-> $past(
      issue_valid, 4
  ) && m_busy_set == $past(
      issue_set, 4
  ));

  // the single port of a half is never read and written together
  a_read_or_write_low :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid && !issue_set[SET_W-1] |-> write_ways[WAYS-1:0] == '0 && !init_active);
  a_read_or_write_high :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid && issue_set[SET_W-1] |-> write_ways[2*WAYS-1:WAYS] == '0 && !init_active);

  // a repair write follows a closed issue window
  a_repair_announced :
  assert property (@(posedge clk) disable iff (rst) repair_valid |-> $past(may_repair, 3));
  a_repair_alone :
  assert property (@(posedge clk) disable iff (rst) repair_valid |-> !issue_valid);

  // result contents
  a_hit_lookup_only :
  assert property (@(posedge clk) disable iff (rst)
      m_result_valid && (m_result_hit || m_result_victim_valid) |-> m_result_op == OP_LOOKUP);
  a_hit_valid_entry :
  assert property (@(posedge clk) disable iff (rst)
      m_result_valid && m_result_hit |-> hit_state == `KMR_DIR_ST_VALID);
  a_victim_not_hit :
  assert property (@(posedge clk) disable iff (rst)
      m_result_valid && m_result_hit && m_result_victim_valid |->
      m_result_victim_way != m_result_hit_way);
  a_victim_not_busy :
  assert property (@(posedge clk) disable iff (rst)
      m_result_valid && m_result_victim_valid |-> !m_result_busy[m_result_victim_way]);
  a_victim_state :
  assert property (@(posedge clk) disable iff (rst)
      m_result_valid && m_result_victim_valid |->
      victim_state == (m_result_victim_free ? `KMR_DIR_ST_INV : `KMR_DIR_ST_VALID));
  a_one_bcast :
  assert property (@(posedge clk) disable iff (rst) m_result_valid |-> $onehot0(bcast_ways));
  a_errors_with_result :
  assert property (@(posedge clk) disable iff (rst)
      m_err_ce_valid || m_err_ue_valid |-> m_result_valid);
  a_inject_pulse :
  assert property (@(posedge clk) disable iff (rst) m_inject_done |=> !m_inject_done);

  // sampled functions take ports only, because Verilator samples a local net after the clock
  // edge's updates

  // a way handed out by a lookup is not handed out again before its tracker marks it busy
  genvar distance;
  generate
    for (distance = 1; distance <= CLAIM_WINDOW; distance++) begin : g_claim
      a_claim_respected :
      assert property (@(posedge clk) disable iff (rst)
          m_result_valid && m_result_op == OP_LOOKUP && m_result_victim_valid
          && $past(
          m_result_valid && m_result_op == OP_LOOKUP && (m_result_hit || m_result_victim_valid),
          distance
      ) && $past(
          m_result_set, distance
      ) == m_result_set |-> m_result_victim_way != $past(
          m_result_hit ? m_result_hit_way : m_result_victim_way, distance
      ));
    end
  endgenerate

endmodule

bind kmr_dir kmr_dir_chk u_kmr_dir_chk (
    .clk(clk),
    .rst(rst),
    .init_done(m_init_done),
    .init_active(init_active_reg),
    .s_lookup_valid(s_lookup_valid),
    .s_lookup_ready(s_lookup_ready),
    .s_lookup_release(s_lookup_release),
    .s_lookup_line(s_lookup_line),
    .s_walk_valid(s_walk_valid),
    .s_walk_ready(s_walk_ready),
    .s_walk_set(s_walk_set),
    .s_scrub_valid(s_scrub_valid),
    .s_scrub_ready(s_scrub_ready),
    .s_scrub_set(s_scrub_set),
    .s_update_valid(s_update_valid),
    .s_update_ready(s_update_ready),
    .s_update_set(s_update_set),
    .s_update_way(s_update_way),
    .s_update_entry(s_update_entry),
    .issue_valid(issue_valid),
    .issue_set(issue_set),
    .walk_issue(walk_issue),
    .scrub_issue(scrub_issue),
    .check_issue(check_issue),
    .may_repair(may_repair),
    .repair_valid(repair_valid),
    .write_ways(write_ways),
    .m_busy_valid(m_busy_valid),
    .m_busy_set(m_busy_set),
    .m_result_valid(m_result_valid),
    .m_result_op(m_result_op),
    .m_result_set(m_result_set),
    .m_result_hit(m_result_hit),
    .m_result_hit_way(m_result_hit_way),
    .m_result_victim_valid(m_result_victim_valid),
    .m_result_victim_free(m_result_victim_free),
    .m_result_victim_way(m_result_victim_way),
    .m_result_entries(m_result_entries),
    .m_result_busy(m_result_busy),
    .m_err_ce_valid(m_err_ce_valid),
    .m_err_ue_valid(m_err_ue_valid),
    .m_inject_done(m_inject_done)
);
