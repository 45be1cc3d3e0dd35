module kmr_link_ctrl_chk (
    input logic clk,
    input logic rst,
    input logic [15:0] cfg_retrain_timeout,
    input logic s_init,
    input logic s_init_ack,
    input logic s_other,
    input logic s_sent_init_ack,
    input logic s_retrain,
    input logic s_fail,
    input logic s_contain,
    input logic m_phy_retrain_req,
    input logic s_phy_retrain_done,
    input logic s_phy_retrain_ok,
    input logic m_init,
    input logic m_quiet,
    input logic m_got_init,
    input logic m_up,
    input logic m_open,
    input logic m_down,
    input logic m_evt_retrain
);

  localparam int DEFAULT_RETRAIN = 4096;

  // handshake seen so far, kept apart from the unit's own flags
  logic got_init;
  logic init_ack_seen;
  logic init_ack_sent;
  int retrain_cycles;
  logic [15:0] cfg_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      got_init <= 1'b0;
      init_ack_seen <= 1'b0;
      init_ack_sent <= 1'b0;
      retrain_cycles <= 0;
    end else begin
      got_init <= got_init | s_init | s_init_ack;
      init_ack_seen <= init_ack_seen | (s_init_ack & m_init);
      init_ack_sent <= init_ack_sent | s_sent_init_ack;
      retrain_cycles <= m_phy_retrain_req && cfg_retrain_timeout == cfg_last ? retrain_cycles + 1 : 0;
    end
    cfg_last <= cfg_retrain_timeout;
  end

  function automatic int retrain_limit(input logic [15:0] value);
    return value == 16'd0 ? DEFAULT_RETRAIN : int'(value);
  endfunction

  // state decode
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_init && !m_up && !m_open && !m_down && !m_quiet
      && !m_phy_retrain_req && !m_got_init && !m_evt_retrain);
  a_one_state :
  assert property (@(posedge clk) disable iff (rst) $onehot(
      {m_init, m_up, m_phy_retrain_req, m_down}
  ));
  a_open :
  assert property (@(posedge clk) disable iff (rst) m_open == (m_up || m_phy_retrain_req));
  a_quiet :
  assert property (@(posedge clk) disable iff (rst) m_quiet == (m_phy_retrain_req || m_down));
  a_got_init :
  assert property (@(posedge clk) disable iff (rst) m_got_init == got_init);

  // initialization
  a_init_once :
  assert property (@(posedge clk) disable iff (rst) !m_init |=> !m_init);
  a_up_by_rule :
  assert property (@(posedge clk) disable iff (rst) m_init ##1 m_up |-> $past(
      (got_init && s_other) || (init_ack_seen && init_ack_sent)
  ));
  a_up_when_due :
  assert property (@(posedge clk) disable iff (rst)
      m_init && !s_contain && ((got_init && s_other) || (init_ack_seen && init_ack_sent)) |=> m_up);

  // going down
  a_down_sticky :
  assert property (@(posedge clk) disable iff (rst) m_down |=> m_down);
  a_contain :
  assert property (@(posedge clk) disable iff (rst) s_contain |=> m_down);
  a_partner_reset :
  assert property (@(posedge clk) disable iff (rst) m_open && s_init |=> m_down);
  a_fail :
  assert property (@(posedge clk) disable iff (rst) m_up && s_fail |=> m_down);
  a_down_cause :
  assert property (@(posedge clk) disable iff (rst) !m_down ##1 m_down |-> $past(
      s_contain || (m_open && s_init) || (m_up && s_fail) || m_phy_retrain_req
  ));

  // retrain
  a_retrain_entry :
  assert property (@(posedge clk) disable iff (rst)
      !m_phy_retrain_req ##1 m_phy_retrain_req |-> $past(
      m_up && s_retrain
  ));
  a_retrain_taken :
  assert property (@(posedge clk) disable iff (rst)
      m_up && s_retrain && !s_fail && !s_init && !s_contain |=> m_phy_retrain_req);
  a_retrain_event :
  assert property (@(posedge clk) disable iff (rst) m_evt_retrain == (m_phy_retrain_req && !$past(
      m_phy_retrain_req
  )));
  a_retrain_ok :
  assert property (@(posedge clk) disable iff (rst)
      m_phy_retrain_req && s_phy_retrain_done && s_phy_retrain_ok && !s_init && !s_contain |=> m_up);
  a_retrain_failed :
  assert property (@(posedge clk) disable iff (rst)
      m_phy_retrain_req && s_phy_retrain_done && !s_phy_retrain_ok |=> m_down);
  a_retrain_held :
  assert property (@(posedge clk) disable iff (rst)
      m_phy_retrain_req && !s_phy_retrain_done |=> m_phy_retrain_req || m_down);
  a_retrain_limit :
  assert property (@(posedge clk) disable iff (rst)
      m_phy_retrain_req |-> retrain_cycles < retrain_limit(
      cfg_retrain_timeout
  ));

  c_up_by_acks :
  cover property (@(posedge clk) disable iff (rst)
      m_init && init_ack_seen && init_ack_sent && !(got_init && s_other) ##1 m_up);
  c_up_by_other :
  cover property (@(posedge clk) disable iff (rst)
      m_init && !(init_ack_seen && init_ack_sent) && got_init && s_other ##1 m_up);
  c_retrain :
  cover property (@(posedge clk) disable iff (rst) m_evt_retrain);
  c_retrain_ok :
  cover property (@(posedge clk) disable iff (rst) m_phy_retrain_req && s_phy_retrain_done && s_phy_retrain_ok);
  c_retrain_failed :
  cover property (@(posedge clk) disable iff (rst) m_phy_retrain_req && s_phy_retrain_done && !s_phy_retrain_ok);
  c_retrain_timeout :
  cover property (@(posedge clk) disable iff (rst) m_phy_retrain_req && !s_phy_retrain_done ##1 m_down);
  c_partner_reset :
  cover property (@(posedge clk) disable iff (rst) m_up && s_init);
  c_contain :
  cover property (@(posedge clk) disable iff (rst) m_open && s_contain);

endmodule

bind kmr_link_ctrl kmr_link_ctrl_chk u_kmr_link_ctrl_chk (
    .clk(clk),
    .rst(rst),
    .cfg_retrain_timeout(cfg_retrain_timeout),
    .s_init(s_init),
    .s_init_ack(s_init_ack),
    .s_other(s_other),
    .s_sent_init_ack(s_sent_init_ack),
    .s_retrain(s_retrain),
    .s_fail(s_fail),
    .s_contain(s_contain),
    .m_phy_retrain_req(m_phy_retrain_req),
    .s_phy_retrain_done(s_phy_retrain_done),
    .s_phy_retrain_ok(s_phy_retrain_ok),
    .m_init(m_init),
    .m_quiet(m_quiet),
    .m_got_init(m_got_init),
    .m_up(m_up),
    .m_open(m_open),
    .m_down(m_down),
    .m_evt_retrain(m_evt_retrain)
);
