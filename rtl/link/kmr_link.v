`include "kmr_defs.vh"

module kmr_link #(
    parameter SEQ_W = `KMR_SEQ_W,
    parameter REQ_CREDITS = `KMR_LINK_REQ_CREDITS,
    parameter SNP_CREDITS = `KMR_LINK_SNP_CREDITS,
    parameter RSP_CREDITS = `KMR_LINK_RSP_CREDITS,
    parameter DAT_CREDITS = `KMR_LINK_DAT_CREDITS
) (
    input wire clk,
    input wire rst,

    input  wire [15:0] cfg_replay_timeout,
    input  wire [15:0] cfg_retrain_timeout,
    input  wire        s_contain,
    output wire        link_up,
    output wire        link_down,
    // a received flit dropped for a bad crc or sequence number
    output wire        evt_crc_error,
    output wire        evt_replay,
    output wire        evt_retrain,

    input  wire                   s_req_valid,
    output wire                   s_req_ready,
    input  wire [`KMR_LMSG_W-1:0] s_req_msg,
    input  wire                   s_snp_valid,
    output wire                   s_snp_ready,
    input  wire [`KMR_LMSG_W-1:0] s_snp_msg,
    input  wire                   s_rsp_valid,
    output wire                   s_rsp_ready,
    input  wire [`KMR_LMSG_W-1:0] s_rsp_msg,

    input  wire                       s_dat_valid,
    output wire                       s_dat_ready,
    input  wire [`KMR_LDAT_HDR_W-1:0] s_dat_hdr,
    input  wire [    `KMR_BEAT_W-1:0] s_dat_beat,

    output wire                       m_req_valid,
    input  wire                       m_req_ready,
    output wire [    `KMR_LMSG_W-1:0] m_req_msg,
    output wire                       m_snp_valid,
    input  wire                       m_snp_ready,
    output wire [    `KMR_LMSG_W-1:0] m_snp_msg,
    output wire                       m_rsp_valid,
    input  wire                       m_rsp_ready,
    output wire [    `KMR_LMSG_W-1:0] m_rsp_msg,
    output wire                       m_dat_valid,
    input  wire                       m_dat_ready,
    output wire [`KMR_LDAT_HDR_W-1:0] m_dat_hdr,
    output wire [    `KMR_BEAT_W-1:0] m_dat_beat,

    output wire                   m_phy_tx_valid,
    output wire [`KMR_FLIT_W-1:0] m_phy_tx_flit,
    input  wire                   s_phy_rx_valid,
    input  wire [`KMR_FLIT_W-1:0] s_phy_rx_flit,
    input  wire                   s_phy_ready,
    output wire                   m_phy_retrain_req,
    input  wire                   s_phy_retrain_done,
    input  wire                   s_phy_retrain_ok
);

  localparam SLOTS = `KMR_CTRL_SLOTS;
  localparam STATE_W = `KMR_VCS * 8;

  reg phy_ready_reg;

  always @(posedge clk) begin
    if (rst) begin
      phy_ready_reg <= 1'b0;
    end else begin
      phy_ready_reg <= s_phy_ready;
    end
  end

  // link state
  wire init;
  wire quiet;
  wire sent_init_ack;
  wire fail;
  wire got_init;
  wire up;
  wire open;
  wire down;
  wire retrain;
  wire rx_init;
  wire rx_init_ack;
  wire rx_other;

  kmr_link_ctrl u_ctrl (
      .clk(clk),
      .rst(rst),
      .cfg_retrain_timeout(cfg_retrain_timeout),
      .s_init(rx_init),
      .s_init_ack(rx_init_ack),
      .s_other(rx_other),
      .s_sent_init_ack(sent_init_ack),
      .s_retrain(retrain),
      .s_fail(fail),
      .s_contain(s_contain),
      .m_phy_retrain_req(m_phy_retrain_req),
      .s_phy_retrain_done(s_phy_retrain_done),
      .s_phy_retrain_ok(s_phy_retrain_ok),
      .m_init(init),
      .m_quiet(quiet),
      .m_got_init(got_init),
      .m_up(up),
      .m_open(open),
      .m_down(down),
      .m_evt_retrain(evt_retrain)
  );

  assign link_up   = open;
  assign link_down = down;

  // receive
  wire rx_valid;
  wire [SEQ_W-1:0] rx_ack;
  wire [STATE_W-1:0] rx_credits;
  wire rx_nak;
  wire [SEQ_W-1:0] rx_nak_seq;
  wire nak_request;
  wire episode;
  wire [SEQ_W-1:0] expected;
  wire [SEQ_W-1:0] last;
  wire rx_data;
  wire [SLOTS*`KMR_LMSG_W-1:0] rx_messages;
  wire [`KMR_LDAT_HDR_W+`KMR_BEAT_W-1:0] rx_dat_item;
  wire [SLOTS-1:0] rx_req_write;
  wire [SLOTS-1:0] rx_snp_write;
  wire [SLOTS-1:0] rx_rsp_write;
  wire [3*SLOTS-1:0] rx_rank;
  wire [2:0] rx_req_count;
  wire [2:0] rx_snp_count;
  wire [2:0] rx_rsp_count;
  wire [STATE_W-1:0] freed;

  kmr_link_rx #(
      .SEQ_W(SEQ_W)
  ) u_rx (
      .clk(clk),
      .rst(rst),
      .s_phy_ready(s_phy_ready),
      .s_phy_rx_valid(s_phy_rx_valid),
      .s_phy_rx_flit(s_phy_rx_flit),
      .s_enable(got_init & ~down),
      .s_active(~down),
      .s_starting(init),
      .m_init(rx_init),
      .m_init_ack(rx_init_ack),
      .m_other(rx_other),
      .m_valid(rx_valid),
      .m_ack(rx_ack),
      .m_credits(rx_credits),
      .m_nak(rx_nak),
      .m_nak_seq(rx_nak_seq),
      .m_nak_request(nak_request),
      .m_episode(episode),
      .m_expected(expected),
      .m_last(last),
      .m_data(rx_data),
      .m_messages(rx_messages),
      .m_dat_item(rx_dat_item),
      .m_req_write(rx_req_write),
      .m_snp_write(rx_snp_write),
      .m_rsp_write(rx_rsp_write),
      .m_rank(rx_rank),
      .m_req_count(rx_req_count),
      .m_snp_count(rx_snp_count),
      .m_rsp_count(rx_rsp_count),
      .m_evt_crc_error(evt_crc_error)
  );

  kmr_link_rxbuf #(
      .REQ_CREDITS(REQ_CREDITS),
      .SNP_CREDITS(SNP_CREDITS),
      .RSP_CREDITS(RSP_CREDITS),
      .DAT_CREDITS(DAT_CREDITS)
  ) u_rxbuf (
      .clk(clk),
      .rst(rst),
      .s_open(~down),
      .s_data(rx_data),
      .s_messages(rx_messages),
      .s_dat_item(rx_dat_item),
      .s_req_write(rx_req_write),
      .s_snp_write(rx_snp_write),
      .s_rsp_write(rx_rsp_write),
      .s_rank(rx_rank),
      .s_req_count(rx_req_count),
      .s_snp_count(rx_snp_count),
      .s_rsp_count(rx_rsp_count),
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
      .m_freed(freed)
  );

  // transmit
  kmr_link_tx #(
      .SEQ_W(SEQ_W)
  ) u_tx (
      .clk(clk),
      .rst(rst),
      .cfg_replay_timeout(cfg_replay_timeout),
      .s_init(init),
      .s_got_init(got_init),
      .s_up(up),
      .s_open(open),
      .s_down(down),
      .s_quiet(quiet),
      .s_phy_ready(phy_ready_reg),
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
      .s_rx_valid(rx_valid),
      .s_rx_ack(rx_ack),
      .s_rx_credits(rx_credits),
      .s_rx_nak(rx_nak),
      .s_rx_nak_seq(rx_nak_seq),
      .s_nak_request(nak_request),
      .s_nak_episode(episode),
      .s_expected(expected),
      .s_last(last),
      .s_freed(freed),
      .m_phy_tx_valid(m_phy_tx_valid),
      .m_phy_tx_flit(m_phy_tx_flit),
      .m_sent_init_ack(sent_init_ack),
      .m_retrain(retrain),
      .m_fail(fail),
      .m_evt_replay(evt_replay)
  );

endmodule
