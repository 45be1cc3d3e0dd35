`include "kmr_defs.vh"

module kmr_link_rx_chk #(
    parameter int SEQ_W = `KMR_SEQ_W
) (
    input logic clk,
    input logic rst,
    input logic s_phy_ready,
    input logic s_phy_rx_valid,
    input logic [`KMR_FLIT_W-1:0] s_phy_rx_flit,
    input logic s_enable,
    input logic s_active,
    input logic s_starting,
    input logic m_init,
    input logic m_init_ack,
    input logic m_other,
    input logic m_valid,
    input logic [SEQ_W-1:0] m_ack,
    input logic [`KMR_VCS*8-1:0] m_credits,
    input logic m_nak,
    input logic m_nak_request,
    input logic m_episode,
    input logic [SEQ_W-1:0] m_expected,
    input logic [SEQ_W-1:0] m_last,
    input logic m_data,
    input logic [`KMR_CTRL_SLOTS*`KMR_LMSG_W-1:0] m_messages,
    input logic [`KMR_LDAT_HDR_W+`KMR_BEAT_W-1:0] m_dat_item,
    input logic [`KMR_CTRL_SLOTS-1:0] m_req_write,
    input logic [`KMR_CTRL_SLOTS-1:0] m_snp_write,
    input logic [`KMR_CTRL_SLOTS-1:0] m_rsp_write,
    input logic [2:0] m_req_count,
    input logic [2:0] m_snp_count,
    input logic [2:0] m_rsp_count,
    input logic m_evt_crc_error,
    input logic in_valid_reg,
    input logic [`KMR_FLIT_W-1:0] in_flit_reg,
    input logic accept,
    input logic nak_request
);

  localparam int FLIT_W = `KMR_FLIT_W;
  localparam int SLOTS = `KMR_CTRL_SLOTS;
  localparam int SLOT_W = `KMR_SLOT_W;
  localparam int MSG_W = `KMR_LMSG_W;
  localparam int ITEM_W = `KMR_LDAT_HDR_W + `KMR_BEAT_W;
  localparam int HALF = 1 << (SEQ_W - 1);

  // reference crc, a byte at a time with zlib's table
  logic [31:0] crc_table[256];

  initial begin
    logic [31:0] entry;
    for (int value = 0; value < 256; value++) begin
      entry = 32'(value);
      for (int step = 0; step < 8; step++)
      entry = entry[0] ? (entry >> 1) ^ 32'hedb88320 : entry >> 1;
      crc_table[value] = entry;
    end
  end

  function automatic logic crc_good(input logic [FLIT_W-1:0] flit);
    logic [31:0] state = 32'hffffffff;
    for (int byte_index = 0; byte_index < `KMR_FLIT_CRC_DATA_W / 8; byte_index++)
    state = (state >> 8) ^ crc_table[state[7:0]^flit[8*byte_index+:8]];
    return ~state == flit[`KMR_FLIT_CRC];
  endfunction

  // message channel of a slot, 0 REQ, 1 SNP, 2 RSP
  function automatic int channel_of(input logic [MSG_W-1:0] message);
    logic [`KMR_LOP_W-1:0] op = message[`KMR_LMSG_OP];
    if (op <= `KMR_LOP_EVICT) return 0;
    if (op <= `KMR_LOP_SNP_INV) return 1;
    return 2;
  endfunction

  function automatic logic [SLOTS-1:0] writes_of(input logic [FLIT_W-1:0] flit, input int channel);
    logic [SLOTS-1:0] writes = '0;
    int slots = flit[`KMR_FLIT_TYPE] == `KMR_FLIT_DATA ? `KMR_DATA_SLOTS : SLOTS;
    for (int slot = 0; slot < slots; slot++) begin
      writes[slot] = flit[slot*SLOT_W+`KMR_SLOT_VALID] &&
          channel_of(flit[slot*SLOT_W+:MSG_W]) == channel;
    end
    return writes;
  endfunction

  function automatic logic [SLOTS*MSG_W-1:0] messages_of(input logic [FLIT_W-1:0] flit);
    logic [SLOTS*MSG_W-1:0] messages;
    for (int slot = 0; slot < SLOTS; slot++) messages[slot*MSG_W+:MSG_W] = flit[slot*SLOT_W+:MSG_W];
    return messages;
  endfunction

  function automatic logic [3:0] type_of(input logic [FLIT_W-1:0] flit);
    return flit[`KMR_FLIT_TYPE];
  endfunction

  function automatic logic sequenced_of(input logic [FLIT_W-1:0] flit);
    return flit[`KMR_FLIT_TYPE] == `KMR_FLIT_CTRL || flit[`KMR_FLIT_TYPE] == `KMR_FLIT_DATA;
  endfunction

  // sequence number ahead of the expected one, 0 when it is the expected one, and -1 when it does
  // not fit or lies behind
  function automatic int ahead_of(input logic [FLIT_W-1:0] flit, input logic [SEQ_W-1:0] expected);
    logic [7:0] field = flit[`KMR_FLIT_SEQ];
    int distance = int'(SEQ_W'(field[SEQ_W-1:0] - expected));
    if ((field >> SEQ_W) != 0 || distance >= HALF) return -1;
    return distance;
  endfunction

  // check stage copy of the flit, with the reference crc
  logic check_valid;
  logic [FLIT_W-1:0] check_flit;
  logic check_crc_good;
  logic [SEQ_W-1:0] model_expected;

  // expected results a cycle later
  logic result_valid;
  logic result_init;
  logic result_init_ack;
  logic result_other;
  logic result_nak;
  logic result_drop;
  logic result_accept;
  logic [FLIT_W-1:0] result_flit;

  always_ff @(posedge clk) begin
    logic good;
    if (rst) begin
      check_valid <= 1'b0;
      model_expected <= '0;
      result_valid <= 1'b0;
      result_init <= 1'b0;
      result_init_ack <= 1'b0;
      result_other <= 1'b0;
      result_nak <= 1'b0;
      result_drop <= 1'b0;
      result_accept <= 1'b0;
    end else begin
      check_valid <= in_valid_reg;
      good = check_valid && check_crc_good && s_active;
      result_valid <= good && (type_of(
          check_flit
      ) == `KMR_FLIT_INIT || type_of(
          check_flit
      ) ==
      `KMR_FLIT_INIT_ACK
      ? s_starting : s_enable);
      result_init <= good && type_of(check_flit) == `KMR_FLIT_INIT;
      result_init_ack <= good && type_of(check_flit) == `KMR_FLIT_INIT_ACK;
      result_other <= good && type_of(
          check_flit
      ) != `KMR_FLIT_INIT && type_of(
          check_flit
      ) != `KMR_FLIT_INIT_ACK;
      result_nak <= good && type_of(check_flit) == `KMR_FLIT_NAK;
      result_drop <= check_valid && s_active && (!check_crc_good || (s_enable && sequenced_of(
          check_flit
      ) && ahead_of(
          check_flit, model_expected
      ) != 0));
      result_accept <= accept;
      if (accept) model_expected <= SEQ_W'(model_expected + 1'b1);
    end
    check_flit <= in_flit_reg;
    check_crc_good <= crc_good(in_flit_reg);
    result_flit <= check_flit;
  end

  // acceptance, exactly the expected flit and never a good one lost
  a_accept :
  assert property (@(posedge clk) disable iff (rst)
      accept == (check_valid && check_crc_good && s_active && s_enable && sequenced_of(
      check_flit
  ) && ahead_of(
      check_flit, model_expected
  ) == 0));
  a_expected :
  assert property (@(posedge clk) disable iff (rst)
      m_expected == model_expected && m_last == SEQ_W'(model_expected - 1'b1));

  // one nak per episode, none for a duplicate
  a_nak_request :
  assert property (@(posedge clk) disable iff (rst)
      nak_request == (!m_episode && s_active && s_enable && check_valid
      && (!check_crc_good || (sequenced_of(
      check_flit
  ) && ahead_of(
      check_flit, model_expected
  ) > 0))));
  a_episode_open :
  assert property (@(posedge clk) disable iff (rst) !m_episode ##1 m_episode |-> m_nak_request);
  a_episode_close :
  assert property (@(posedge clk) disable iff (rst) m_episode && !accept |=> m_episode);
  a_episode_end :
  assert property (@(posedge clk) disable iff (rst) accept |=> !m_episode);

  // results of the check stage
  a_results :
  assert property (@(posedge clk) disable iff (rst)
      m_valid == result_valid && m_init == result_init && m_init_ack == result_init_ack
      && m_other == result_other && m_nak == result_nak && m_evt_crc_error == result_drop);
  a_state_fields :
  assert property (@(posedge clk) disable iff (rst)
      m_valid |-> m_ack == result_flit[`KMR_FLIT_ACK] && m_credits == {
      result_flit[`KMR_FLIT_CREDIT_DAT],
      result_flit[`KMR_FLIT_CREDIT_RSP],
      result_flit[`KMR_FLIT_CREDIT_SNP],
      result_flit[`KMR_FLIT_CREDIT_REQ]
  });
  a_writes :
  assert property (@(posedge clk) disable iff (rst) m_req_write == (result_accept ? writes_of(
      result_flit, 0
  ) : '0) && m_snp_write == (result_accept ? writes_of(
      result_flit, 1
  ) : '0) && m_rsp_write == (result_accept ? writes_of(
      result_flit, 2
  ) : '0) && m_data == (result_accept && result_flit[`KMR_FLIT_TYPE] == `KMR_FLIT_DATA));
  a_counts :
  assert property (@(posedge clk) disable iff (rst) int'(m_req_count) == $countones(
      m_req_write
  ) && int'(m_snp_count) == $countones(
      m_snp_write
  ) && int'(m_rsp_count) == $countones(
      m_rsp_write
  ));
  a_messages :
  assert property (@(posedge clk) disable iff (rst) result_accept |-> m_messages == messages_of(
      result_flit
  ));
  a_dat_item :
  assert property (@(posedge clk) disable iff (rst)
      m_data |-> m_dat_item == ITEM_W'({result_flit[`KMR_DFLIT_BEAT], result_flit[`KMR_DFLIT_HDR]}));

  c_accept_ctrl :
  cover property (@(posedge clk) disable iff (rst) accept && type_of(check_flit) == `KMR_FLIT_CTRL);
  c_accept_data :
  cover property (@(posedge clk) disable iff (rst) m_data);
  c_five_slots :
  cover property (@(posedge clk) disable iff (rst) $countones(
      m_req_write | m_snp_write | m_rsp_write
  ) == SLOTS);
  c_crc_error :
  cover property (@(posedge clk) disable iff (rst) m_evt_crc_error);
  c_gap :
  cover property (@(posedge clk) disable iff (rst) nak_request && check_crc_good);
  c_duplicate :
  cover property (@(posedge clk) disable iff (rst)
      check_valid && check_crc_good && s_enable && sequenced_of(
      check_flit
  ) && ahead_of(
      check_flit, model_expected
  ) < 0);
  c_gap_in_episode :
  cover property (@(posedge clk) disable iff (rst)
      m_episode && check_valid && check_crc_good && s_enable && sequenced_of(
      check_flit
  ) && ahead_of(
      check_flit, model_expected
  ) > 0);
  c_episode_end :
  cover property (@(posedge clk) disable iff (rst) m_episode && accept);

endmodule

bind kmr_link_rx kmr_link_rx_chk #(
    .SEQ_W(SEQ_W)
) u_kmr_link_rx_chk (
    .clk(clk),
    .rst(rst),
    .s_phy_ready(s_phy_ready),
    .s_phy_rx_valid(s_phy_rx_valid),
    .s_phy_rx_flit(s_phy_rx_flit),
    .s_enable(s_enable),
    .s_active(s_active),
    .s_starting(s_starting),
    .m_init(m_init),
    .m_init_ack(m_init_ack),
    .m_other(m_other),
    .m_valid(m_valid),
    .m_ack(m_ack),
    .m_credits(m_credits),
    .m_nak(m_nak),
    .m_nak_request(m_nak_request),
    .m_episode(m_episode),
    .m_expected(m_expected),
    .m_last(m_last),
    .m_data(m_data),
    .m_messages(m_messages),
    .m_dat_item(m_dat_item),
    .m_req_write(m_req_write),
    .m_snp_write(m_snp_write),
    .m_rsp_write(m_rsp_write),
    .m_req_count(m_req_count),
    .m_snp_count(m_snp_count),
    .m_rsp_count(m_rsp_count),
    .m_evt_crc_error(m_evt_crc_error),
    .in_valid_reg(in_valid_reg),
    .in_flit_reg(in_flit_reg),
    .accept(accept),
    .nak_request(nak_request)
);
