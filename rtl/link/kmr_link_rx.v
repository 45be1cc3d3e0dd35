`include "kmr_defs.vh"

module kmr_link_rx #(
    parameter SEQ_W = `KMR_SEQ_W
) (
    input clk,
    input rst,

    input s_phy_ready,
    input s_phy_rx_valid,
    input [`KMR_FLIT_W-1:0] s_phy_rx_flit,

    input s_enable,
    input s_active,
    input s_starting,

    output m_init,
    output m_init_ack,
    output m_other,

    output m_valid,
    output [SEQ_W-1:0] m_ack,
    output [`KMR_VCS*8-1:0] m_credits,
    output m_nak,
    output [SEQ_W-1:0] m_nak_seq,

    output m_nak_request,
    output m_episode,
    output [SEQ_W-1:0] m_expected,
    output [SEQ_W-1:0] m_last,

    output m_data,
    output [`KMR_CTRL_SLOTS*`KMR_LMSG_W-1:0] m_messages,
    output [`KMR_LDAT_HDR_W+`KMR_BEAT_W-1:0] m_dat_item,
    output [`KMR_CTRL_SLOTS-1:0] m_req_write,
    output [`KMR_CTRL_SLOTS-1:0] m_snp_write,
    output [`KMR_CTRL_SLOTS-1:0] m_rsp_write,
    output [3*`KMR_CTRL_SLOTS-1:0] m_rank,
    output [2:0] m_req_count,
    output [2:0] m_snp_count,
    output [2:0] m_rsp_count,

    // every flit dropped for a bad crc or a sequence number other than the expected one
    output m_evt_crc_error
);

  localparam FIELD_W = `KMR_SEQ_W;
  localparam PAYLOAD_W = `KMR_FLIT_CRC_DATA_W - 2 * FIELD_W - `KMR_VCS * 8 - `KMR_FLIT_TYPE_W;
  localparam SLOTS = `KMR_CTRL_SLOTS;
  localparam DATA_SLOTS = `KMR_DATA_SLOTS;
  localparam SLOT_W = `KMR_SLOT_W;
  localparam MSG_W = `KMR_LMSG_W;
  localparam CRC_W = `KMR_FLIT_W - `KMR_FLIT_CRC_DATA_W;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;

  // a message goes to the channel that its opcode names, and an opcode of no message channel to RSP
  localparam [1:0] CHANNEL_REQ = `KMR_VC_REQ;
  localparam [1:0] CHANNEL_SNP = `KMR_VC_SNP;
  localparam [1:0] CHANNEL_RSP = `KMR_VC_RSP;

  function [1:0] channel_of;
    input [`KMR_LOP_W-1:0] op;
    begin
      if (op <= `KMR_LOP_EVICT) begin
        channel_of = CHANNEL_REQ;
      end else if (op <= `KMR_LOP_SNP_INV) begin
        channel_of = CHANNEL_SNP;
      end else begin
        channel_of = CHANNEL_RSP;
      end
    end
  endfunction

  // lowest bit of the opcode field inside a message
  function integer op_low;
    input integer width;
    reg [MSG_W-1:0] mask;
    integer index;
    begin
      mask = {MSG_W{1'b0}};
      mask[`KMR_LMSG_OP] = {`KMR_LOP_W{1'b1}};
      op_low = 0;
      for (index = width - 1; index >= 0; index = index - 1) begin
        if (mask[index]) begin
          op_low = index;
        end
      end
    end
  endfunction

  localparam OP_LOW = op_low(MSG_W);

  // sequence number ahead of the expected one by less than half the space
  function ahead_of;
    input [SEQ_W-1:0] seq;
    input [SEQ_W-1:0] expected;
    reg [SEQ_W-1:0] distance;
    begin
      distance = seq - expected;
      ahead_of = (distance != {SEQ_W{1'b0}}) & ~distance[SEQ_W-1];
    end
  endfunction

  reg [SEQ_W-1:0] expected_reg;
  reg [SEQ_W-1:0] expected_plus_reg;
  reg [SEQ_W-1:0] last_reg;
  reg episode_reg;

  // stage zero, input register
  reg in_valid_reg;
  reg [`KMR_FLIT_W-1:0] in_flit_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_phy_rx_valid & s_phy_ready;
    end
    in_flit_reg <= s_phy_rx_flit;
  end

  // stage one, crc groups, type and slot decode, sequence compare against both candidates
  wire [FIELD_W-1:0] in_seq_field;
  wire [SEQ_W-1:0] in_seq;
  wire in_seq_fits;
  wire [`KMR_FLIT_TYPE_W-1:0] in_type;
  wire in_ctrl;
  wire in_data;
  wire [SLOTS-1:0] in_slot_valid;
  wire [2*SLOTS-1:0] in_channel;
  wire [SLOTS-1:0] in_req;
  wire [SLOTS-1:0] in_snp;
  wire [SLOTS-1:0] in_rsp;
  wire [3*SLOTS-1:0] in_rank;
  wire [CRC_W-1:0] computed_crc;

  assign in_seq_field = in_flit_reg[`KMR_FLIT_SEQ];
  assign in_seq = in_seq_field[SEQ_W-1:0];
  generate
    if (SEQ_W < FIELD_W) begin : g_short_seq
      assign in_seq_fits = in_seq_field[FIELD_W-1:SEQ_W] == {(FIELD_W - SEQ_W) {1'b0}};
    end else begin : g_full_seq
      assign in_seq_fits = 1'b1;
    end
  endgenerate
  assign in_type = in_flit_reg[`KMR_FLIT_TYPE];
  assign in_ctrl = in_type == `KMR_FLIT_CTRL;
  assign in_data = in_type == `KMR_FLIT_DATA;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_decode
      wire slot_valid_bit;
      wire [`KMR_LOP_W-1:0] slot_op;
      wire [1:0] channel;

      assign slot_valid_bit = in_flit_reg[slot*SLOT_W+`KMR_SLOT_VALID];
      assign slot_op = in_flit_reg[slot*SLOT_W+OP_LOW+:`KMR_LOP_W];
      assign channel = channel_of(slot_op);
      assign in_channel[2*slot+:2] = channel;
      if (slot < DATA_SLOTS) begin : g_shared
        assign in_slot_valid[slot] = slot_valid_bit & (in_ctrl | in_data);
      end else begin : g_ctrl_only
        assign in_slot_valid[slot] = slot_valid_bit & in_ctrl;
      end
      assign in_req[slot] = in_slot_valid[slot] & (channel == CHANNEL_REQ);
      assign in_snp[slot] = in_slot_valid[slot] & (channel == CHANNEL_SNP);
      assign in_rsp[slot] = in_slot_valid[slot] & (channel == CHANNEL_RSP);
    end

    // rank of each slot among the earlier slots of its own channel
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_rank
      reg [2:0] rank;
      integer earlier;

      always @* begin
        rank = 3'd0;
        for (earlier = 0; earlier < slot; earlier = earlier + 1) begin
          rank = rank + {2'd0, in_slot_valid[earlier] & (in_channel[2*earlier+:2] == in_channel[2*slot+:2])};
        end
      end

      assign in_rank[3*slot+:3] = rank;
    end
  endgenerate

  function [2:0] ones;
    input [SLOTS-1:0] bits;
    integer index;
    begin
      ones = 3'd0;
      for (index = 0; index < SLOTS; index = index + 1) begin
        ones = ones + {2'd0, bits[index]};
      end
    end
  endfunction

  kmr_crc32_pipe #(
      .DATA_W(`KMR_FLIT_CRC_DATA_W),
      .GROUPS(4)
  ) u_crc (
      .clk(clk),
      .s_data(in_flit_reg[`KMR_FLIT_CRC_DATA_W-1:0]),
      .m_crc(computed_crc)
  );

  reg check_valid_reg;
  reg [CRC_W-1:0] check_crc_reg;
  reg [FIELD_W-1:0] check_ack_reg;
  reg [`KMR_VCS*8-1:0] check_credits_reg;
  reg [`KMR_FLIT_PAYLOAD] check_payload_reg;
  reg check_sequenced_reg;
  reg check_data_reg;
  reg check_nak_reg;
  reg check_init_reg;
  reg check_init_ack_reg;
  reg check_match_reg;
  reg check_match_plus_reg;
  reg check_ahead_reg;
  reg check_ahead_plus_reg;
  reg [SLOTS-1:0] check_req_reg;
  reg [SLOTS-1:0] check_snp_reg;
  reg [SLOTS-1:0] check_rsp_reg;
  reg [3*SLOTS-1:0] check_rank_reg;
  reg [2:0] check_req_count_reg;
  reg [2:0] check_snp_count_reg;
  reg [2:0] check_rsp_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      check_valid_reg <= 1'b0;
    end else begin
      check_valid_reg <= in_valid_reg;
    end
    check_crc_reg <= in_flit_reg[`KMR_FLIT_CRC];
    check_ack_reg <= in_flit_reg[`KMR_FLIT_ACK];
    check_credits_reg <= {
      in_flit_reg[`KMR_FLIT_CREDIT_DAT],
      in_flit_reg[`KMR_FLIT_CREDIT_RSP],
      in_flit_reg[`KMR_FLIT_CREDIT_SNP],
      in_flit_reg[`KMR_FLIT_CREDIT_REQ]
    };
    check_payload_reg <= in_flit_reg[`KMR_FLIT_PAYLOAD];
    check_sequenced_reg <= in_ctrl | in_data;
    check_data_reg <= in_data;
    check_nak_reg <= in_type == `KMR_FLIT_NAK;
    check_init_reg <= in_type == `KMR_FLIT_INIT;
    check_init_ack_reg <= in_type == `KMR_FLIT_INIT_ACK;
    check_match_reg <= in_seq_fits & (in_seq == expected_reg);
    check_match_plus_reg <= in_seq_fits & (in_seq == expected_plus_reg);
    check_ahead_reg <= in_seq_fits & ahead_of(in_seq, expected_reg);
    check_ahead_plus_reg <= in_seq_fits & ahead_of(in_seq, expected_plus_reg);
    check_req_reg <= in_req;
    check_snp_reg <= in_snp;
    check_rsp_reg <= in_rsp;
    check_rank_reg <= in_rank;
    check_req_count_reg <= ones(in_req);
    check_snp_count_reg <= ones(in_snp);
    check_rsp_count_reg <= ones(in_rsp);
  end

  // stage two, crc check and sequence decision
  reg  accept_reg;
  wire crc_good;
  wire good;
  wire bad;
  wire match;
  wire ahead;
  wire accept;
  wire gap;
  wire nak_request;
  wire drop;

  assign crc_good = computed_crc == check_crc_reg;
  assign good = check_valid_reg & crc_good & s_active;
  assign bad = check_valid_reg & ~crc_good & s_active;

  // expected moved on if the previous flit was taken
  assign match = accept_reg ? check_match_plus_reg : check_match_reg;
  assign ahead = accept_reg ? check_ahead_plus_reg : check_ahead_reg;

  assign accept = good & s_enable & check_sequenced_reg & match;
  assign gap = good & s_enable & check_sequenced_reg & ahead;
  assign nak_request = ~episode_reg & (gap | (bad & s_enable));

  // Gaps and duplicates are counted on every flit, also inside an open episode, so that the
  // count matches the flits dropped.
  assign drop = bad | (good & s_enable & check_sequenced_reg & ~match);

  always @(posedge clk) begin
    if (rst) begin
      expected_reg <= {SEQ_W{1'b0}};
      expected_plus_reg <= SEQ_ONE;
      last_reg <= {SEQ_W{1'b1}};
      episode_reg <= 1'b0;
      accept_reg <= 1'b0;
    end else begin
      if (accept) begin
        expected_reg <= expected_plus_reg;
        expected_plus_reg <= expected_plus_reg + SEQ_ONE;
        last_reg <= expected_reg;
      end
      if (accept) begin
        episode_reg <= 1'b0;
      end else if (nak_request) begin
        episode_reg <= 1'b1;
      end
      accept_reg <= accept;
    end
  end

  assign m_expected = expected_reg;
  assign m_last = last_reg;
  assign m_episode = episode_reg;

  // results, where acknowledgement and credits count only from a partner in the same session
  reg valid_reg;
  reg init_reg;
  reg init_ack_reg;
  reg other_reg;
  reg nak_reg;
  reg nak_request_reg;
  reg drop_reg;
  reg [SEQ_W-1:0] ack_reg;
  reg [`KMR_VCS*8-1:0] credits_reg;
  reg data_reg;
  reg [PAYLOAD_W-1:0] payload_reg;
  reg [SLOTS-1:0] req_write_reg;
  reg [SLOTS-1:0] snp_write_reg;
  reg [SLOTS-1:0] rsp_write_reg;
  reg [3*SLOTS-1:0] rank_reg;
  reg [2:0] req_count_reg;
  reg [2:0] snp_count_reg;
  reg [2:0] rsp_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      init_reg <= 1'b0;
      init_ack_reg <= 1'b0;
      other_reg <= 1'b0;
      nak_reg <= 1'b0;
      nak_request_reg <= 1'b0;
      drop_reg <= 1'b0;
      req_write_reg <= {SLOTS{1'b0}};
      snp_write_reg <= {SLOTS{1'b0}};
      rsp_write_reg <= {SLOTS{1'b0}};
      req_count_reg <= 3'd0;
      snp_count_reg <= 3'd0;
      rsp_count_reg <= 3'd0;
      data_reg <= 1'b0;
    end else begin
      valid_reg <= good & (check_init_reg | check_init_ack_reg ? s_starting : s_enable);
      init_reg <= good & check_init_reg;
      init_ack_reg <= good & check_init_ack_reg;
      other_reg <= good & ~check_init_reg & ~check_init_ack_reg;
      nak_reg <= good & check_nak_reg;
      nak_request_reg <= nak_request;
      drop_reg <= drop;
      req_write_reg <= accept ? check_req_reg : {SLOTS{1'b0}};
      snp_write_reg <= accept ? check_snp_reg : {SLOTS{1'b0}};
      rsp_write_reg <= accept ? check_rsp_reg : {SLOTS{1'b0}};
      req_count_reg <= accept ? check_req_count_reg : 3'd0;
      snp_count_reg <= accept ? check_snp_count_reg : 3'd0;
      rsp_count_reg <= accept ? check_rsp_count_reg : 3'd0;
      data_reg <= accept & check_data_reg;
    end
    ack_reg <= check_ack_reg[SEQ_W-1:0];
    credits_reg <= check_credits_reg;
    payload_reg <= check_payload_reg;
    rank_reg <= check_rank_reg;
  end

  assign m_init = init_reg;
  assign m_init_ack = init_ack_reg;
  assign m_other = other_reg;
  assign m_valid = valid_reg;
  assign m_ack = ack_reg;
  assign m_credits = credits_reg;
  assign m_nak = nak_reg;
  assign m_nak_seq = payload_reg[SEQ_W-1:0];
  assign m_nak_request = nak_request_reg;
  assign m_data = data_reg;

  // slot messages without their valid and spare bits, and the data beat behind its header
  wire [`KMR_FLIT_PAYLOAD] unused_payload;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_message
      assign m_messages[slot*MSG_W+:MSG_W] = payload_reg[slot*SLOT_W+:MSG_W];
    end
  endgenerate

  assign m_dat_item = {payload_reg[`KMR_DFLIT_BEAT], payload_reg[`KMR_DFLIT_HDR]};
  assign unused_payload = payload_reg;
  assign m_req_write = req_write_reg;
  assign m_snp_write = snp_write_reg;
  assign m_rsp_write = rsp_write_reg;
  assign m_rank = rank_reg;
  assign m_req_count = req_count_reg;
  assign m_snp_count = snp_count_reg;
  assign m_rsp_count = rsp_count_reg;
  assign m_evt_crc_error = ~rst & drop_reg;

endmodule
