`include "kmr_defs.vh"

module kmr_link_rxbuf #(
    parameter REQ_CREDITS = `KMR_LINK_REQ_CREDITS,
    parameter SNP_CREDITS = `KMR_LINK_SNP_CREDITS,
    parameter RSP_CREDITS = `KMR_LINK_RSP_CREDITS,
    parameter DAT_CREDITS = `KMR_LINK_DAT_CREDITS
) (
    input clk,
    input rst,

    input s_open,

    input s_data,
    input [`KMR_CTRL_SLOTS*`KMR_LMSG_W-1:0] s_messages,
    input [`KMR_LDAT_HDR_W+`KMR_BEAT_W-1:0] s_dat_item,
    input [`KMR_CTRL_SLOTS-1:0] s_req_write,
    input [`KMR_CTRL_SLOTS-1:0] s_snp_write,
    input [`KMR_CTRL_SLOTS-1:0] s_rsp_write,
    input [3*`KMR_CTRL_SLOTS-1:0] s_rank,
    input [2:0] s_req_count,
    input [2:0] s_snp_count,
    input [2:0] s_rsp_count,

    output m_req_valid,
    input m_req_ready,
    output [`KMR_LMSG_W-1:0] m_req_msg,
    output m_snp_valid,
    input m_snp_ready,
    output [`KMR_LMSG_W-1:0] m_snp_msg,
    output m_rsp_valid,
    input m_rsp_ready,
    output [`KMR_LMSG_W-1:0] m_rsp_msg,
    output m_dat_valid,
    input m_dat_ready,
    output [`KMR_LDAT_HDR_W-1:0] m_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_dat_beat,

    output [`KMR_VCS*8-1:0] m_freed
);

  localparam MSG_W = `KMR_LMSG_W;
  localparam SLOTS = `KMR_CTRL_SLOTS;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam DAT_W = `KMR_LDAT_HDR_W + `KMR_BEAT_W;
  localparam CREDIT_W = 8;

  wire req_valid;
  wire snp_valid;
  wire rsp_valid;
  wire dat_valid;
  wire [DAT_W-1:0] dat_item;

  // a down link delivers nothing, and neither does one in reset
  assign m_req_valid = ~rst & s_open & req_valid;
  assign m_snp_valid = ~rst & s_open & snp_valid;
  assign m_rsp_valid = ~rst & s_open & rsp_valid;
  assign m_dat_valid = ~rst & s_open & dat_valid;
  assign m_dat_hdr   = dat_item[HDR_W-1:0];
  assign m_dat_beat  = dat_item[DAT_W-1:HDR_W];

  kmr_link_rxq #(
      .WIDTH(MSG_W),
      .DEPTH(REQ_CREDITS),
      .SLOTS(SLOTS)
  ) u_req (
      .clk(clk),
      .rst(rst),
      .s_write(s_req_write),
      .s_rank(s_rank),
      .s_count(s_req_count),
      .s_data(s_messages),
      .m_valid(req_valid),
      .m_ready(s_open & m_req_ready),
      .m_data(m_req_msg)
  );

  kmr_link_rxq #(
      .WIDTH(MSG_W),
      .DEPTH(SNP_CREDITS),
      .SLOTS(SLOTS)
  ) u_snp (
      .clk(clk),
      .rst(rst),
      .s_write(s_snp_write),
      .s_rank(s_rank),
      .s_count(s_snp_count),
      .s_data(s_messages),
      .m_valid(snp_valid),
      .m_ready(s_open & m_snp_ready),
      .m_data(m_snp_msg)
  );

  kmr_link_rxq #(
      .WIDTH(MSG_W),
      .DEPTH(RSP_CREDITS),
      .SLOTS(SLOTS)
  ) u_rsp (
      .clk(clk),
      .rst(rst),
      .s_write(s_rsp_write),
      .s_rank(s_rank),
      .s_count(s_rsp_count),
      .s_data(s_messages),
      .m_valid(rsp_valid),
      .m_ready(s_open & m_rsp_ready),
      .m_data(m_rsp_msg)
  );

  kmr_link_datq #(
      .WIDTH(DAT_W),
      .DEPTH(DAT_CREDITS)
  ) u_dat (
      .clk(clk),
      .rst(rst),
      .s_valid(s_data),
      .s_data(s_dat_item),
      .m_valid(dat_valid),
      .m_ready(s_open & m_dat_ready),
      .m_data(dat_item)
  );

  // freed buffer counts, starting at the buffer size
  reg [CREDIT_W-1:0] freed_req_reg;
  reg [CREDIT_W-1:0] freed_snp_reg;
  reg [CREDIT_W-1:0] freed_rsp_reg;
  reg [CREDIT_W-1:0] freed_dat_reg;

  localparam [31:0] REQ_SIZE = REQ_CREDITS;
  localparam [31:0] SNP_SIZE = SNP_CREDITS;
  localparam [31:0] RSP_SIZE = RSP_CREDITS;
  localparam [31:0] DAT_SIZE = DAT_CREDITS;
  localparam [CREDIT_W-1:0] REQ_START = REQ_SIZE[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] SNP_START = SNP_SIZE[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] RSP_START = RSP_SIZE[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] DAT_START = DAT_SIZE[CREDIT_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      freed_req_reg <= REQ_START;
      freed_snp_reg <= SNP_START;
      freed_rsp_reg <= RSP_START;
      freed_dat_reg <= DAT_START;
    end else begin
      freed_req_reg <= freed_req_reg + {{(CREDIT_W - 1) {1'b0}}, m_req_valid & m_req_ready};
      freed_snp_reg <= freed_snp_reg + {{(CREDIT_W - 1) {1'b0}}, m_snp_valid & m_snp_ready};
      freed_rsp_reg <= freed_rsp_reg + {{(CREDIT_W - 1) {1'b0}}, m_rsp_valid & m_rsp_ready};
      freed_dat_reg <= freed_dat_reg + {{(CREDIT_W - 1) {1'b0}}, m_dat_valid & m_dat_ready};
    end
  end

  assign m_freed[`KMR_VC_REQ*CREDIT_W+:CREDIT_W] = freed_req_reg;
  assign m_freed[`KMR_VC_SNP*CREDIT_W+:CREDIT_W] = freed_snp_reg;
  assign m_freed[`KMR_VC_RSP*CREDIT_W+:CREDIT_W] = freed_rsp_reg;
  assign m_freed[`KMR_VC_DAT*CREDIT_W+:CREDIT_W] = freed_dat_reg;

endmodule
