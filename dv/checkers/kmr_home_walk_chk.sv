`include "kmr_defs.vh"

module kmr_home_walk_chk #(
    parameter int LATENCY = 7
) (
    input logic clk,
    input logic rst,
    input logic wait_reg,
    input logic issue_reg,
    input logic running_reg,
    input logic result_mine,
    input logic walk_mine,
    input logic allocate,
    input logic candidate_reg,
    input logic clean_wait_reg,
    input logic s_clean_busy,
    input logic s_reserved_free,
    input logic [`KMR_LINKS-1:0] pass_reg,
    input logic [`KMR_LINKS-1:0] done_reg,
    input logic [`KMR_LINKS-1:0] cleaning_reg,
    input logic [`KMR_LINKS-1:0] link_down,
    input logic scrub_take,
    input logic m_walk_valid,
    input logic s_walk_ready,
    input logic m_scrub_valid,
    input logic s_scrub_ready
);

  // one set in flight at a time, and its result no sooner than the directory latency after it was
  // taken, because the directory may hold it for a few cycles first
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (rst) !(wait_reg && issue_reg));
  a_result_expected :
  assert property (@(posedge clk) disable iff (rst) result_mine |-> wait_reg);
  a_result_latency :
  assert property (@(posedge clk) disable iff (rst) walk_mine |=> !result_mine [* LATENCY - 1]);

  // one clean-up at a time, and the set is read again only after it has ended
  a_allocate_candidate :
  assert property (@(posedge clk) disable iff (rst) allocate |-> candidate_reg && running_reg
      && s_reserved_free && !clean_wait_reg);
  a_one_clean :
  assert property (@(posedge clk) disable iff (rst) allocate |-> !s_clean_busy);
  a_reread_after_clean :
  assert property (@(posedge clk) disable iff (rst) clean_wait_reg |-> !issue_reg && !wait_reg);

  // only lost links are cleaned, and a finished link stays finished
  a_cleaning_down :
  assert property (@(posedge clk) disable iff (rst) (cleaning_reg & ~link_down) == '0);
  a_done_cleaning :
  assert property (@(posedge clk) disable iff (rst) (done_reg & ~cleaning_reg) == '0);
  a_done_kept :
  assert property (@(posedge clk) disable iff (rst) ($past(done_reg) & ~done_reg) == '0);

  // a set offered and not taken stays offered
  a_walk_held :
  assert property (@(posedge clk) disable iff (rst) m_walk_valid && !s_walk_ready |=> m_walk_valid);
  a_scrub_held :
  assert property (@(posedge clk) disable iff (rst) m_scrub_valid && !s_scrub_ready |=> m_scrub_valid);

  c_scrub_waits :
  cover property (@(posedge clk) disable iff (rst) m_scrub_valid && !s_scrub_ready);

  c_clean :
  cover property (@(posedge clk) disable iff (rst) allocate);
  c_clean_waits :
  cover property (@(posedge clk) disable iff (rst) candidate_reg && !s_reserved_free);
  c_done :
  cover property (@(posedge clk) disable iff (rst) done_reg != '0);

endmodule

bind kmr_home_walk kmr_home_walk_chk u_kmr_home_walk_chk (
    .clk(clk),
    .rst(rst),
    .wait_reg(wait_reg),
    .issue_reg(issue_reg),
    .running_reg(running_reg),
    .result_mine(result_mine),
    .walk_mine(walk_mine),
    .allocate(allocate),
    .candidate_reg(candidate_reg),
    .clean_wait_reg(clean_wait_reg),
    .s_clean_busy(s_clean_busy),
    .s_reserved_free(s_reserved_free),
    .pass_reg(pass_reg),
    .done_reg(done_reg),
    .cleaning_reg(cleaning_reg),
    .link_down(link_down),
    .scrub_take(scrub_take),
    .m_walk_valid(m_walk_valid),
    .s_walk_ready(s_walk_ready),
    .m_scrub_valid(m_scrub_valid),
    .s_scrub_ready(s_scrub_ready)
);
