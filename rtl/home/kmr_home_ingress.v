`include "kmr_defs.vh"

module kmr_home_ingress (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [15:0] cfg_hold,
    input [`KMR_LINKS-1:0] link_up,
    input [`KMR_LINKS-1:0] link_down,
    input s_init_done,
    output m_home_open,

    // requests from the links and the loopback
    input s_ln_req_valid,
    output s_ln_req_ready,
    input [`KMR_LINK_W-1:0] s_ln_req_link,
    input [`KMR_LMSG_W-1:0] s_ln_req_msg,
    output m_insert_valid,
    input m_insert_ready,
    output [`KMR_LINE_W-1:0] m_insert_line,
    output [`KMR_LINK_W-1:0] m_insert_link,
    output [`KMR_LOP_W-1:0] m_insert_op,
    output [`KMR_TAG_W-1:0] m_insert_src_tag,

    // CompAck and SnpResp
    input s_ln_rsp_valid,
    output s_ln_rsp_ready,
    input [`KMR_LINK_W-1:0] s_ln_rsp_link,
    input [`KMR_LMSG_W-1:0] s_ln_rsp_msg,
    output m_rsp_valid,
    output [`KMR_ENTRY_W-1:0] m_rsp_index,
    output m_rsp_ack,
    output [`KMR_LINK_W-1:0] m_rsp_link,
    output m_rsp_keep,
    output m_rsp_hit,

    // bad request and bad answer
    output [1:0] m_err_protocol
);

  localparam INDEX_W = `KMR_ENTRY_W;
  localparam TAG_W = `KMR_TAG_W;
  localparam LINK_W = `KMR_LINK_W;
  localparam HOLD_W = 16 + 12;

  // opening after reset
  reg open_reg;
  reg [HOLD_W-1:0] hold_count_reg;
  reg hold_passed_reg;

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
      hold_count_reg <= {HOLD_W{1'b0}};
      hold_passed_reg <= 1'b0;
    end else begin
      hold_passed_reg <= hold_count_reg >= {cfg_hold, 12'd0};
      if (s_init_done & ~hold_passed_reg) begin
        hold_count_reg <= hold_count_reg + 1'b1;
      end
      if (s_init_done & ((&link_up) | (hold_passed_reg & (&(link_up | link_down))))) begin
        open_reg <= 1'b1;
      end
    end
  end

  assign m_home_open = open_reg;

  // Requests wait in two registers, so that ready is the spare register alone and does not depend
  // on the table or the link state of the cycle.
  reg request_valid_reg;
  reg [LINK_W-1:0] request_link_reg;
  reg [`KMR_LMSG_W-1:0] request_msg_reg;
  reg spare_valid_reg;
  reg [LINK_W-1:0] spare_link_reg;
  reg [`KMR_LMSG_W-1:0] spare_msg_reg;
  wire [`KMR_LOP_W-1:0] request_op = request_msg_reg[`KMR_LMSG_OP];
  wire request_good = (request_op == `KMR_LOP_RD_SHARED) | (request_op == `KMR_LOP_RD_UNIQUE)
      | (request_op == `KMR_LOP_WRITE_BACK) | (request_op == `KMR_LOP_EVICT);
  wire request_live = (request_link_reg == `KMR_LINK_LOCAL) | ~link_down[request_link_reg];
  wire request_done = request_valid_reg & (m_insert_ready | ~request_good | ~request_live);
  wire request_move = ~request_valid_reg | request_done;
  wire request_take = s_ln_req_valid & s_ln_req_ready;

  assign s_ln_req_ready = open_reg & ~spare_valid_reg & ~rst;

  always @(posedge clk) begin
    if (rst) begin
      request_valid_reg <= 1'b0;
      spare_valid_reg   <= 1'b0;
    end else if (request_move) begin
      request_valid_reg <= spare_valid_reg | request_take;
      spare_valid_reg   <= 1'b0;
    end else begin
      spare_valid_reg <= spare_valid_reg | request_take;
    end
    if (request_move) begin
      request_link_reg <= spare_valid_reg ? spare_link_reg : s_ln_req_link;
      request_msg_reg  <= spare_valid_reg ? spare_msg_reg : s_ln_req_msg;
    end
    if (~spare_valid_reg) begin
      spare_link_reg <= s_ln_req_link;
      spare_msg_reg  <= s_ln_req_msg;
    end
  end

  assign m_insert_valid = request_valid_reg & request_good & request_live;
  assign m_insert_line = request_msg_reg[`KMR_LMSG_LINE];
  assign m_insert_link = request_link_reg;
  assign m_insert_op = request_op;
  assign m_insert_src_tag = request_msg_reg[`KMR_LMSG_SRC_TAG];

  // answer input register
  reg rsp_valid_reg;
  reg [LINK_W-1:0] rsp_link_reg;
  reg [`KMR_LMSG_W-1:0] rsp_msg_reg;
  wire [`KMR_LOP_W-1:0] rsp_op = rsp_msg_reg[`KMR_LMSG_OP];
  wire [TAG_W-1:0] rsp_tag = rsp_msg_reg[`KMR_LMSG_TAG];
  wire rsp_ack = rsp_op == `KMR_LOP_COMP_ACK;
  wire rsp_live = (rsp_link_reg == `KMR_LINK_LOCAL) | ~link_down[rsp_link_reg];
  wire rsp_good = (rsp_ack | (rsp_op == `KMR_LOP_SNP_RESP))
      & (rsp_tag[TAG_W-1:INDEX_W] == slice_id);

  assign s_ln_rsp_ready = ~rst;

  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg <= 1'b0;
    end else begin
      rsp_valid_reg <= s_ln_rsp_valid;
    end
    rsp_link_reg <= s_ln_rsp_link;
    rsp_msg_reg  <= s_ln_rsp_msg;
  end

  assign m_rsp_valid = rsp_valid_reg & rsp_good & rsp_live;
  assign m_rsp_index = rsp_tag[INDEX_W-1:0];
  assign m_rsp_ack = rsp_ack;
  assign m_rsp_link = rsp_link_reg;
  assign m_rsp_keep = rsp_msg_reg[`KMR_LMSG_STATE] == `KMR_LST_S;
  assign m_rsp_hit = rsp_msg_reg[`KMR_LMSG_HIT];

  // messages that no home tracker takes
  assign m_err_protocol = {
    rsp_valid_reg & ~rsp_good & rsp_live, request_valid_reg & ~request_good & request_live
  };

  wire unused = ^{request_msg_reg[`KMR_LMSG_TAG], request_msg_reg[63:60], rsp_msg_reg[`KMR_LMSG_ERR],
                  rsp_msg_reg[`KMR_LMSG_SRC_TAG], rsp_msg_reg[`KMR_LMSG_LINE]};

endmodule
