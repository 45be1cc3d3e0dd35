`include "kmr_defs.vh"

module kmr_port_down_chk #(
    parameter int MSG_W = 64,
    parameter int PAIRED = 0,
    parameter int BEAT_BIT = 0
) (
    input logic clk,
    input logic rst,
    input logic [`KMR_SLICES-1:0] s2p_valid,
    input logic [`KMR_SLICES-1:0] s2p_ready,
    input logic [`KMR_SLICES*MSG_W-1:0] s2p_msg,
    input logic m_cl_valid,
    input logic [MSG_W-1:0] m_cl_msg,
    input logic m_cl_credit,
    input logic m_err_overflow,
    input logic locked,
    input logic [`KMR_SLICE_W-1:0] lock_index
);

  localparam int SLICES = `KMR_SLICES;
  localparam int MAX = `KMR_CL_DOWN_CREDITS_MAX;

  // Credits returned by the cluster and not yet used. A credit is counted a cycle late, once the
  // unit has said whether it overflowed.
  int held;
  logic credit_last;
  logic sent_valid;
  logic [MSG_W-1:0] sent_msg;

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= 0;
      credit_last <= 1'b0;
      sent_valid <= 1'b0;
    end else begin
      credit_last <= m_cl_credit;
      held <= held + int'(credit_last && !m_err_overflow) - int'(m_cl_valid);
      sent_valid <= s2p_ready != 0;
      for (int slice = 0; slice < SLICES; slice++) begin
        if (s2p_ready[slice]) sent_msg <= s2p_msg[slice*MSG_W+:MSG_W];
      end
    end
  end

  // grants
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> s2p_ready == 0);
  a_one_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s2p_ready));
  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst) (s2p_ready & ~s2p_valid) == '0);
  a_lock_holder :
  assert property (@(posedge clk) disable iff (rst)
      locked |-> (s2p_ready & ~(SLICES'(1) << lock_index)) == '0);

  // An offer that is not taken stays unchanged while it is offered. The port withdraws a snoop to a
  // contained core, so the offer itself may end, which kmr_port_chk checks per channel.
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_offer_held :
    assert property (@(posedge clk) disable iff (rst)
        s2p_valid[slice] && !s2p_ready[slice]
        |=> !s2p_valid[slice] || $stable(
        s2p_msg[slice*MSG_W+:MSG_W]
    ));
  end

  // each granted message leaves once, a cycle later, and only with a credit
  a_sent :
  assert property (@(posedge clk) disable iff (rst) m_cl_valid == sent_valid);
  a_sent_message :
  assert property (@(posedge clk) disable iff (rst) m_cl_valid |-> m_cl_msg == sent_msg);
  a_credit_held :
  assert property (@(posedge clk) disable iff (rst) m_cl_valid |-> held > 0);
  a_credit_limit :
  assert property (@(posedge clk) disable iff (rst) held <= MAX);
  a_overflow_cause :
  assert property (@(posedge clk) disable iff (rst) m_err_overflow |-> credit_last);

  // a beat 0 holds the channel for its slice until the slice's next beat
  if (PAIRED != 0) begin : g_paired
    a_lock_on_first :
    assert property (@(posedge clk) disable iff (rst) !locked && s2p_ready != 0 && !sent_beat(
        s2p_ready, s2p_msg
    ) |=> locked);
    a_unlock_on_next :
    assert property (@(posedge clk) disable iff (rst) locked && s2p_ready != 0 |=> !locked);
    c_locked_first_beat :
    cover property (@(posedge clk) disable iff (rst) locked && s2p_ready != 0 && !sent_beat(
        s2p_ready, s2p_msg
    ));
  end

  function automatic logic sent_beat(input logic [SLICES-1:0] ready,
                                     input logic [SLICES*MSG_W-1:0] messages);
    for (int slice = 0; slice < SLICES; slice++)
    if (ready[slice]) return messages[slice*MSG_W+BEAT_BIT];
    return 1'b0;
  endfunction

  c_sent :
  cover property (@(posedge clk) disable iff (rst) m_cl_valid);
  c_waiting_for_credit :
  cover property (@(posedge clk) disable iff (rst) s2p_valid != 0 && held == 0);
  c_all_offer :
  cover property (@(posedge clk) disable iff (rst) s2p_valid == '1);
  c_overflow :
  cover property (@(posedge clk) disable iff (rst) m_err_overflow);
  c_locked_wait :
  cover property (@(posedge clk) disable iff (rst) locked && s2p_ready == 0);

endmodule

bind kmr_port_down kmr_port_down_chk #(
    .MSG_W(MSG_W),
    .PAIRED(PAIRED),
    .BEAT_BIT(BEAT_BIT)
) u_kmr_port_down_chk (
    .clk(clk),
    .rst(rst),
    .s2p_valid(s2p_valid),
    .s2p_ready(s2p_ready),
    .s2p_msg(s2p_msg),
    .m_cl_valid(m_cl_valid),
    .m_cl_msg(m_cl_msg),
    .m_cl_credit(m_cl_credit),
    .m_err_overflow(m_err_overflow),
    .locked(locked),
    .lock_index(lock_index)
);
