module kmr_sf_lookup_walk_chk #(
    parameter int SET_W = 11,
    parameter int DEPTH = 8,
    parameter int COUNT_W = 4,
    parameter int LATER_DEPTH = 16,
    parameter int LATER_COUNT_W = 5,
    parameter int WAIT = 32
) (
    input logic clk,
    input logic rst,
    input logic s_enable,
    input logic [3:0] m_lost_homes,
    input logic m_valid,
    input logic m_ready,
    input logic [SET_W-1:0] m_set,
    input logic s_record_valid,
    input logic s_record_again,
    input logic s_record_later,
    input logic [COUNT_W-1:0] again_count_reg,
    input logic [LATER_COUNT_W-1:0] later_count_reg,
    input logic [COUNT_W-1:0] inflight_reg,
    input logic [SET_W:0] sweep_left_reg,
    input logic m_active,
    input logic later_due,
    input logic [7:0] head_age
);

  // every walk lookup in flight has a slot in the first queue, so a record never finds it full
  a_reserved :
  assert property (@(posedge clk) disable iff (rst)
      int'(again_count_reg) + int'(inflight_reg) <= DEPTH);
  a_later_range :
  assert property (@(posedge clk) disable iff (rst) int'(later_count_reg) <= LATER_DEPTH);
  // the due flag registered a cycle ahead matches the age of the head
  a_later_due_ahead :
  assert property (@(posedge clk) disable iff (rst)
      later_due == (later_count_reg != 0 && int'(head_age) >= WAIT));
  a_record_in_flight :
  assert property (@(posedge clk) disable iff (rst) s_record_valid |-> inflight_reg != 0);

  // lost homes stay lost until reset, and a walk runs only once one is lost
  a_lost_kept :
  assert property (@(posedge clk) disable iff (rst)
      !$past(rst) |-> ($past(m_lost_homes) & ~m_lost_homes) == 0);
  a_lost_before_walk :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> s_enable && m_lost_homes != 0);

  // a pass reads at most every set from the sweep, and is over only when nothing is left
  a_sweep_range :
  assert property (@(posedge clk) disable iff (rst) int'(sweep_left_reg) <= (1 << SET_W));
  a_idle :
  assert property (@(posedge clk) disable iff (rst) !m_active |-> !m_valid);

  c_revisit :
  cover property (@(posedge clk) disable iff (rst) s_record_valid && s_record_again);
  c_queue_busy :
  cover property (@(posedge clk) disable iff (rst) again_count_reg >= 2);
  c_later :
  cover property (@(posedge clk) disable iff (rst) s_record_valid && !s_record_again && s_record_later);
  c_later_full :
  cover property (@(posedge clk) disable iff (rst) int'(later_count_reg) == LATER_DEPTH);
  c_walk_held :
  cover property (@(posedge clk) disable iff (rst) m_valid && !m_ready);

endmodule

bind kmr_sf_lookup_walk kmr_sf_lookup_walk_chk #(
    .SET_W($clog2(SETS)),
    .DEPTH(DEPTH),
    .COUNT_W($clog2(DEPTH + 1)),
    .LATER_DEPTH(LATER_DEPTH),
    .LATER_COUNT_W($clog2(LATER_DEPTH + 1)),
    .WAIT(DELAY)
) u_kmr_sf_lookup_walk_chk (
    .clk(clk),
    .rst(rst),
    .s_enable(s_enable),
    .m_lost_homes(m_lost_homes),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_set(m_set),
    .s_record_valid(s_record_valid),
    .s_record_again(s_record_again),
    .s_record_later(s_record_later),
    .again_count_reg(again_count_reg),
    .later_count_reg(later_count_reg),
    .inflight_reg(inflight_reg),
    .sweep_left_reg(sweep_left_reg),
    .m_active(m_active),
    .later_due(later_due_reg),
    .head_age(time_reg - later_time_reg[later_head_reg])
);
