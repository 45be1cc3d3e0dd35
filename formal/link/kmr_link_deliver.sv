`include "kmr_defs.vh"

module kmr_link_deliver #(
    parameter SEQ_W   = 3,
    parameter COUNT_W = 8
) (
    input clk,

    input source_valid,
    input sink_ready,
    input corrupt_forward,
    input drop_forward,
    input drop_backward,

    output delivered,
    output [`KMR_LMSG_W-1:0] delivered_msg,
    output [`KMR_LMSG_W-1:0] expected_msg,
    output [COUNT_W-1:0] delivered_count,
    output [COUNT_W-1:0] sent_count
);

  localparam MSG_W = `KMR_LMSG_W;
  localparam FLIT_W = `KMR_FLIT_W;
  localparam SLOTS = `KMR_CTRL_SLOTS;
  localparam STATE_W = `KMR_VCS * 8;
  localparam CREDITS = 8;
  localparam [STATE_W-1:0] START_CREDITS = {8'd4, 8'd8, 8'd8, 8'd8};

  reg [COUNT_W-1:0] sent_reg;
  reg [COUNT_W-1:0] delivered_reg;

  // reset for the first two cycles, from an initialized counter, so that the solver sees the
  // reset state as constants
  reg [1:0] reset_count = 2'd0;
  wire rst;

  assign rst = reset_count != 2'd2;

  always @(posedge clk) begin
    if (rst) begin
      reset_count <= reset_count + 2'd1;
    end
  end

  wire source_ready;
  wire tx_valid;
  wire [FLIT_W-1:0] tx_flit;
  wire req_valid;
  wire [MSG_W-1:0] req_msg;

  // One message, chosen freely by the solver, carries a mark in bit 0 and every other message
  // carries none, so delivering the mark as any but the chosen delivery shows a lost, repeated or
  // reordered message. Simulation adds the message number above the mark, which the proof leaves out
  // to keep the data path narrow.
  (* anyconst *) reg [COUNT_W-1:0] marked;
  wire [MSG_W-1:0] source_msg;

`ifdef FORMAL
  assign source_msg   = {{(MSG_W - 1) {1'b0}}, sent_reg == marked};
  assign expected_msg = {{(MSG_W - 1) {1'b0}}, delivered_reg == marked};
`else
  assign source_msg   = {{(MSG_W - COUNT_W - 1) {1'b0}}, sent_reg, sent_reg == marked};
  assign expected_msg = {{(MSG_W - COUNT_W - 1) {1'b0}}, delivered_reg, delivered_reg == marked};
`endif

  always @(posedge clk) begin
    if (rst) begin
      sent_reg <= {COUNT_W{1'b0}};
      delivered_reg <= {COUNT_W{1'b0}};
    end else begin
      if (source_valid && source_ready) begin
        sent_reg <= sent_reg + 1'b1;
      end
      if (delivered) begin
        delivered_reg <= delivered_reg + 1'b1;
      end
    end
  end

  assign delivered = req_valid & sink_ready;
  assign delivered_msg = req_msg;
  assign delivered_count = delivered_reg;
  assign sent_count = sent_reg;

  // reverse channel, the acknowledgement, credits and nak of the receiver two cycles late, lost
  // whenever drop_backward is set
  wire [SEQ_W-1:0] last;
  wire [STATE_W-1:0] freed;
  wire nak_request;
  reg back_valid_reg;
  reg back_nak_reg;
  reg [SEQ_W-1:0] back_ack_reg;
  reg [STATE_W-1:0] back_credits_reg;
  reg return_valid_reg;
  reg return_nak_reg;
  reg [SEQ_W-1:0] return_ack_reg;
  reg [STATE_W-1:0] return_credits_reg;

  always @(posedge clk) begin
    if (rst) begin
      back_valid_reg <= 1'b0;
      back_nak_reg <= 1'b0;
      return_valid_reg <= 1'b0;
      return_nak_reg <= 1'b0;
    end else begin
      back_valid_reg <= ~drop_backward;
      back_nak_reg <= nak_request & ~drop_backward;
      return_valid_reg <= back_valid_reg;
      return_nak_reg <= back_nak_reg;
    end
    back_ack_reg <= last;
    back_credits_reg <= freed;
    return_ack_reg <= back_ack_reg;
    return_credits_reg <= back_credits_reg;
  end

  // transmitter, up from reset
  kmr_link_tx #(
      .SEQ_W(SEQ_W)
  ) u_tx (
      .clk(clk),
      .rst(rst),
      .cfg_replay_timeout(16'd8),
      .s_init(1'b0),
      .s_got_init(1'b1),
      .s_up(1'b1),
      .s_open(1'b1),
      .s_down(1'b0),
      .s_quiet(1'b0),
      .s_phy_ready(1'b1),
      .s_req_valid(source_valid),
      .s_req_ready(source_ready),
      .s_req_msg(source_msg),
      .s_snp_valid(1'b0),
      .s_snp_ready(),
      .s_snp_msg({MSG_W{1'b0}}),
      .s_rsp_valid(1'b0),
      .s_rsp_ready(),
      .s_rsp_msg({MSG_W{1'b0}}),
      .s_dat_valid(1'b0),
      .s_dat_ready(),
      .s_dat_hdr({`KMR_LDAT_HDR_W{1'b0}}),
      .s_dat_beat({`KMR_BEAT_W{1'b0}}),
      .s_rx_valid(return_valid_reg),
      .s_rx_ack(return_ack_reg),
      .s_rx_credits(return_credits_reg),
      .s_rx_nak(return_nak_reg),
      .s_rx_nak_seq(return_ack_reg + 1'b1),
      .s_nak_request(1'b0),
      .s_nak_episode(1'b0),
      .s_expected({SEQ_W{1'b0}}),
      .s_last({SEQ_W{1'b1}}),
      .s_freed(START_CREDITS),
      .m_phy_tx_valid(tx_valid),
      .m_phy_tx_flit(tx_flit),
      .m_sent_init_ack(),
      .m_retrain(),
      .m_fail(),
      .m_evt_replay()
  );

  // forward channel, which drops a flit or damages it, flipping a bit of its crc field
  wire rx_data;
  wire [SLOTS*MSG_W-1:0] rx_messages;
  wire [`KMR_LDAT_HDR_W+`KMR_BEAT_W-1:0] rx_dat_item;
  wire [SLOTS-1:0] rx_req_write;
  wire [SLOTS-1:0] rx_snp_write;
  wire [SLOTS-1:0] rx_rsp_write;
  wire [3*SLOTS-1:0] rx_rank;
  wire [2:0] rx_req_count;
  wire [2:0] rx_snp_count;
  wire [2:0] rx_rsp_count;

  kmr_link_rx #(
      .SEQ_W(SEQ_W)
  ) u_rx (
      .clk(clk),
      .rst(rst),
      .s_phy_ready(1'b1),
      .s_phy_rx_valid(tx_valid & ~drop_forward),
      .s_phy_rx_flit(tx_flit ^ {{(FLIT_W - `KMR_FLIT_CRC_DATA_W - 1) {1'b0}}, corrupt_forward,
                                 {`KMR_FLIT_CRC_DATA_W{1'b0}}}),
      .s_enable(1'b1),
      .s_active(1'b1),
      .s_starting(1'b0),
      .m_init(),
      .m_init_ack(),
      .m_other(),
      .m_valid(),
      .m_ack(),
      .m_credits(),
      .m_nak(),
      .m_nak_request(nak_request),
      .m_episode(),
      .m_expected(),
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
      .m_evt_crc_error()
  );

  kmr_link_rxbuf #(
      .REQ_CREDITS(CREDITS),
      .SNP_CREDITS(CREDITS),
      .RSP_CREDITS(CREDITS),
      .DAT_CREDITS(4)
  ) u_rxbuf (
      .clk(clk),
      .rst(rst),
      .s_open(1'b1),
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
      .m_req_valid(req_valid),
      .m_req_ready(sink_ready),
      .m_req_msg(req_msg),
      .m_snp_valid(),
      .m_snp_ready(1'b1),
      .m_snp_msg(),
      .m_rsp_valid(),
      .m_rsp_ready(1'b1),
      .m_rsp_msg(),
      .m_dat_valid(),
      .m_dat_ready(1'b1),
      .m_dat_hdr(),
      .m_dat_beat(),
      .m_freed(freed)
  );

`ifdef FORMAL
`ifdef FLOW_FREE
`else
  // the source always offers and the sink always takes, which leaves the channel as the only choice
  always @* begin
    assume (source_valid);
    assume (sink_ready);
  end
`endif

  // every delivered message is the next one sent: none lost, repeated or reordered
  always @(posedge clk) begin
    if (!rst && delivered) begin
      assert (delivered_msg == expected_msg);
      assert (delivered_reg != sent_reg);
    end
  end

`ifdef REACH
  // Expected to fail: the first flit to carry the marked message is damaged and the message is
  // still delivered, so the proof covers a recovery and is not vacuous.
  reg carried_reg = 1'b0;
  reg damaged_reg = 1'b0;
  wire [`KMR_SLOT_W-1:0] slot0;
  wire [`KMR_SLOT_W-1:0] slot1;
  wire carries;

  assign slot0 = tx_flit[`KMR_SLOT_W-1:0];
  assign slot1 = tx_flit[2*`KMR_SLOT_W-1:`KMR_SLOT_W];
  assign carries = tx_valid && tx_flit[`KMR_FLIT_TYPE] ==
      `KMR_FLIT_CTRL
      && ((slot0[`KMR_SLOT_VALID] && slot0[0]) || (slot1[`KMR_SLOT_VALID] && slot1[0]));

  always @(posedge clk) begin
    if (carries) begin
      carried_reg <= 1'b1;
    end
    if (carries && !carried_reg && (corrupt_forward || drop_forward)) begin
      damaged_reg <= 1'b1;
    end
    if (!rst) begin
      assert (!(delivered && delivered_msg[0] && damaged_reg));
    end
  end
`endif
`endif

endmodule
