`include "kmr_defs.vh"

module kmr_link_tx_chk #(
    parameter int SEQ_W = `KMR_SEQ_W,
    parameter int BODY_W = `KMR_FLIT_TYPE_W + `KMR_FLIT_CRC_DATA_W - 2 * `KMR_SEQ_W - `KMR_VCS * 8 -
    `KMR_FLIT_TYPE_W
) (
    input logic clk,
    input logic rst,
    input logic s_init,
    input logic s_up,
    input logic s_open,
    input logic s_down,
    input logic s_quiet,
    input logic s_phy_ready,
    input logic s_req_valid,
    input logic s_req_ready,
    input logic [`KMR_LMSG_W-1:0] s_req_msg,
    input logic s_snp_valid,
    input logic s_snp_ready,
    input logic [`KMR_LMSG_W-1:0] s_snp_msg,
    input logic s_rsp_valid,
    input logic s_rsp_ready,
    input logic [`KMR_LMSG_W-1:0] s_rsp_msg,
    input logic s_dat_valid,
    input logic s_dat_ready,
    input logic [`KMR_LDAT_HDR_W-1:0] s_dat_hdr,
    input logic [`KMR_BEAT_W-1:0] s_dat_beat,
    input logic s_nak_episode,
    input logic [SEQ_W-1:0] s_expected,
    input logic m_phy_tx_valid,
    input logic [`KMR_FLIT_W-1:0] m_phy_tx_flit,
    input logic m_sent_init_ack,
    input logic [2:0] kind,
    input logic go,
    input logic nak_wanted,
    input logic replay_valid,
    input logic write,
    input logic [BODY_W-1:0] write_body
);

  localparam logic [2:0] KIND_NAK = 3'd2;
  localparam logic [2:0] KIND_INIT_ACK = 3'd4;
  localparam logic [2:0] KIND_REPLAY = 3'd5;
  localparam logic [2:0] KIND_NEW = 3'd6;
  localparam int MSG_W = `KMR_LMSG_W;
  localparam int SLOT_W = `KMR_SLOT_W;
  localparam int HDR_W = `KMR_LDAT_HDR_W;
  localparam int ITEM_W = `KMR_LDAT_HDR_W + `KMR_BEAT_W;
  localparam int PAYLOAD_W = BODY_W - `KMR_FLIT_TYPE_W;

  function automatic int channel_of(input logic [MSG_W-1:0] message);
    logic [`KMR_LOP_W-1:0] op = message[`KMR_LMSG_OP];
    if (op <= `KMR_LOP_EVICT) return 0;
    if (op <= `KMR_LOP_SNP_INV) return 1;
    return 2;
  endfunction

  // messages taken and not yet placed in a new flit, per channel
  logic [MSG_W-1:0] queued[3][$];
  logic [ITEM_W-1:0] dat_queued[$];
  logic order_error;
  logic pair_open;
  logic [HDR_W-1:0] pair_hdr;
  logic pair_error;

  always_ff @(posedge clk) begin
    logic [MSG_W-1:0] message;
    logic [ITEM_W-1:0] item;
    logic [HDR_W-1:0] header;
    int channel;
    int slots;

    if (rst) begin
      for (int index = 0; index < 3; index++) queued[index].delete();
      dat_queued.delete();
      order_error <= 1'b0;
      pair_open   <= 1'b0;
      pair_error  <= 1'b0;
    end else if (s_down) begin
      for (int index = 0; index < 3; index++) queued[index].delete();
      dat_queued.delete();
      order_error <= 1'b0;
      pair_open   <= 1'b0;
      pair_error  <= 1'b0;
    end else begin
      order_error <= 1'b0;
      pair_error  <= 1'b0;

      // a new flit takes its messages from the heads of the channels
      if (write) begin
        slots = write_body[BODY_W-1-:`KMR_FLIT_TYPE_W] == `KMR_FLIT_DATA ?
        `KMR_DATA_SLOTS
        : `KMR_CTRL_SLOTS;
        for (int slot = 0; slot < slots; slot++) begin
          if (write_body[slot*SLOT_W+`KMR_SLOT_VALID]) begin
            message = write_body[slot*SLOT_W+:MSG_W];
            channel = channel_of(message);
            if (queued[channel].size() == 0 || queued[channel][0] != message) begin
              order_error <= 1'b1;
            end
            if (queued[channel].size() != 0) void'(queued[channel].pop_front());
          end
        end
        if (write_body[BODY_W-1-:`KMR_FLIT_TYPE_W] == `KMR_FLIT_DATA) begin
          item   = write_body[2*SLOT_W+:ITEM_W];
          header = item[HDR_W-1:0];
          if (dat_queued.size() == 0 || dat_queued[0] != item) order_error <= 1'b1;
          if (dat_queued.size() != 0) void'(dat_queued.pop_front());

          // the two beats of a message leave back to back
          if (pair_open && (!header[`KMR_LDAT_BEAT] || header[`KMR_LDAT_TAG] != pair_hdr[`KMR_LDAT_TAG]
              || header[`KMR_LDAT_SRC_TAG] != pair_hdr[`KMR_LDAT_SRC_TAG])) begin
            pair_error <= 1'b1;
          end
          pair_open <= !header[`KMR_LDAT_BEAT] && !header[`KMR_LDAT_CANCEL];
          pair_hdr  <= header;
        end
      end

      if (s_req_valid && s_req_ready && s_open) queued[0].push_back(s_req_msg);
      if (s_snp_valid && s_snp_ready && s_open) queued[1].push_back(s_snp_msg);
      if (s_rsp_valid && s_rsp_ready && s_open) queued[2].push_back(s_rsp_msg);
      if (s_dat_valid && s_dat_ready && s_open) dat_queued.push_back({s_dat_beat, s_dat_hdr});
    end
  end

  // the bridge side
  a_closed_in_reset :
  assert property (@(posedge clk) rst |-> !s_req_ready && !s_snp_ready && !s_rsp_ready && !s_dat_ready);
  a_closed_before_up :
  assert property (@(posedge clk) disable iff (rst)
      !s_open && !s_down |-> !s_req_ready && !s_snp_ready && !s_rsp_ready && !s_dat_ready);
  a_sink_when_down :
  assert property (@(posedge clk) disable iff (rst)
      s_down |-> s_req_ready && s_snp_ready && s_rsp_ready && s_dat_ready);
  a_req_held :
  assert property (@(posedge clk) disable iff (rst)
      s_req_valid && !s_req_ready |=> s_req_valid && $stable(
      s_req_msg
  ));
  a_snp_held :
  assert property (@(posedge clk) disable iff (rst)
      s_snp_valid && !s_snp_ready |=> s_snp_valid && $stable(
      s_snp_msg
  ));
  a_rsp_held :
  assert property (@(posedge clk) disable iff (rst)
      s_rsp_valid && !s_rsp_ready |=> s_rsp_valid && $stable(
      s_rsp_msg
  ));
  a_dat_held :
  assert property (@(posedge clk) disable iff (rst)
      s_dat_valid && !s_dat_ready |=> s_dat_valid && $stable(
      s_dat_hdr
  ) && $stable(
      s_dat_beat
  ));

  // every message taken leaves once, in order within its channel, and a DAT pair back to back
  a_message_order :
  assert property (@(posedge clk) disable iff (rst) !order_error);
  a_dat_pair :
  assert property (@(posedge clk) disable iff (rst) !pair_error);

  // choice of flit
  a_new_matches :
  assert property (@(posedge clk) disable iff (rst) go == (kind == KIND_NEW));
  a_nak_first :
  assert property (@(posedge clk) disable iff (rst) kind == KIND_REPLAY || go |-> !nak_wanted);
  a_replay_first :
  assert property (@(posedge clk) disable iff (rst) go |-> !replay_valid);
  a_nak_in_episode :
  assert property (@(posedge clk) disable iff (rst) kind == KIND_NAK |-> s_nak_episode);
  a_init_ack_in_init :
  assert property (@(posedge clk) disable iff (rst) m_sent_init_ack |-> s_init && s_phy_ready);

  // a flit in every cycle while up or starting, none while quiet
  a_flit_every_cycle :
  assert property (@(posedge clk) disable iff (rst)
      s_phy_ready && (s_init || s_up) ##3 !s_quiet |=> m_phy_tx_valid);
  a_flit_cause :
  assert property (@(posedge clk) disable iff (rst) m_phy_tx_valid |-> $past(
      s_phy_ready && (s_init || s_up), 4
  ) && !$past(
      s_quiet
  ));
  a_nak_names_expected :
  assert property (@(posedge clk) disable iff (rst)
      m_phy_tx_valid && m_phy_tx_flit[`KMR_FLIT_TYPE] ==
  `KMR_FLIT_NAK
  |-> m_phy_tx_flit[`KMR_NAK_SEQ] == 8'($past(
      s_expected, 4
  )));

  // a nak leaves only while its episode is open, so its own ack is the flit before the one it names
  a_nak_open :
  assert property (@(posedge clk) disable iff (rst)
      m_phy_tx_valid && m_phy_tx_flit[`KMR_FLIT_TYPE] ==
  `KMR_FLIT_NAK
  |-> m_phy_tx_flit[`KMR_NAK_SEQ] == 8'(m_phy_tx_flit[`KMR_FLIT_ACK] + 1'b1));

  c_nak :
  cover property (@(posedge clk) disable iff (rst) kind == KIND_NAK);
  c_nak_withdrawn :
  cover property (@(posedge clk) disable iff (rst) kind == KIND_NAK ##4 m_phy_tx_valid && m_phy_tx_flit[`KMR_FLIT_TYPE] == `KMR_FLIT_IDLE);
  c_replay :
  cover property (@(posedge clk) disable iff (rst) kind == KIND_REPLAY);
  c_new_data :
  cover property (@(posedge clk) disable iff (rst)
      write && write_body[BODY_W-1-:`KMR_FLIT_TYPE_W] == `KMR_FLIT_DATA);
  c_init_ack :
  cover property (@(posedge clk) disable iff (rst) m_sent_init_ack);
  c_drop_when_down :
  cover property (@(posedge clk) disable iff (rst) s_down && s_req_valid);
  c_bridge_stalled :
  cover property (@(posedge clk) disable iff (rst) s_open && s_req_valid && !s_req_ready);

endmodule

bind kmr_link_tx kmr_link_tx_chk #(
    .SEQ_W(SEQ_W)
) u_kmr_link_tx_chk (
    .clk(clk),
    .rst(rst),
    .s_init(s_init),
    .s_up(s_up),
    .s_open(s_open),
    .s_down(s_down),
    .s_quiet(s_quiet),
    .s_phy_ready(s_phy_ready),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .s_req_msg(s_req_msg),
    .s_snp_valid(s_snp_valid),
    .s_snp_ready(s_snp_ready),
    .s_snp_msg(s_snp_msg),
    .s_rsp_valid(s_rsp_valid),
    .s_rsp_ready(s_rsp_ready),
    .s_rsp_msg(s_rsp_msg),
    .s_dat_valid(s_dat_valid),
    .s_dat_ready(s_dat_ready),
    .s_dat_hdr(s_dat_hdr),
    .s_dat_beat(s_dat_beat),
    .s_nak_episode(s_nak_episode),
    .s_expected(s_expected),
    .m_phy_tx_valid(m_phy_tx_valid),
    .m_phy_tx_flit(m_phy_tx_flit),
    .m_sent_init_ack(m_sent_init_ack),
    .kind(kind),
    .go(go),
    .nak_wanted(nak_wanted),
    .replay_valid(replay_valid),
    .write(write),
    .write_body(write_body)
);
