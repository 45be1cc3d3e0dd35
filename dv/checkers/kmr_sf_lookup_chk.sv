`include "kmr_defs.vh"

module kmr_sf_lookup_chk #(
    parameter int CLUSTERS = 4,
    parameter int SET_W = 11,
    parameter int BANK_W = 3,
    parameter int COUNT_W = 5,
    parameter int WAYS = 20,
    parameter int WAY_W = 5
) (
    input logic clk,
    input logic rst,
    input logic init_done,

    input logic s_snp_valid,
    input logic s_snp_ready,
    input logic s_req_valid,
    input logic s_req_ready,
    input logic s_upd_valid,
    input logic s_upd_ready,

    input logic c_valid_reg,
    input logic [SET_W-1:0] c_set_reg,
    input logic issue,
    input logic chain,
    input logic same_set,
    input logic cam_hit,
    input logic [5:0] stage_chain,
    input logic [CLUSTERS-1:0] dec_write_valid,
    input logic [CLUSTERS-1:0] dec_hold_valid,
    input logic dec_evict_valid,
    input logic r_valid_reg,
    input logic [SET_W-1:0] r_set_reg,
    input logic e_valid_reg,
    input logic [SET_W-1:0] e_set_reg,
    input logic f_valid_reg,
    input logic [SET_W-1:0] f_set_reg,
    input logic t_valid_reg,
    input logic [SET_W-1:0] t_set_reg,
    input logic d_valid_reg,
    input logic [SET_W-1:0] d_set_reg,
    input logic b_valid_reg,
    input logic [SET_W-1:0] b_set_reg,
    input logic update_hold,

    input logic [CLUSTERS-1:0] array_valid,
    input logic [CLUSTERS-1:0] update_read_valid,
    input logic [CLUSTERS*SET_W-1:0] update_read_set,
    input logic [CLUSTERS-1:0] update_result_valid,
    input logic [CLUSTERS*COUNT_W-1:0] free_count,

    input logic [CLUSTERS*WAYS-1:0] t_corrected_reg,
    input logic [CLUSTERS*WAYS-1:0] t_uncorrectable_reg,
    input logic [CLUSTERS*WAYS-1:0] hit_ways,
    input logic [CLUSTERS*WAYS-1:0] busy,
    input logic [CLUSTERS-1:0] compare_victim_valid,
    input logic [CLUSTERS-1:0] compare_victim_free,
    input logic [CLUSTERS*WAY_W-1:0] compare_victim_way,
    input logic m_rec_valid,
    input logic [CLUSTERS-1:0] m_rec_victim_valid,
    input logic [CLUSTERS-1:0] m_rec_victim_free,
    input logic [CLUSTERS-1:0] victim_locked,
    input logic walk_valid,
    input logic walk_accept,
    input logic [1:0] walk_run_reg,
    input logic walk_last_reg,
    input logic walk_offer,
    input logic scrub_valid,
    input logic scrub_late,
    input logic scrub_accept
);

  // no transfer before the initialization sweep has ended
  a_snoop_after_init :
  assert property (@(posedge clk) s_snp_ready |-> init_done && !rst);
  a_request_after_init :
  assert property (@(posedge clk) s_req_ready |-> init_done && !rst);
  a_update_after_init :
  assert property (@(posedge clk) s_upd_ready |-> init_done && !rst);

  // a lookup never issues while one of its set is between read and build, or while its set has
  // a write in the update path, unless it or the lookup ahead is only chained
  a_hold_read :
  assert property (@(posedge clk) disable iff (rst)
      issue && !chain && r_valid_reg && !stage_chain[5] |-> c_set_reg != r_set_reg);
  a_hold_ecc :
  assert property (@(posedge clk) disable iff (rst)
      issue && !chain && e_valid_reg && !stage_chain[4] |-> c_set_reg != e_set_reg);
  a_hold_forward :
  assert property (@(posedge clk) disable iff (rst)
      issue && !chain && f_valid_reg && !stage_chain[3] |-> c_set_reg != f_set_reg);
  a_hold_compare :
  assert property (@(posedge clk) disable iff (rst)
      issue && !chain && t_valid_reg && !stage_chain[2] |-> c_set_reg != t_set_reg);
  a_hold_decision :
  assert property (@(posedge clk) disable iff (rst)
      issue && !chain && d_valid_reg && !stage_chain[1] |-> c_set_reg != d_set_reg);
  a_hold_build :
  assert property (@(posedge clk) disable iff (rst)
      issue && !chain && b_valid_reg && !stage_chain[0] |-> c_set_reg != b_set_reg);
  a_hold_update :
  assert property (@(posedge clk) disable iff (rst) issue && !chain |-> !update_hold);

  // the same-set hold, registered a cycle ahead, matches the stages that the issue stage sees now
  a_same_set_ahead :
  assert property (@(posedge clk) disable iff (rst) c_valid_reg |-> same_set == |{
      r_valid_reg && !stage_chain[5] && r_set_reg == c_set_reg,
      e_valid_reg && !stage_chain[4] && e_set_reg == c_set_reg,
      f_valid_reg && !stage_chain[3] && f_set_reg == c_set_reg,
      t_valid_reg && !stage_chain[2] && t_set_reg == c_set_reg,
      d_valid_reg && !stage_chain[1] && d_set_reg == c_set_reg,
      b_valid_reg && !stage_chain[0] && b_set_reg == c_set_reg
  });
  a_records_apart :
  assert property (@(posedge clk) disable iff (rst)
      d_valid_reg && !stage_chain[1] ##1 d_valid_reg && !stage_chain[1] |-> d_set_reg != $past(
      d_set_reg
  ));
  a_records_six_apart :
  assert property (@(posedge clk) disable iff (rst)
      d_valid_reg && !stage_chain[1] ##6 d_valid_reg && !stage_chain[1] |-> d_set_reg != $past(
      d_set_reg, 6
  ));

  // a lookup that skips the holds is chained by its search, and its decision writes nothing
  a_chain_hit :
  assert property (@(posedge clk) disable iff (rst) issue && chain |-> cam_hit);
  a_chain_no_write :
  assert property (@(posedge clk) disable iff (rst)
      d_valid_reg && stage_chain[1] |-> dec_write_valid == 0 && dec_hold_valid == 0
      && !dec_evict_valid);

  // fixed latency of the arrays
  a_array_in_forward :
  assert property (@(posedge clk) disable iff (rst) array_valid == {CLUSTERS{f_valid_reg}});
  genvar cluster;
  generate
    for (cluster = 0; cluster < CLUSTERS; cluster++) begin : g_cluster
      a_update_latency :
      assert property (@(posedge clk) disable iff (rst)
          update_read_valid[cluster] |-> ##3 update_result_valid[cluster]);
      a_update_issued :
      assert property (@(posedge clk) disable iff (rst) update_result_valid[cluster] |-> $past(
          update_read_valid[cluster], 3
      ));
      a_update_bank :
      assert property (@(posedge clk) disable iff (rst) update_read_valid[cluster] && issue |->
          update_read_set[cluster*SET_W+:BANK_W] != c_set_reg[BANK_W-1:0]);

      // compare stage flags
      a_flags_exclusive :
      assert property (@(posedge clk) disable iff (rst) t_valid_reg |->
          (t_corrected_reg[cluster*WAYS+:WAYS] & t_uncorrectable_reg[cluster*WAYS+:WAYS]) == 0);

      // compare stage: one way per line, and a victim that is neither busy nor lost
      a_one_hit :
      assert property (@(posedge clk) disable iff (rst) t_valid_reg |-> $onehot0(
          hit_ways[cluster*WAYS+:WAYS]
      ));
      a_victim_range :
      assert property (@(posedge clk) disable iff (rst) t_valid_reg && compare_victim_valid[cluster]
          |-> int'(compare_victim_way[cluster*WAY_W+:WAY_W]) < WAYS);
      a_victim_not_busy :
      assert property (@(posedge clk) disable iff (rst) t_valid_reg && compare_victim_valid[cluster]
          |-> !busy[cluster*WAYS+compare_victim_way[cluster*WAY_W+:WAY_W]]);
      a_victim_correctable :
      assert property (@(posedge clk) disable iff (rst) t_valid_reg && compare_victim_valid[cluster]
          |-> !t_uncorrectable_reg[cluster*WAYS+compare_victim_way[cluster*WAY_W+:WAY_W]]);

      // a victim that holds a line is never the line of an operation in the CAM
      a_victim_not_locked :
      assert property (@(posedge clk) disable iff (rst)
          m_rec_valid && m_rec_victim_valid[cluster] && !m_rec_victim_free[cluster]
          |-> !victim_locked[cluster]);

      // room for the write of every lookup between issue and build
      a_room :
      assert property (@(posedge clk) disable iff (rst)
          int'(free_count[cluster*COUNT_W+:COUNT_W]) >= $countones(
          {r_valid_reg, e_valid_reg, f_valid_reg, t_valid_reg, d_valid_reg, b_valid_reg}
      ));
    end
  endgenerate


  // a request offered after three walk lookups in a row goes first
  a_walk_yields :
  assert property (@(posedge clk) disable iff (rst) walk_run_reg == 3 && s_req_valid |-> !walk_accept);

  // an offered walk lookup takes the slot after any other source's lookup
  a_walk_every_other :
  assert property (@(posedge clk) disable iff (rst)
      init_done && (!c_valid_reg || issue) && walk_valid && !walk_last_reg |-> walk_accept);
  a_walk_last :
  assert property (@(posedge clk) disable iff (rst) walk_accept |=> walk_last_reg);

  // a scrub read goes ahead of a request or walk lookup only once it is late, and an idle slot
  // or a late read behind no snoop takes it
  a_scrub_yields :
  assert property (@(posedge clk) disable iff (rst)
      scrub_accept && (s_req_valid || walk_offer) |-> scrub_late);
  a_scrub_idle_slot :
  assert property (@(posedge clk) disable iff (rst)
      init_done && (!c_valid_reg || issue) && scrub_valid && !s_snp_valid
      && !(walk_valid && !walk_last_reg) && (scrub_late || !s_req_valid && !walk_offer)
      |-> scrub_accept);

  c_scrub_late :
  cover property (@(posedge clk) disable iff (rst) scrub_accept && scrub_late && s_req_valid);
  c_scrub_idle :
  cover property (@(posedge clk) disable iff (rst) scrub_accept && !scrub_late);

  c_walk_before_snoop :
  cover property (@(posedge clk) disable iff (rst) walk_accept && s_snp_valid);
  c_walk_beside_request :
  cover property (@(posedge clk) disable iff (rst) walk_run_reg == 3 && s_req_valid && s_req_ready);
  c_hold :
  cover property (@(posedge clk) disable iff (rst) c_valid_reg && init_done && !issue);
  c_same_set_seven_apart :
  cover property (@(posedge clk) disable iff (rst)
      d_valid_reg ##7 d_valid_reg && d_set_reg == $past(
      d_set_reg, 7
  ));
  c_update_hold :
  cover property (@(posedge clk) disable iff (rst) c_valid_reg && update_hold);
  c_chain_past_set :
  cover property (@(posedge clk) disable iff (rst) issue && chain && same_set);
  c_chain_past_update :
  cover property (@(posedge clk) disable iff (rst) issue && chain && update_hold);
  c_behind_chain :
  cover property (@(posedge clk) disable iff (rst)
      issue && !chain && (stage_chain & {
    r_valid_reg && r_set_reg == c_set_reg,
    e_valid_reg && e_set_reg == c_set_reg,
    f_valid_reg && f_set_reg == c_set_reg,
    t_valid_reg && t_set_reg == c_set_reg,
    d_valid_reg && d_set_reg == c_set_reg,
    b_valid_reg && b_set_reg == c_set_reg
  }) != 0);
  c_victim_locked :
  cover property (@(posedge clk) disable iff (rst)
      m_rec_valid && (victim_locked & ~m_rec_victim_free) != 0);

endmodule

bind kmr_sf_lookup kmr_sf_lookup_chk #(
    .CLUSTERS(`KMR_CLUSTERS),
    .SET_W(`KMR_SF_SET_W),
    .BANK_W(`KMR_SF_BANK_W),
    .COUNT_W($clog2(QUEUE_DEPTH + 1)),
    .WAYS(`KMR_SF_WAYS),
    .WAY_W(`KMR_SF_WAY_W)
) u_kmr_sf_lookup_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .s_snp_valid(s_snp_valid),
    .s_snp_ready(s_snp_ready),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_upd_valid(s_upd_valid),
    .s_upd_ready(s_upd_ready),
    .c_valid_reg(u_issue.c_valid_reg),
    .c_set_reg(u_issue.c_set_reg),
    .issue(issue),
    .chain(u_issue.chain),
    .same_set(u_issue.same_set),
    .cam_hit(cam_hit),
    .stage_chain({r_chain_reg, e_chain_reg, f_chain_reg, t_chain_reg, d_chain_reg, b_chain_reg}),
    .dec_write_valid(s_dec_write_valid),
    .dec_hold_valid(s_dec_hold_valid),
    .dec_evict_valid(s_dec_evict_valid),
    .r_valid_reg(r_valid_reg),
    .r_set_reg(r_set_reg),
    .e_valid_reg(e_valid_reg),
    .e_set_reg(e_set_reg),
    .f_valid_reg(f_valid_reg),
    .f_set_reg(f_set_reg),
    .t_valid_reg(t_valid_reg),
    .t_set_reg(t_set_reg),
    .d_valid_reg(u_record.d_valid_reg),
    .d_set_reg(u_record.d_set_reg),
    .b_valid_reg(u_record.b_valid_reg),
    .b_set_reg(u_record.b_set_reg),
    .update_hold(update_hold),
    .array_valid(array_valid),
    .update_read_valid(update_read_valid),
    .update_read_set(update_read_set),
    .update_result_valid(update_result_valid),
    .free_count(u_update.free_count),
    .t_corrected_reg(t_corrected_reg),
    .t_uncorrectable_reg(t_uncorrectable_reg),
    .hit_ways({
      u_record.g_cluster[3].hit_ways,
      u_record.g_cluster[2].hit_ways,
      u_record.g_cluster[1].hit_ways,
      u_record.g_cluster[0].hit_ways
    }),
    .busy({
      u_record.g_cluster[3].busy,
      u_record.g_cluster[2].busy,
      u_record.g_cluster[1].busy,
      u_record.g_cluster[0].busy
    }),
    .compare_victim_valid(u_record.compare_victim_valid),
    .compare_victim_free(u_record.compare_victim_free),
    .compare_victim_way(u_record.compare_victim_way),
    .m_rec_valid(m_rec_valid),
    .m_rec_victim_valid(m_rec_victim_valid),
    .m_rec_victim_free(m_rec_victim_free),
    .victim_locked(victim_locked),
    .walk_valid(u_issue.walk_valid),
    .walk_accept(u_issue.walk_accept),
    .walk_run_reg(u_issue.walk_run_reg),
    .walk_last_reg(u_issue.walk_last_reg),
    .walk_offer(u_issue.walk_offer),
    .scrub_valid(u_issue.scrub_valid),
    .scrub_late(u_issue.scrub_late),
    .scrub_accept(u_issue.scrub_accept)
);
