module kmr_scrub_chk #(
    parameter int INDEX_W    = 12,
    parameter int INTERVAL_W = 24,
    parameter int WAIT_LIMIT = 15
) (
    input logic clk,
    input logic rst,
    input logic s_enable,
    input logic [INTERVAL_W-1:0] cfg_scrub_interval,
    input logic m_valid,
    input logic m_late,
    input logic m_ready,
    input logic [INDEX_W-1:0] m_index
);

  a_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_index
  ));
  a_step :
  assert property (@(posedge clk) disable iff (rst) m_valid && m_ready |=> m_index == $past(
      m_index
  ) + 1'b1);
  a_stopped :
  assert property (@(posedge clk) disable iff (rst)
      !m_valid && (!s_enable || cfg_scrub_interval == 0) |=> !m_valid);

  // a read falls due in its first offered cycle, and its age counts from there
  logic valid_q;
  logic ready_q;
  logic due;
  logic started;
  logic steady;
  logic [INTERVAL_W:0] since;
  logic [INTERVAL_W:0] age;
  logic [INTERVAL_W:0] taken_age;
  logic [INTERVAL_W:0] expected_gap;

  assign due = m_valid && (!valid_q || ready_q);
  assign age = due ? '0 : since;
  assign expected_gap = taken_age + 1 > {1'b0, cfg_scrub_interval} ? taken_age + 1
      : {1'b0, cfg_scrub_interval};

  always @(posedge clk) begin
    if (rst) begin
      valid_q <= 1'b0;
      ready_q <= 1'b0;
      started <= 1'b0;
      steady <= 1'b0;
      since <= '0;
      taken_age <= '0;
    end else begin
      valid_q <= m_valid;
      ready_q <= m_ready;
      // the interval of the next read is loaded in the cycle before it falls due, so a SCRUB
      // write in the due cycle itself already lands in a different interval
      if (due) begin
        started <= 1'b1;
        steady  <= s_enable && $stable(cfg_scrub_interval);
        since   <= 1;
      end else begin
        if (!since[INTERVAL_W]) since <= since + 1'b1;
        steady <= steady && s_enable && $stable(cfg_scrub_interval);
      end
      if (m_valid && m_ready) taken_age <= age;
    end
  end

  // With a steady interval, the next read falls due SCRUB cycles after the last one fell due, or
  // in the cycle after it was taken if it waited longer than that.
  a_period :
  assert property (@(posedge clk) disable iff (rst)
      due && started && steady && s_enable && $stable(cfg_scrub_interval) && cfg_scrub_interval != 0
      |-> since == expected_gap);

  // a read is late once it has waited the limit
  a_late :
  assert property (@(posedge clk) disable iff (rst) m_late == (m_valid && age >= WAIT_LIMIT));

  c_step :
  cover property (@(posedge clk) disable iff (rst) m_valid && m_ready);
  c_late_taken :
  cover property (@(posedge clk) disable iff (rst) m_late && m_ready);
  c_overdue :
  cover property (@(posedge clk) disable iff (rst)
      m_valid && m_ready && cfg_scrub_interval > 1 ##1 m_valid);

endmodule

bind kmr_scrub kmr_scrub_chk #(
    .INDEX_W   (INDEX_W),
    .INTERVAL_W(INTERVAL_W),
    .WAIT_LIMIT(WAIT_LIMIT)
) u_kmr_scrub_chk (
    .clk(clk),
    .rst(rst),
    .s_enable(s_enable),
    .cfg_scrub_interval(cfg_scrub_interval),
    .m_valid(m_valid),
    .m_late(m_late),
    .m_ready(m_ready),
    .m_index(m_index)
);
