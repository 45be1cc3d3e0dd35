module kmr_skid_chk #(
    parameter int WIDTH = 64,
    parameter int REGISTERED = 0
) (
    input logic clk,
    input logic rst,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic hold_valid
);

  a_closed_in_reset :
  assert property (@(posedge clk) rst |-> !s_ready);
  a_ready_when_empty :
  assert property (@(posedge clk) disable iff (rst) s_ready == !hold_valid);
  a_hold_behind_output :
  assert property (@(posedge clk) disable iff (rst) hold_valid |-> m_valid);
  a_output_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));

  if (REGISTERED == 0) begin : g_direct
    a_idle_in_reset :
    assert property (@(posedge clk) rst |-> !m_valid);
    a_passed_when_empty :
    assert property (@(posedge clk) disable iff (rst)
        !hold_valid && s_valid |-> m_valid && m_data == s_data);
    a_parked_when_refused :
    assert property (@(posedge clk) disable iff (rst)
        s_valid && s_ready && !m_ready |=> hold_valid && m_data == $past(
        s_data
    ));
  end else begin : g_registered
    // a transfer into an empty skid leaves from the output register in the next cycle
    a_registered_when_empty :
    assert property (@(posedge clk) disable iff (rst)
        s_valid && s_ready && (!m_valid || m_ready) |=> m_valid && m_data == $past(
        s_data
    ));
  end

endmodule

bind kmr_skid kmr_skid_chk #(
    .WIDTH(WIDTH),
    .REGISTERED(REGISTERED)
) u_kmr_skid_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .hold_valid(hold_valid_reg)
);
