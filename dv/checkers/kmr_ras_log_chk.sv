module kmr_ras_log_chk #(
    parameter int EVENTS_W = 6
) (
    input logic clk,
    input logic rst,
    input logic [EVENTS_W-1:0] s_event_count,
    input logic s_clear,
    input logic m_valid,
    input logic m_overflow,
    input logic [15:0] m_count
);

  // a log holds an error exactly when it has counted one
  a_valid_with_count :
  assert property (@(posedge clk) disable iff (rst) m_valid == (m_count != 0));
  a_overflow_after_two :
  assert property (@(posedge clk) disable iff (rst) m_overflow |-> m_valid && m_count >= 2);
  a_events_counted :
  assert property (@(posedge clk) disable iff (rst) !s_clear
      |=> int'(m_count) == ((int'($past(m_count)) + int'($past(s_event_count)) > 65535) ? 65535
      : int'($past(m_count)) + int'($past(s_event_count))));
  a_several_overflow :
  assert property (@(posedge clk) disable iff (rst) s_event_count > 1 |=> m_overflow);
  a_count_saturates :
  assert property (@(posedge clk) disable iff (rst) m_count == 16'hFFFF && !s_clear |=> m_count == 16'hFFFF);
  a_event_survives_clear :
  assert property (@(posedge clk) disable iff (rst) s_event_count != 0 && s_clear |=> m_valid
      && m_count == 16'($past(s_event_count)) && m_overflow == ($past(s_event_count) > 1));
  a_count_steady :
  assert property (@(posedge clk) disable iff (rst) s_event_count == 0 && !s_clear |=> $stable(
      m_count
  ) && $stable(
      m_valid
  ));

endmodule

bind kmr_ras_log kmr_ras_log_chk #(
    .EVENTS_W(EVENTS_W)
) u_kmr_ras_log_chk (
    .clk(clk),
    .rst(rst),
    .s_event_count(s_event_count),
    .s_clear(s_clear),
    .m_valid(m_valid),
    .m_overflow(m_overflow),
    .m_count(m_count)
);
