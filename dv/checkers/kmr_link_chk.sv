`include "kmr_defs.vh"

module kmr_link_chk #(
    parameter int SEQ_W = `KMR_SEQ_W
) (
    input logic clk,
    input logic rst,

    input logic link_up,
    input logic link_down,
    input logic evt_crc_error,
    input logic evt_replay,
    input logic evt_retrain,

    input logic s_req_valid,
    input logic s_req_ready,
    input logic s_snp_valid,
    input logic s_snp_ready,
    input logic s_rsp_valid,
    input logic s_rsp_ready,
    input logic s_dat_valid,
    input logic s_dat_ready,
    input logic [`KMR_LMSG_W-1:0] s_req_msg,
    input logic [`KMR_LMSG_W-1:0] s_snp_msg,
    input logic [`KMR_LMSG_W-1:0] s_rsp_msg,
    input logic [`KMR_LDAT_HDR_W-1:0] s_dat_hdr,

    input logic m_req_valid,
    input logic m_req_ready,
    input logic [`KMR_LMSG_W-1:0] m_req_msg,
    input logic m_snp_valid,
    input logic m_snp_ready,
    input logic [`KMR_LMSG_W-1:0] m_snp_msg,
    input logic m_rsp_valid,
    input logic m_rsp_ready,
    input logic [`KMR_LMSG_W-1:0] m_rsp_msg,
    input logic m_dat_valid,
    input logic m_dat_ready,
    input logic [`KMR_LDAT_HDR_W-1:0] m_dat_hdr,
    input logic [`KMR_BEAT_W-1:0] m_dat_beat,

    input logic m_phy_tx_valid,
    input logic [`KMR_FLIT_W-1:0] m_phy_tx_flit,
    input logic m_phy_retrain_req,
    input logic s_phy_retrain_done,
    input logic s_phy_rx_valid,
    input logic s_phy_ready,

    // internal: new flits written to the replay buffer, replayed bodies, acknowledgements, naks
    input logic tx_write,
    input logic [SEQ_W-1:0] tx_write_seq,
    input logic [`KMR_FLIT_TYPE_W+`KMR_FLIT_CRC_DATA_W-2*`KMR_SEQ_W-`KMR_VCS*8-`KMR_FLIT_TYPE_W-1:0]
        tx_write_body,
    input logic tx_replay_used,
    input logic [SEQ_W-1:0] tx_replay_seq,
    input logic [`KMR_FLIT_TYPE_W+`KMR_FLIT_CRC_DATA_W-2*`KMR_SEQ_W-`KMR_VCS*8-`KMR_FLIT_TYPE_W-1:0]
        tx_replay_body,
    input logic tx_nak_chosen,
    input logic rx_accept,
    input logic rx_valid,
    input logic [SEQ_W-1:0] rx_ack,
    input logic [`KMR_VCS*8-1:0] rx_credits
);

  localparam int SPACE = 1 << SEQ_W;
  localparam longint MAX_OUTSTANDING = longint'(SPACE) - 1;
  localparam int BODY_W = $bits(tx_write_body);
  localparam int PAYLOAD_W = BODY_W - `KMR_FLIT_TYPE_W;
  localparam int SLOT_W = `KMR_SLOT_W;

  // reference crc, bit by bit as zlib runs it
  function automatic logic [31:0] crc32(logic [`KMR_FLIT_CRC_DATA_W-1:0] data);
    logic [31:0] state = 32'hffffffff;
    for (int i = 0; i < `KMR_FLIT_CRC_DATA_W; i++) begin
      logic feedback = state[0] ^ data[i];
      state = state >> 1;
      if (feedback) state ^= 32'hedb88320;
    end
    return ~state;
  endfunction

  function automatic int op_channel(logic [`KMR_LOP_W-1:0] op);
    if (op <= `KMR_LOP_EVICT) return int'(`KMR_VC_REQ);
    if (op <= `KMR_LOP_SNP_INV) return int'(`KMR_VC_SNP);
    if (op <= `KMR_LOP_SNP_RESP) return int'(`KMR_VC_RSP);
    return -1;
  endfunction

  // payload rules of the transmitted flit
  function automatic bit flit_well_formed(logic [`KMR_FLIT_W-1:0] flit);
    logic [`KMR_FLIT_TYPE_W-1:0] kind = flit[`KMR_FLIT_TYPE];
    logic [PAYLOAD_W-1:0] payload = flit[`KMR_FLIT_PAYLOAD];
    int slots;
    logic [SLOT_W-1:0] slot;
    logic [`KMR_LDAT_HDR_W-1:0] header;
    case (kind)
      `KMR_FLIT_CTRL: slots = `KMR_CTRL_SLOTS;
      `KMR_FLIT_DATA: slots = `KMR_DATA_SLOTS;
      default: slots = 0;
    endcase
    if (slots == 0 && flit[`KMR_FLIT_SEQ] != '0) return 0;
    case (kind)
      `KMR_FLIT_IDLE, `KMR_FLIT_INIT, `KMR_FLIT_INIT_ACK: if (payload != '0) return 0;
      `KMR_FLIT_NAK: if ((payload >> SEQ_W) != '0) return 0;
      `KMR_FLIT_CTRL: if ((payload >> (`KMR_CTRL_SLOTS * SLOT_W)) != '0) return 0;
      `KMR_FLIT_DATA: begin
        if (payload[PAYLOAD_W-1:`KMR_BEAT_W+`KMR_LDAT_HDR_W+2*SLOT_W] != '0) return 0;
        header = flit[`KMR_DFLIT_HDR];
        if (header[`KMR_LDAT_OP] < `KMR_LOP_DATA || header[`KMR_LDAT_OP] > `KMR_LOP_WB_DATA)
          return 0;
      end
      default: return 0;
    endcase
    for (int i = 0; i < slots; i++) begin
      slot = payload[i*SLOT_W+:SLOT_W];
      if (!slot[`KMR_SLOT_VALID] && slot != '0) return 0;
      if (slot[`KMR_SLOT_VALID] && slot[SLOT_W-2:`KMR_LMSG_W] != '0) return 0;
      if (slot[`KMR_SLOT_VALID] && op_channel(slot[`KMR_LMSG_OP]) < 0) return 0;
    end
    return 1;
  endfunction

  // handshakes toward the bridge
  a_ready_in_reset :
  assert property (@(posedge clk) rst |-> !s_req_ready && !s_snp_ready && !s_rsp_ready && !s_dat_ready);
  a_valid_in_reset :
  assert property (@(posedge clk) rst |-> !m_req_valid && !m_snp_valid && !m_rsp_valid && !m_dat_valid);
  a_ready_before_up :
  assert property (@(posedge clk) disable iff (rst)
      !link_up && !link_down |-> !s_req_ready && !s_snp_ready && !s_rsp_ready && !s_dat_ready);
  a_ready_when_down :
  assert property (@(posedge clk) disable iff (rst)
      link_down |-> s_req_ready && s_snp_ready && s_rsp_ready && s_dat_ready);
  a_silent_when_down :
  assert property (@(posedge clk) disable iff (rst)
      link_down |-> !m_req_valid && !m_snp_valid && !m_rsp_valid && !m_dat_valid);
  a_req_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_req_valid && !m_req_ready |=> link_down || (m_req_valid && $stable(
      m_req_msg
  )));
  a_snp_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_snp_valid && !m_snp_ready |=> link_down || (m_snp_valid && $stable(
      m_snp_msg
  )));
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_rsp_valid && !m_rsp_ready |=> link_down || (m_rsp_valid && $stable(
      m_rsp_msg
  )));
  a_dat_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_dat_valid && !m_dat_ready |=> link_down
      || (m_dat_valid && $stable(
      m_dat_hdr
  ) && $stable(
      m_dat_beat
  )));

  // the bridge must offer each port only messages of its own channel
  a_req_opcode :
  assert property (@(posedge clk) disable iff (rst) s_req_valid && !link_down |-> op_channel(
      s_req_msg[`KMR_LMSG_OP]
  ) == int'(`KMR_VC_REQ));
  a_snp_opcode :
  assert property (@(posedge clk) disable iff (rst) s_snp_valid && !link_down |-> op_channel(
      s_snp_msg[`KMR_LMSG_OP]
  ) == int'(`KMR_VC_SNP));
  a_rsp_opcode :
  assert property (@(posedge clk) disable iff (rst) s_rsp_valid && !link_down |-> op_channel(
      s_rsp_msg[`KMR_LMSG_OP]
  ) == int'(`KMR_VC_RSP));
  a_dat_opcode :
  assert property (@(posedge clk) disable iff (rst)
      s_dat_valid && !link_down |-> s_dat_hdr[`KMR_LDAT_OP] >=
  `KMR_LOP_DATA
  && s_dat_hdr[`KMR_LDAT_OP] <= `KMR_LOP_WB_DATA);

  // PHY port in reset: nothing leaves, and flits received in reset are not taken
  logic phy_ready_seen;
  logic flit_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      phy_ready_seen <= 1'b0;
      flit_seen <= 1'b0;
    end else begin
      if (s_phy_ready) phy_ready_seen <= 1'b1;
      if (s_phy_rx_valid) flit_seen <= 1'b1;
    end
  end

  a_phy_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_phy_tx_valid && !m_phy_retrain_req && !link_up
      && !link_down && !evt_crc_error && !evt_replay && !evt_retrain);
  a_first_flit_after_ready :
  assert property (@(posedge clk) disable iff (rst) m_phy_tx_valid |-> phy_ready_seen);
  a_reset_flit_dropped :
  assert property (@(posedge clk) disable iff (rst)
      link_up || evt_crc_error || m_req_valid || m_snp_valid || m_rsp_valid || m_dat_valid
      |-> flit_seen);

  // link state
  a_down_sticky :
  assert property (@(posedge clk) disable iff (rst) link_down |=> link_down);
  a_up_or_down :
  assert property (@(posedge clk) disable iff (rst) !(link_up && link_down));
  a_retrain_held :
  assert property (@(posedge clk) disable iff (rst)
      m_phy_retrain_req && !s_phy_retrain_done |=> m_phy_retrain_req || link_down);
  a_retrain_only_up :
  assert property (@(posedge clk) disable iff (rst) m_phy_retrain_req |-> link_up);
  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {
        link_up,
        link_down,
        evt_crc_error,
        evt_replay,
        evt_retrain,
        s_req_ready,
        s_snp_ready,
        s_rsp_ready,
        s_dat_ready,
        m_req_valid,
        m_snp_valid,
        m_rsp_valid,
        m_dat_valid,
        m_phy_tx_valid,
        m_phy_retrain_req
      }
  ));

  // transmitted flits
  a_tx_crc :
  assert property (@(posedge clk) disable iff (rst)
      m_phy_tx_valid |-> m_phy_tx_flit[`KMR_FLIT_CRC] == crc32(
      m_phy_tx_flit[`KMR_FLIT_CRC_DATA_W-1:0]
  ));
  a_tx_format :
  assert property (@(posedge clk) disable iff (rst) m_phy_tx_valid |-> flit_well_formed(
      m_phy_tx_flit
  ));

  // new flits take consecutive sequence numbers, and a replay resends exactly what was sent
  logic [SEQ_W-1:0] written_next;
  logic [BODY_W-1:0] shadow[SPACE];
  logic shadow_valid[SPACE];

  always_ff @(posedge clk) begin
    if (rst) begin
      written_next <= '0;
      for (int i = 0; i < SPACE; i++) shadow_valid[i] <= 1'b0;
    end else if (tx_write) begin
      written_next <= tx_write_seq + 1'b1;
      shadow[tx_write_seq] <= tx_write_body;
      shadow_valid[tx_write_seq] <= 1'b1;
    end
  end

  a_seq_consecutive :
  assert property (@(posedge clk) disable iff (rst) tx_write |-> tx_write_seq == written_next);
  a_replay_content :
  assert property (@(posedge clk) disable iff (rst)
      tx_replay_used |-> shadow_valid[tx_replay_seq] && tx_replay_body == shadow[tx_replay_seq]);

  // outstanding flits, from the count of new flits and the acknowledgement steps
  longint new_total;
  longint acked_total;
  logic [SEQ_W-1:0] acked_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      new_total   <= 0;
      acked_total <= 0;
      acked_last  <= '1;
    end else begin
      if (tx_write) new_total <= new_total + 1;
      if (rx_valid && !link_down) begin
        acked_total <= acked_total + longint'(SEQ_W'(rx_ack - acked_last));
        acked_last  <= rx_ack;
      end
    end
  end

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (rst) new_total - acked_total <= MAX_OUTSTANDING);
  a_ack_not_ahead :
  assert property (@(posedge clk) disable iff (rst) acked_total <= new_total);

  // messages sent against the partner's cumulative credit counts
  logic [7:0] sent_count[4];
  logic [7:0] limit[4];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int v = 0; v < 4; v++) begin
        sent_count[v] <= '0;
        limit[v] <= '0;
      end
    end else begin
      if (tx_write) begin
        logic [7:0] add[4];
        int slots;
        logic [SLOT_W-1:0] slot;
        for (int v = 0; v < 4; v++) add[v] = '0;
        slots = tx_write_body[BODY_W-1-:`KMR_FLIT_TYPE_W] == `KMR_FLIT_DATA ? `KMR_DATA_SLOTS : `KMR_CTRL_SLOTS;
        if (tx_write_body[BODY_W-1-:`KMR_FLIT_TYPE_W] == `KMR_FLIT_DATA) add[`KMR_VC_DAT] = 8'd1;
        for (int i = 0; i < slots; i++) begin
          slot = tx_write_body[i*SLOT_W+:SLOT_W];
          if (slot[`KMR_SLOT_VALID]) add[op_channel(slot[`KMR_LMSG_OP])] += 8'd1;
        end
        for (int v = 0; v < 4; v++) sent_count[v] <= sent_count[v] + add[v];
      end
      if (rx_valid && !link_down) begin
        for (int v = 0; v < 4; v++) limit[v] <= rx_credits[v*8+:8];
      end
    end
  end

  // the count left never goes negative, read as an 8-bit signed difference
  a_credit_req :
  assert property (@(posedge clk) disable iff (rst) !link_down |-> (8'(limit[0] - sent_count[0]) & 8'h80) == 8'h00);
  a_credit_snp :
  assert property (@(posedge clk) disable iff (rst) !link_down |-> (8'(limit[1] - sent_count[1]) & 8'h80) == 8'h00);
  a_credit_rsp :
  assert property (@(posedge clk) disable iff (rst) !link_down |-> (8'(limit[2] - sent_count[2]) & 8'h80) == 8'h00);
  a_credit_dat :
  assert property (@(posedge clk) disable iff (rst) !link_down |-> (8'(limit[3] - sent_count[3]) & 8'h80) == 8'h00);

  // one nak per error episode, an episode ending when the expected flit is taken
  logic nak_sent;

  always_ff @(posedge clk) begin
    if (rst) nak_sent <= 1'b0;
    else if (rx_accept) nak_sent <= 1'b0;
    else if (tx_nak_chosen) nak_sent <= 1'b1;
  end

  a_nak_once :
  assert property (@(posedge clk) disable iff (rst) tx_nak_chosen |-> !nak_sent);

  c_replay :
  cover property (@(posedge clk) disable iff (rst) evt_replay);
  c_retrain :
  cover property (@(posedge clk) disable iff (rst) evt_retrain);
  c_window_full :
  cover property (@(posedge clk) disable iff (rst) new_total - acked_total == MAX_OUTSTANDING);
  c_nak :
  cover property (@(posedge clk) disable iff (rst) tx_nak_chosen);

endmodule

bind kmr_link kmr_link_chk #(
    .SEQ_W(SEQ_W)
) u_kmr_link_chk (
    .clk(clk),
    .rst(rst),
    .link_up(link_up),
    .link_down(link_down),
    .evt_crc_error(evt_crc_error),
    .evt_replay(evt_replay),
    .evt_retrain(evt_retrain),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_snp_valid(s_snp_valid),
    .s_snp_ready(s_snp_ready),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_ready(s_rsp_ready),
    .s_dat_valid(s_dat_valid),
    .s_dat_ready(s_dat_ready),
    .s_req_msg(s_req_msg),
    .s_snp_msg(s_snp_msg),
    .s_rsp_msg(s_rsp_msg),
    .s_dat_hdr(s_dat_hdr),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_msg(m_req_msg),
    .m_snp_valid(m_snp_valid),
    .m_snp_ready(m_snp_ready),
    .m_snp_msg(m_snp_msg),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_rsp_msg(m_rsp_msg),
    .m_dat_valid(m_dat_valid),
    .m_dat_ready(m_dat_ready),
    .m_dat_hdr(m_dat_hdr),
    .m_dat_beat(m_dat_beat),
    .m_phy_tx_valid(m_phy_tx_valid),
    .m_phy_tx_flit(m_phy_tx_flit),
    .m_phy_retrain_req(m_phy_retrain_req),
    .s_phy_retrain_done(s_phy_retrain_done),
    .s_phy_rx_valid(s_phy_rx_valid),
    .s_phy_ready(s_phy_ready),
    .tx_write(u_tx.write),
    .tx_write_seq(u_tx.write_seq),
    .tx_write_body(u_tx.write_body),
    .tx_replay_used(u_tx.body_kind_reg == u_tx.KIND_REPLAY),
    .tx_replay_seq(u_tx.body_seq_reg),
    .tx_replay_body(u_tx.replay_body),
    .tx_nak_chosen(u_tx.kind == u_tx.KIND_NAK),
    .rx_accept(u_rx.accept),
    .rx_valid(u_rx.m_valid),
    .rx_ack(u_rx.m_ack),
    .rx_credits(u_rx.m_credits)
);
