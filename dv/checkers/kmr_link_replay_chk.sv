`include "kmr_defs.vh"

module kmr_link_replay_chk #(
    parameter int SEQ_W = `KMR_SEQ_W
) (
    input logic clk,
    input logic rst,
    input logic [15:0] cfg_replay_timeout,
    input logic s_up,
    input logic s_active,
    input logic s_phy_ready,
    input logic s_ack_valid,
    input logic [SEQ_W-1:0] s_ack,
    input logic s_nak_valid,
    input logic [SEQ_W-1:0] s_nak_seq,
    input logic s_new,
    input logic [SEQ_W-1:0] m_next_seq,
    input logic m_full,
    input logic m_block,
    input logic m_replay_valid,
    input logic s_replay_take,
    input logic [SEQ_W-1:0] m_replay_seq,
    input logic s_write,
    input logic [SEQ_W-1:0] s_write_seq,
    input logic m_retrain,
    input logic m_fail,
    input logic m_evt_replay,
    input logic [SEQ_W-1:0] acked_reg,
    input logic empty_reg,
    input logic [3:0] count_reg,
    input logic trigger,
    input logic nak_go
);

  localparam int SPACE = 1 << SEQ_W;
  localparam int DEFAULT_REPLAY = 1024;

  // distance from a to b going forward
  function automatic int forward(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    return int'(SEQ_W'(b - a));
  endfunction

  function automatic int replay_limit(input logic [15:0] value);
    return value == 16'd0 ? DEFAULT_REPLAY : int'(value);
  endfunction

  // flits sent and not yet acknowledged, from the unit's pointers
  function automatic int unacked(input logic [SEQ_W-1:0] acked, input logic [SEQ_W-1:0] next);
    return forward(acked, next) == 0 ? SPACE - 1 : forward(acked, next) - 1;
  endfunction

  // a nak names a flit sent and not yet acknowledged once its own ack is taken
  logic [SEQ_W-1:0] acked_after;
  logic nak_inside;

  assign acked_after = s_active && s_ack_valid ? s_ack : acked_reg;
  assign nak_inside = forward(
      acked_after, s_nak_seq
  ) >= 1 && forward(
      acked_after, s_nak_seq
  ) <= unacked(
      acked_after, m_next_seq
  );

  // cycles with unacknowledged flits and no progress, no nak and no replay
  int stalled;
  logic [15:0] cfg_last;
  logic progress;
  logic replaying;

  assign progress  = s_active && s_ack_valid && s_ack != acked_reg;
  assign replaying = m_replay_valid || m_block;

  always_ff @(posedge clk) begin
    if (rst || !s_up || !s_phy_ready || empty_reg || progress || s_nak_valid || replaying
        || cfg_replay_timeout != cfg_last) begin
      stalled <= 0;
    end else begin
      stalled <= stalled + 1;
    end
    cfg_last <= cfg_replay_timeout;
  end

  // window
  a_window_flags :
  assert property (@(posedge clk) disable iff (rst) m_full == (unacked(
      acked_reg, m_next_seq
  ) == SPACE - 1) && empty_reg == (unacked(
      acked_reg, m_next_seq
  ) == 0));
  a_no_new_when_full :
  assert property (@(posedge clk) disable iff (rst) s_new |-> !m_full && !m_block);
  a_ack_in_window :
  assert property (@(posedge clk) disable iff (rst) s_active && s_ack_valid |-> forward(
      acked_reg, s_ack
  ) <= unacked(
      acked_reg, m_next_seq
  ));
  a_write_unacked :
  assert property (@(posedge clk) disable iff (rst) s_write |-> forward(
      acked_reg, s_write_seq
  ) >= 1 && forward(
      acked_reg, s_write_seq
  ) <= unacked(
      acked_reg, m_next_seq
  ));
  a_next_seq_new :
  assert property (@(posedge clk) disable iff (rst) s_new |=> m_next_seq == SEQ_W'($past(
      m_next_seq
  ) + 1'b1));
  a_next_seq_held :
  assert property (@(posedge clk) disable iff (rst) !s_new |=> $stable(m_next_seq));

  // go-back-N
  a_take_when_valid :
  assert property (@(posedge clk) disable iff (rst) s_replay_take |-> m_replay_valid);
  a_no_new_in_replay :
  assert property (@(posedge clk) disable iff (rst) m_replay_valid |-> !s_new);
  a_replay_from_oldest :
  assert property (@(posedge clk) disable iff (rst)
      !m_replay_valid ##1 m_replay_valid |-> m_replay_seq == SEQ_W'($past(
      acked_reg
  ) + 1'b1));
  a_replay_in_window :
  assert property (@(posedge clk) disable iff (rst) m_replay_valid |-> m_replay_seq != m_next_seq);
  a_replay_step :
  assert property (@(posedge clk) disable iff (rst)
      m_replay_valid && s_replay_take && m_replay_seq != SEQ_W'(m_next_seq - 1'b1) && !trigger
      && s_up |=> m_replay_valid && m_replay_seq == SEQ_W'($past(
      m_replay_seq
  ) + 1'b1));
  a_replay_held :
  assert property (@(posedge clk) disable iff (rst)
      m_replay_valid && !s_replay_take && !trigger && s_up |=> m_replay_valid && $stable(
      m_replay_seq
  ));
  a_replay_end :
  assert property (@(posedge clk) disable iff (rst)
      m_replay_valid && s_replay_take && m_replay_seq == SEQ_W'(m_next_seq - 1'b1) |=> !m_replay_valid);
  a_restart :
  assert property (@(posedge clk) disable iff (rst) trigger |=> !m_replay_valid);
  a_replay_only_up :
  assert property (@(posedge clk) disable iff (rst) m_replay_valid |-> s_up);

  // naks outside the window are ignored
  a_nak_acts :
  assert property (@(posedge clk) disable iff (rst) s_up && s_nak_valid && nak_inside ##1 s_up |-> nak_go);
  a_nak_ignored :
  assert property (@(posedge clk) disable iff (rst) nak_go |-> $past(s_nak_valid && nak_inside));

  // timeouts and the retrain count
  a_timeout_bound :
  assert property (@(posedge clk) disable iff (rst) stalled <= replay_limit(
      cfg_replay_timeout
  ) + 2);
  a_count_limit :
  assert property (@(posedge clk) disable iff (rst) count_reg <= 4'(`KMR_REPLAY_RETRAIN_LIMIT));
  a_retrain_at_limit :
  assert property (@(posedge clk) disable iff (rst)
      m_retrain || m_fail |-> count_reg == 4'(`KMR_REPLAY_RETRAIN_LIMIT) && s_up);
  a_retrain_or_fail :
  assert property (@(posedge clk) disable iff (rst) !(m_retrain && m_fail));
  a_replay_event :
  assert property (@(posedge clk) disable iff (rst) m_evt_replay |-> m_block && !m_replay_valid);

  c_nak_replay :
  cover property (@(posedge clk) disable iff (rst) s_up && s_nak_valid ##2 m_evt_replay);
  c_nak_ignored :
  cover property (@(posedge clk) disable iff (rst) s_up && s_nak_valid && !nak_inside && !empty_reg);
  c_timeout_replay :
  cover property (@(posedge clk) disable iff (rst) s_up && trigger && !nak_go ##1 m_evt_replay);
  c_replay_done :
  cover property (@(posedge clk) disable iff (rst) m_replay_valid ##1 !m_replay_valid);
  c_full :
  cover property (@(posedge clk) disable iff (rst) m_full);
  c_retrain :
  cover property (@(posedge clk) disable iff (rst) m_retrain);
  c_fail :
  cover property (@(posedge clk) disable iff (rst) m_fail);
  c_resume :
  cover property (@(posedge clk) disable iff (rst)
      !m_replay_valid && !m_evt_replay ##1 m_replay_valid);

endmodule

bind kmr_link_replay kmr_link_replay_chk #(
    .SEQ_W(SEQ_W)
) u_kmr_link_replay_chk (
    .clk(clk),
    .rst(rst),
    .cfg_replay_timeout(cfg_replay_timeout),
    .s_up(s_up),
    .s_active(s_active),
    .s_phy_ready(s_phy_ready),
    .s_ack_valid(s_ack_valid),
    .s_ack(s_ack),
    .s_nak_valid(s_nak_valid),
    .s_nak_seq(s_nak_seq),
    .s_new(s_new),
    .m_next_seq(m_next_seq),
    .m_full(m_full),
    .m_block(m_block),
    .m_replay_valid(m_replay_valid),
    .s_replay_take(s_replay_take),
    .m_replay_seq(m_replay_seq),
    .s_write(s_write),
    .s_write_seq(s_write_seq),
    .m_retrain(m_retrain),
    .m_fail(m_fail),
    .m_evt_replay(m_evt_replay),
    .acked_reg(acked_reg),
    .empty_reg(empty_reg),
    .count_reg(count_reg),
    .trigger(trigger),
    .nak_go(nak_go)
);
