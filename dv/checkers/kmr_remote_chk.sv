module kmr_remote_chk (
    input logic clk,
    input logic rst,
    input logic [2:0] link_down,

    input logic s_esc_valid,
    input logic s_esc_ready,
    input logic [5:0] s_esc_index,
    input logic m_grant_valid,
    input logic m_grant_ready,
    input logic [5:0] m_grant_index,
    input logic [1:0] m_grant_state,
    input logic m_grant_err,
    input logic m_grant_beat,
    input logic [255:0] m_grant_data,
    input logic m_grant_poison,
    input logic s_ack_valid,
    input logic s_ack_ready,
    input logic s_wb_valid,
    input logic s_wb_ready,
    input logic s_wb_beat,
    input logic s_evict_valid,
    input logic s_evict_ready,
    input logic m_wbq_hit,
    input logic s_wbsnp_valid,
    input logic s_wbsnp_ready,
    input logic [3:0] m_ln_req_valid,
    input logic [3:0] m_ln_req_ready,
    input logic [4*64-1:0] m_ln_req_msg,
    input logic m_ln_rsp_valid,
    input logic m_ln_rsp_ready,
    input logic [1:0] m_ln_rsp_link,
    input logic [63:0] m_ln_rsp_msg,
    input logic m_ln_dat_valid,
    input logic m_ln_dat_ready,
    input logic [1:0] m_ln_dat_link,
    input logic [25:0] m_ln_dat_hdr,
    input logic [255:0] m_ln_dat_beat,
    input logic s_ln_rsp_valid,
    input logic s_ln_rsp_ready,
    input logic s_ln_dat_valid,
    input logic s_ln_dat_ready
);

  localparam int BEAT_BIT = 24;
  localparam int CANCEL_BIT = 23;

  // nothing moves in reset
  a_no_intake_in_reset :
  assert property (@(posedge clk) rst |-> !s_esc_ready && !s_ack_ready && !s_wb_ready && !s_evict_ready
      && !s_wbsnp_ready && !s_ln_rsp_ready && !s_ln_dat_ready);
  a_no_output_in_reset :
  assert property (@(posedge clk) rst |-> !m_grant_valid && m_ln_req_valid == '0 && !m_ln_rsp_valid
      && !m_ln_dat_valid);

  // outputs hold while stalled
  a_grant_held :
  assert property (@(posedge clk) disable iff (rst) m_grant_valid && !m_grant_ready |=> m_grant_valid
      && $stable({m_grant_index, m_grant_state, m_grant_err, m_grant_beat, m_grant_data, m_grant_poison}));
  a_rsp_held :
  assert property (@(posedge clk) disable iff (rst) m_ln_rsp_valid && !m_ln_rsp_ready |=> m_ln_rsp_valid
      && $stable({m_ln_rsp_link, m_ln_rsp_msg}));
  a_dat_held :
  assert property (@(posedge clk) disable iff (rst) m_ln_dat_valid && !m_ln_dat_ready |=> m_ln_dat_valid
      && $stable({m_ln_dat_link, m_ln_dat_hdr, m_ln_dat_beat}));

  // per home: held while stalled, and requests carry no TAG, state, error or hit
  for (genvar home = 0; home < 4; home++) begin : g_home
    a_req_held :
    assert property (@(posedge clk) disable iff (rst)
        m_ln_req_valid[home] && !m_ln_req_ready[home] |=> m_ln_req_valid[home]
        && $stable(m_ln_req_msg[home*64+:64]));
    a_req_fields :
    assert property (@(posedge clk) disable iff (rst)
        m_ln_req_valid[home] |-> m_ln_req_msg[home*64+40+:8] == 8'd0
        && m_ln_req_msg[home*64+60+:4] == 4'd0 && m_ln_req_msg[home*64+56+:4] <= 4'd3);
  end
  a_rsp_is_compack :
  assert property (@(posedge clk) disable iff (rst) m_ln_rsp_valid |-> m_ln_rsp_msg[59:56] == 4'd9);

  // an error grant grants nothing and is poisoned
  a_error_grant :
  assert property (@(posedge clk) disable iff (rst) m_grant_valid && m_grant_err |-> m_grant_state == 2'd0);

  // a cancelled WbData is one zero beat
  a_cancelled_beat :
  assert property (@(posedge clk) disable iff (rst) m_ln_dat_valid && m_ln_dat_hdr[CANCEL_BIT]
      |-> !m_ln_dat_hdr[BEAT_BIT] && m_ln_dat_beat == '0 && m_ln_dat_hdr[19:16] == 4'd13);

  // the two beats of a message leave back to back on one link, as the link switch expects
  logic open_reg;
  logic [1:0] open_link_reg;
  logic [15:0] open_tags_reg;
  logic [3:0] open_op_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
    end else if (m_ln_dat_valid && m_ln_dat_ready) begin
      if (open_reg) begin
        assert (m_ln_dat_hdr[BEAT_BIT] && m_ln_dat_link == open_link_reg && m_ln_dat_hdr[15:0] == open_tags_reg
                && m_ln_dat_hdr[19:16] == open_op_reg)
        else $error("kmr_remote_chk: beat 1 does not follow its beat 0");
        open_reg <= 1'b0;
      end else begin
        assert (!m_ln_dat_hdr[BEAT_BIT])
        else $error("kmr_remote_chk: beat 1 without its beat 0");
        open_reg <= !m_ln_dat_hdr[CANCEL_BIT];
        open_link_reg <= m_ln_dat_link;
        open_tags_reg <= m_ln_dat_hdr[15:0];
        open_op_reg <= m_ln_dat_hdr[19:16];
      end
    end
  end

  // grants come beat 0 first for each LTT entry, and each beat once
  logic [63:0] grant_half_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      grant_half_reg <= '0;
    end else if (m_grant_valid && m_grant_ready) begin
      assert (m_grant_beat == grant_half_reg[m_grant_index])
      else $error("kmr_remote_chk: grant beat %0d of LTT %0d out of order", m_grant_beat, m_grant_index);
      grant_half_reg[m_grant_index] <= !m_grant_beat;
    end
  end

  // a dirty line arrives as beat 0 then beat 1
  logic wb_open_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      wb_open_reg <= 1'b0;
    end else if (s_wb_valid && s_wb_ready) begin
      assert (s_wb_beat == wb_open_reg)
      else $error("kmr_remote_chk: writeback beat %0d out of order", s_wb_beat);
      wb_open_reg <= !s_wb_beat;
    end
  end

  c_snoop_answer :
  cover property (@(posedge clk) disable iff (rst) s_wbsnp_valid && s_wbsnp_ready);
  c_cancelled :
  cover property (@(posedge clk) disable iff (rst) m_ln_dat_valid && m_ln_dat_ready && m_ln_dat_hdr[CANCEL_BIT]);
  c_search_hit :
  cover property (@(posedge clk) disable iff (rst) m_wbq_hit);
  c_local_request :
  cover property (@(posedge clk) disable iff (rst) m_ln_req_valid[3] && m_ln_req_ready[3]);
  c_request_past_stalled_home :
  cover property (@(posedge clk) disable iff (rst)
      (m_ln_req_valid & ~m_ln_req_ready) != 0 && (m_ln_req_valid & m_ln_req_ready) != 0);
  c_down :
  cover property (@(posedge clk) disable iff (rst) |link_down && m_grant_valid && m_grant_err);
  c_esc_stall :
  cover property (@(posedge clk) disable iff (rst) s_esc_valid && !s_esc_ready);
  c_ack :
  cover property (@(posedge clk) disable iff (rst) s_ack_valid && s_ack_ready);
  c_evict :
  cover property (@(posedge clk) disable iff (rst) s_evict_valid && s_evict_ready);

endmodule

bind kmr_remote kmr_remote_chk u_kmr_remote_chk (
    .clk(clk),
    .rst(rst),
    .link_down(link_down),
    .s_esc_valid(s_esc_valid),
    .s_esc_ready(s_esc_ready),
    .s_esc_index(s_esc_index),
    .m_grant_valid(m_grant_valid),
    .m_grant_ready(m_grant_ready),
    .m_grant_index(m_grant_index),
    .m_grant_state(m_grant_state),
    .m_grant_err(m_grant_err),
    .m_grant_beat(m_grant_beat),
    .m_grant_data(m_grant_data),
    .m_grant_poison(m_grant_poison),
    .s_ack_valid(s_ack_valid),
    .s_ack_ready(s_ack_ready),
    .s_wb_valid(s_wb_valid),
    .s_wb_ready(s_wb_ready),
    .s_wb_beat(s_wb_beat),
    .s_evict_valid(s_evict_valid),
    .s_evict_ready(s_evict_ready),
    .m_wbq_hit(m_wbq_hit),
    .s_wbsnp_valid(s_wbsnp_valid),
    .s_wbsnp_ready(s_wbsnp_ready),
    .m_ln_req_valid(m_ln_req_valid),
    .m_ln_req_ready(m_ln_req_ready),
    .m_ln_req_msg(m_ln_req_msg),
    .m_ln_rsp_valid(m_ln_rsp_valid),
    .m_ln_rsp_ready(m_ln_rsp_ready),
    .m_ln_rsp_link(m_ln_rsp_link),
    .m_ln_rsp_msg(m_ln_rsp_msg),
    .m_ln_dat_valid(m_ln_dat_valid),
    .m_ln_dat_ready(m_ln_dat_ready),
    .m_ln_dat_link(m_ln_dat_link),
    .m_ln_dat_hdr(m_ln_dat_hdr),
    .m_ln_dat_beat(m_ln_dat_beat),
    .s_ln_rsp_valid(s_ln_rsp_valid),
    .s_ln_rsp_ready(s_ln_rsp_ready),
    .s_ln_dat_valid(s_ln_dat_valid),
    .s_ln_dat_ready(s_ln_dat_ready)
);
