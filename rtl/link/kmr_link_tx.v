`include "kmr_defs.vh"

module kmr_link_tx #(
    parameter SEQ_W = `KMR_SEQ_W
) (
    input clk,
    input rst,

    input [15:0] cfg_replay_timeout,

    input s_init,
    input s_got_init,
    input s_up,
    input s_open,
    input s_down,
    input s_quiet,
    input s_phy_ready,

    input s_req_valid,
    output s_req_ready,
    input [`KMR_LMSG_W-1:0] s_req_msg,
    input s_snp_valid,
    output s_snp_ready,
    input [`KMR_LMSG_W-1:0] s_snp_msg,
    input s_rsp_valid,
    output s_rsp_ready,
    input [`KMR_LMSG_W-1:0] s_rsp_msg,
    input s_dat_valid,
    output s_dat_ready,
    input [`KMR_LDAT_HDR_W-1:0] s_dat_hdr,
    input [`KMR_BEAT_W-1:0] s_dat_beat,

    input s_rx_valid,
    input [SEQ_W-1:0] s_rx_ack,
    input [`KMR_VCS*8-1:0] s_rx_credits,
    input s_rx_nak,
    input [SEQ_W-1:0] s_rx_nak_seq,
    input s_nak_request,
    input s_nak_episode,
    input [SEQ_W-1:0] s_expected,
    input [SEQ_W-1:0] s_last,
    input [`KMR_VCS*8-1:0] s_freed,

    output m_phy_tx_valid,
    output [`KMR_FLIT_W-1:0] m_phy_tx_flit,

    output m_sent_init_ack,
    output m_retrain,
    output m_fail,
    output m_evt_replay
);

  localparam MSG_W = `KMR_LMSG_W;
  localparam DAT_W = `KMR_LDAT_HDR_W + `KMR_BEAT_W;
  localparam TYPE_W = `KMR_FLIT_TYPE_W;
  localparam FIELD_W = `KMR_SEQ_W;
  localparam STATE_W = FIELD_W + `KMR_VCS * 8;
  localparam PAYLOAD_W = `KMR_FLIT_CRC_DATA_W - FIELD_W - STATE_W - TYPE_W;
  localparam BODY_W = TYPE_W + PAYLOAD_W;
  localparam CRC_W = `KMR_FLIT_W - `KMR_FLIT_CRC_DATA_W;
  localparam QUEUE_DEPTH = 4;
  localparam DAT_QUEUE_DEPTH = 2;

  localparam [2:0] KIND_NONE = 3'd0;
  localparam [2:0] KIND_IDLE = 3'd1;
  localparam [2:0] KIND_NAK = 3'd2;
  localparam [2:0] KIND_INIT = 3'd3;
  localparam [2:0] KIND_INIT_ACK = 3'd4;
  localparam [2:0] KIND_REPLAY = 3'd5;
  localparam [2:0] KIND_NEW = 3'd6;

  // sequence numbers fill the low bits of their 8-bit fields
  function [FIELD_W-1:0] field_of;
    input [SEQ_W-1:0] value;
    begin
      field_of = {FIELD_W{1'b0}};
      field_of[SEQ_W-1:0] = value;
    end
  endfunction

  // input queues
  wire req_ready;
  wire snp_ready;
  wire rsp_ready;
  wire dat_ready;
  wire [MSG_W-1:0] req_head;
  wire [MSG_W-1:0] req_second;
  wire [MSG_W-1:0] snp_head;
  wire [MSG_W-1:0] snp_second;
  wire [MSG_W-1:0] rsp_head;
  wire [MSG_W-1:0] rsp_second;
  wire [DAT_W-1:0] dat_head;
  wire [DAT_W-1:0] unused_dat_second;
  wire req_has_one;
  wire req_has_two;
  wire snp_has_one;
  wire snp_has_two;
  wire rsp_has_one;
  wire rsp_has_two;
  wire dat_has_one;
  wire unused_dat_has_two;
  wire [1:0] req_pop;
  wire [1:0] snp_pop;
  wire [1:0] rsp_pop;
  wire dat_pop;

  // a down link takes every message and drops it, and nothing is taken in reset
  assign s_req_ready = ~rst & (s_down | (s_open & req_ready));
  assign s_snp_ready = ~rst & (s_down | (s_open & snp_ready));
  assign s_rsp_ready = ~rst & (s_down | (s_open & rsp_ready));
  assign s_dat_ready = ~rst & (s_down | (s_open & dat_ready));

  kmr_link_txq #(
      .WIDTH(MSG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_req_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_req_valid & s_open),
      .s_ready(req_ready),
      .s_data(s_req_msg),
      .m_head(req_head),
      .m_second(req_second),
      .m_has_one(req_has_one),
      .m_has_two(req_has_two),
      .s_pop(req_pop)
  );

  kmr_link_txq #(
      .WIDTH(MSG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_snp_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_snp_valid & s_open),
      .s_ready(snp_ready),
      .s_data(s_snp_msg),
      .m_head(snp_head),
      .m_second(snp_second),
      .m_has_one(snp_has_one),
      .m_has_two(snp_has_two),
      .s_pop(snp_pop)
  );

  kmr_link_txq #(
      .WIDTH(MSG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_rsp_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_rsp_valid & s_open),
      .s_ready(rsp_ready),
      .s_data(s_rsp_msg),
      .m_head(rsp_head),
      .m_second(rsp_second),
      .m_has_one(rsp_has_one),
      .m_has_two(rsp_has_two),
      .s_pop(rsp_pop)
  );

  kmr_link_txq #(
      .WIDTH(DAT_W),
      .DEPTH(DAT_QUEUE_DEPTH)
  ) u_dat_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_dat_valid & s_open),
      .s_ready(dat_ready),
      .s_data({s_dat_beat, s_dat_hdr}),
      .m_head(dat_head),
      .m_second(unused_dat_second),
      .m_has_one(dat_has_one),
      .m_has_two(unused_dat_has_two),
      .s_pop({1'b0, dat_pop})
  );

  // flit choice
  wire available;
  wire go;
  wire [TYPE_W-1:0] new_type;
  wire [PAYLOAD_W-1:0] new_payload;
  wire [SEQ_W-1:0] next_seq;
  wire full;
  wire block;
  wire replay_valid;
  wire replay_take;
  wire [SEQ_W-1:0] replay_seq;
  wire [BODY_W-1:0] replay_body;
  wire write;
  wire [SEQ_W-1:0] write_seq;
  wire [BODY_W-1:0] write_body;

  reg [2:0] kind;
  reg nak_pending_reg;
  wire nak_wanted;

  assign nak_wanted = s_nak_episode & (s_nak_request | nak_pending_reg);

  always @* begin
    kind = KIND_NONE;
    if (s_phy_ready) begin
      if (s_init) begin
        kind = s_got_init ? KIND_INIT_ACK : KIND_INIT;
      end else if (s_up) begin
        if (nak_wanted) begin
          kind = KIND_NAK;
        end else if (replay_valid) begin
          kind = KIND_REPLAY;
        end else if (available && !full && !block) begin
          kind = KIND_NEW;
        end else begin
          kind = KIND_IDLE;
        end
      end
    end
  end

  // the same condition as KIND_NEW, written flat because it steers the queue pops
  assign go = s_phy_ready & ~s_init & s_up & ~nak_wanted & ~replay_valid & available & ~full & ~block;
  assign m_sent_init_ack = kind == KIND_INIT_ACK;
  assign replay_take = kind == KIND_REPLAY;

  // one nak per error episode, dropped when the episode ends before it is chosen
  always @(posedge clk) begin
    if (rst) begin
      nak_pending_reg <= 1'b0;
    end else begin
      nak_pending_reg <= nak_wanted & (kind != KIND_NAK);
    end
  end

  kmr_link_txarb u_arb (
      .clk(clk),
      .rst(rst),
      .s_credit_valid(s_rx_valid),
      .s_credit_req(s_rx_credits[`KMR_VC_REQ*8+:8]),
      .s_credit_snp(s_rx_credits[`KMR_VC_SNP*8+:8]),
      .s_credit_rsp(s_rx_credits[`KMR_VC_RSP*8+:8]),
      .s_credit_dat(s_rx_credits[`KMR_VC_DAT*8+:8]),
      .s_req_head(req_head),
      .s_req_second(req_second),
      .s_req_has_one(req_has_one),
      .s_req_has_two(req_has_two),
      .m_req_pop(req_pop),
      .s_snp_head(snp_head),
      .s_snp_second(snp_second),
      .s_snp_has_one(snp_has_one),
      .s_snp_has_two(snp_has_two),
      .m_snp_pop(snp_pop),
      .s_rsp_head(rsp_head),
      .s_rsp_second(rsp_second),
      .s_rsp_has_one(rsp_has_one),
      .s_rsp_has_two(rsp_has_two),
      .m_rsp_pop(rsp_pop),
      .s_dat_head(dat_head),
      .s_dat_has_one(dat_has_one),
      .m_dat_pop(dat_pop),
      .m_available(available),
      .s_go(go),
      .m_type(new_type),
      .m_payload(new_payload)
  );

  kmr_link_replay #(
      .SEQ_W (SEQ_W),
      .BODY_W(BODY_W)
  ) u_replay (
      .clk(clk),
      .rst(rst),
      .cfg_replay_timeout(cfg_replay_timeout),
      .s_up(s_up),
      .s_active(~s_down),
      .s_phy_ready(s_phy_ready),
      .s_ack_valid(s_rx_valid),
      .s_ack(s_rx_ack),
      .s_nak_valid(s_rx_nak),
      .s_nak_seq(s_rx_nak_seq),
      .s_new(go),
      .m_next_seq(next_seq),
      .m_full(full),
      .m_block(block),
      .m_replay_valid(replay_valid),
      .s_replay_take(replay_take),
      .m_replay_seq(replay_seq),
      .m_replay_body(replay_body),
      .s_write(write),
      .s_write_seq(write_seq),
      .s_write_body(write_body),
      .m_retrain(m_retrain),
      .m_fail(m_fail),
      .m_evt_replay(m_evt_replay)
  );

  // stage one, flit body
  reg [2:0] body_kind_reg;
  reg [SEQ_W-1:0] body_seq_reg;
  reg [SEQ_W-1:0] body_nak_reg;
  reg [TYPE_W-1:0] body_type;
  reg [PAYLOAD_W-1:0] body_payload;

  always @(posedge clk) begin
    if (rst) begin
      body_kind_reg <= KIND_NONE;
    end else begin
      body_kind_reg <= kind;
    end
    body_seq_reg <= replay_take ? replay_seq : next_seq;
    body_nak_reg <= s_expected;
  end

  always @* begin
    body_payload = {PAYLOAD_W{1'b0}};
    case (body_kind_reg)
      KIND_NEW: begin
        body_type = new_type;
        body_payload = new_payload;
      end
      KIND_REPLAY: begin
        body_type = replay_body[BODY_W-1:PAYLOAD_W];
        body_payload = replay_body[PAYLOAD_W-1:0];
      end
      KIND_NAK: begin
        body_type = `KMR_FLIT_NAK;
        body_payload[SEQ_W-1:0] = body_nak_reg;
      end
      KIND_INIT: body_type = `KMR_FLIT_INIT;
      KIND_INIT_ACK: body_type = `KMR_FLIT_INIT_ACK;
      default: body_type = `KMR_FLIT_IDLE;
    endcase
  end

  // stage two, replay buffer write and the first half of the crc
  reg crc_valid_reg;
  reg crc_write_reg;
  reg crc_nak_reg;
  reg crc_nak_live_reg;
  reg [FIELD_W-1:0] crc_seq_reg;
  reg [TYPE_W-1:0] crc_type_reg;
  reg [PAYLOAD_W-1:0] crc_payload_reg;
  wire sequenced;
  wire [FIELD_W-1:0] body_seq_field;

  assign sequenced = (body_kind_reg == KIND_NEW) | (body_kind_reg == KIND_REPLAY);
  assign body_seq_field = field_of(body_seq_reg);

  always @(posedge clk) begin
    if (rst) begin
      crc_valid_reg <= 1'b0;
      crc_write_reg <= 1'b0;
      crc_nak_reg <= 1'b0;
      crc_nak_live_reg <= 1'b0;
    end else begin
      crc_valid_reg <= body_kind_reg != KIND_NONE;
      crc_write_reg <= body_kind_reg == KIND_NEW;
      crc_nak_reg <= body_kind_reg == KIND_NAK;
      crc_nak_live_reg <= (body_kind_reg == KIND_NAK) & s_nak_episode;
    end
    crc_seq_reg <= sequenced ? body_seq_field : {FIELD_W{1'b0}};
    crc_type_reg <= body_type;
    crc_payload_reg <= body_payload;
  end

  assign write = crc_write_reg;
  assign write_seq = crc_seq_reg[SEQ_W-1:0];
  assign write_body = {crc_type_reg, crc_payload_reg};

  reg out_valid_reg;
  reg out_nak_reg;
  reg out_nak_live_reg;
  reg [FIELD_W-1:0] out_seq_reg;
  reg [TYPE_W-1:0] out_type_reg;
  reg [PAYLOAD_W-1:0] out_payload_reg;
  wire [CRC_W-1:0] body_crc;

  kmr_crc32_pipe #(
      .DATA_W(`KMR_FLIT_CRC_DATA_W),
      .GROUPS(4)
  ) u_body_crc (
      .clk(clk),
      .s_data({crc_seq_reg, {STATE_W{1'b0}}, crc_type_reg, crc_payload_reg}),
      .m_crc(body_crc)
  );

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_nak_reg <= 1'b0;
      out_nak_live_reg <= 1'b0;
    end else begin
      out_valid_reg <= crc_valid_reg;
      out_nak_reg <= crc_nak_reg;
      out_nak_live_reg <= crc_nak_live_reg & s_nak_episode;
    end
    out_seq_reg <= crc_seq_reg;
    out_type_reg <= crc_type_reg;
    out_payload_reg <= crc_payload_reg;
  end

  // stage three, acknowledgement and credits as they stand now, and the crc over them, with the flits
  // still in the pipe cut off once a retrain starts or the link goes down
  wire [STATE_W-1:0] state;
  wire [  CRC_W-1:0] state_crc;
  wire [  CRC_W-1:0] zero_crc;

  assign state = {
    field_of(s_last),
    s_freed[`KMR_VC_REQ*8+:8],
    s_freed[`KMR_VC_SNP*8+:8],
    s_freed[`KMR_VC_RSP*8+:8],
    s_freed[`KMR_VC_DAT*8+:8]
  };

  kmr_crc32 #(
      .DATA_W(`KMR_FLIT_CRC_DATA_W)
  ) u_state_crc (
      .s_data({{FIELD_W{1'b0}}, state, {BODY_W{1'b0}}}),
      .m_crc (state_crc)
  );

  // both partial crcs carry the zlib constant, so a third copy brings it back
  kmr_crc32 #(
      .DATA_W(`KMR_FLIT_CRC_DATA_W)
  ) u_zero_crc (
      .s_data({`KMR_FLIT_CRC_DATA_W{1'b0}}),
      .m_crc (zero_crc)
  );

  // A NAK whose episode ended while it was in the pipe leaves as an IDLE flit, because the ACK
  // filled in here may already cover the flit it names. An IDLE body has the crc of zeros.
  wire nak_withdrawn;
  wire [CRC_W-1:0] tx_body_crc;
  wire [TYPE_W-1:0] tx_type;
  wire [PAYLOAD_W-1:0] tx_payload;

  assign nak_withdrawn = out_nak_reg & ~(out_nak_live_reg & s_nak_episode);
  assign tx_body_crc = nak_withdrawn ? zero_crc : body_crc;
  assign tx_type = nak_withdrawn ? `KMR_FLIT_IDLE : out_type_reg;
  assign tx_payload = nak_withdrawn ? {PAYLOAD_W{1'b0}} : out_payload_reg;

  reg tx_valid_reg;
  reg [`KMR_FLIT_W-1:0] tx_flit_reg;

  always @(posedge clk) begin
    if (rst) begin
      tx_valid_reg <= 1'b0;
    end else begin
      tx_valid_reg <= out_valid_reg & ~s_quiet;
    end
    tx_flit_reg <= {tx_body_crc ^ state_crc ^ zero_crc, out_seq_reg, state, tx_type, tx_payload};
  end

  assign m_phy_tx_valid = ~rst & tx_valid_reg;
  assign m_phy_tx_flit  = tx_flit_reg;

endmodule
