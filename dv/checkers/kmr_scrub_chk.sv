module kmr_scrub_chk #(
    parameter int INDEX_W    = 12,
    parameter int INTERVAL_W = 24
) (
    input logic clk,
    input logic rst,
    input logic s_enable,
    input logic [INTERVAL_W-1:0] cfg_scrub_interval,
    input logic m_valid,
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
  a_interval :
  assert property (@(posedge clk) disable iff (rst)
      m_valid && m_ready && cfg_scrub_interval > 1 |=> !m_valid);

  // with a steady interval and an idle lookup, reads are offered exactly SCRUB cycles apart
  logic [INTERVAL_W:0] since;
  logic steady;

  always @(posedge clk) begin
    if (rst) begin
      since  <= '0;
      steady <= 1'b0;
    end else if (m_valid && m_ready) begin
      since  <= 1;
      steady <= 1'b1;
    end else begin
      if (!since[INTERVAL_W]) since <= since + 1'b1;
      steady <= steady && s_enable && $stable(cfg_scrub_interval);
    end
  end

  a_period :
  assert property (@(posedge clk) disable iff (rst)
      $rose(m_valid) && steady && s_enable && $stable(cfg_scrub_interval) && cfg_scrub_interval > 1
      |-> since == {1'b0, cfg_scrub_interval});

  c_step :
  cover property (@(posedge clk) disable iff (rst) m_valid && m_ready);

endmodule

bind kmr_scrub kmr_scrub_chk #(
    .INDEX_W   (INDEX_W),
    .INTERVAL_W(INTERVAL_W)
) u_kmr_scrub_chk (
    .clk(clk),
    .rst(rst),
    .s_enable(s_enable),
    .cfg_scrub_interval(cfg_scrub_interval),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_index(m_index)
);
