`include "kmr_defs.vh"

module kmr_slice_streams (
    input clk,
    input rst,

    // link switch side, the slice's own ports
    output [`KMR_LINKS-1:0] m_ln_req_valid,
    input [`KMR_LINKS-1:0] m_ln_req_ready,
    output [`KMR_LINKS*`KMR_LMSG_W-1:0] m_ln_req_msg,
    output m_ln_snp_valid,
    input m_ln_snp_ready,
    output [`KMR_LINK_W-1:0] m_ln_snp_link,
    output [`KMR_LMSG_W-1:0] m_ln_snp_msg,
    output m_ln_rsp_valid,
    input m_ln_rsp_ready,
    output [`KMR_LINK_W-1:0] m_ln_rsp_link,
    output [`KMR_LMSG_W-1:0] m_ln_rsp_msg,
    output m_ln_dat_valid,
    input m_ln_dat_ready,
    output [`KMR_LINK_W-1:0] m_ln_dat_link,
    output [`KMR_LDAT_HDR_W-1:0] m_ln_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_ln_dat_beat,
    input s_ln_req_valid,
    output s_ln_req_ready,
    input [`KMR_LINK_W-1:0] s_ln_req_link,
    input [`KMR_LMSG_W-1:0] s_ln_req_msg,
    input s_ln_snp_valid,
    output s_ln_snp_ready,
    input [`KMR_LINK_W-1:0] s_ln_snp_link,
    input [`KMR_LMSG_W-1:0] s_ln_snp_msg,
    input s_ln_rsp_valid,
    output s_ln_rsp_ready,
    input [`KMR_LINK_W-1:0] s_ln_rsp_link,
    input [`KMR_LMSG_W-1:0] s_ln_rsp_msg,
    input s_ln_dat_valid,
    output s_ln_dat_ready,
    input [`KMR_LINK_W-1:0] s_ln_dat_link,
    input [`KMR_LDAT_HDR_W-1:0] s_ln_dat_hdr,
    input [`KMR_BEAT_W-1:0] s_ln_dat_beat,

    // streams of the units toward the links, requests by link with the loopback last
    input [`KMR_LINKS:0] s_remote_req_valid,
    output [`KMR_LINKS:0] s_remote_req_ready,
    input [(`KMR_LINKS+1)*`KMR_LMSG_W-1:0] s_remote_req_msg,
    input s_home_snp_valid,
    output s_home_snp_ready,
    input [`KMR_LINK_W-1:0] s_home_snp_link,
    input [`KMR_LMSG_W-1:0] s_home_snp_msg,
    input s_home_rsp_valid,
    output s_home_rsp_ready,
    input [`KMR_LINK_W-1:0] s_home_rsp_link,
    input [`KMR_LMSG_W-1:0] s_home_rsp_msg,
    input s_engine_rsp_valid,
    output s_engine_rsp_ready,
    input [`KMR_LINK_W-1:0] s_engine_rsp_link,
    input [`KMR_LMSG_W-1:0] s_engine_rsp_msg,
    input s_remote_rsp_valid,
    output s_remote_rsp_ready,
    input [`KMR_LINK_W-1:0] s_remote_rsp_link,
    input [`KMR_LMSG_W-1:0] s_remote_rsp_msg,
    input s_home_dat_valid,
    output s_home_dat_ready,
    input [`KMR_LINK_W-1:0] s_home_dat_link,
    input [`KMR_LDAT_HDR_W-1:0] s_home_dat_hdr,
    input [`KMR_BEAT_W-1:0] s_home_dat_beat,
    input s_engine_dat_valid,
    output s_engine_dat_ready,
    input [`KMR_LINK_W-1:0] s_engine_dat_link,
    input [`KMR_LDAT_HDR_W-1:0] s_engine_dat_hdr,
    input [`KMR_BEAT_W-1:0] s_engine_dat_beat,
    input s_remote_dat_valid,
    output s_remote_dat_ready,
    input [`KMR_LINK_W-1:0] s_remote_dat_link,
    input [`KMR_LDAT_HDR_W-1:0] s_remote_dat_hdr,
    input [`KMR_BEAT_W-1:0] s_remote_dat_beat,

    // streams from the links and the loopback to the units
    output m_home_req_valid,
    input m_home_req_ready,
    output [`KMR_LINK_W-1:0] m_home_req_link,
    output [`KMR_LMSG_W-1:0] m_home_req_msg,
    output m_engine_snp_valid,
    input m_engine_snp_ready,
    output [`KMR_LINK_W-1:0] m_engine_snp_link,
    output [`KMR_LMSG_W-1:0] m_engine_snp_msg,
    output m_home_rsp_valid,
    input m_home_rsp_ready,
    output [`KMR_LINK_W-1:0] m_home_rsp_link,
    output [`KMR_LMSG_W-1:0] m_home_rsp_msg,
    output m_remote_rsp_valid,
    input m_remote_rsp_ready,
    output [`KMR_LINK_W-1:0] m_remote_rsp_link,
    output [`KMR_LMSG_W-1:0] m_remote_rsp_msg,
    output m_home_dat_valid,
    input m_home_dat_ready,
    output [`KMR_LINK_W-1:0] m_home_dat_link,
    output [`KMR_LDAT_HDR_W-1:0] m_home_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_home_dat_beat,
    output m_remote_dat_valid,
    input m_remote_dat_ready,
    output [`KMR_LINK_W-1:0] m_remote_dat_link,
    output [`KMR_LDAT_HDR_W-1:0] m_remote_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_remote_dat_beat
);

  localparam MSG_W = `KMR_LMSG_W;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam DAT_W = BEAT_W + HDR_W;
  localparam LINKS = `KMR_LINKS;
  // opcode position in a message and in a dat transfer, whose header sits at the bottom
  localparam MSG_OP_LSB = 56;
  localparam DAT_OP_LSB = 16;

  // requests, remote side to the links or to the home tracker, each link and the loopback with
  // its own buffer so that a link without credit holds no other
  wire loop_req_valid;
  wire loop_req_ready;
  wire [MSG_W-1:0] loop_req_msg;

  genvar req_link;
  generate
    for (req_link = 0; req_link < LINKS; req_link = req_link + 1) begin : g_req_out
      kmr_skid #(
          .WIDTH(MSG_W),
          .REGISTERED(1)
      ) u_req_out (
          .clk(clk),
          .rst(rst),
          .s_valid(s_remote_req_valid[req_link]),
          .s_ready(s_remote_req_ready[req_link]),
          .s_data(s_remote_req_msg[req_link*MSG_W+:MSG_W]),
          .m_valid(m_ln_req_valid[req_link]),
          .m_ready(m_ln_req_ready[req_link]),
          .m_data(m_ln_req_msg[req_link*MSG_W+:MSG_W])
      );
    end
  endgenerate

  kmr_skid #(
      .WIDTH(MSG_W),
      .REGISTERED(1)
  ) u_req_loop (
      .clk(clk),
      .rst(rst),
      .s_valid(s_remote_req_valid[LINKS]),
      .s_ready(s_remote_req_ready[LINKS]),
      .s_data(s_remote_req_msg[LINKS*MSG_W+:MSG_W]),
      .m_valid(loop_req_valid),
      .m_ready(loop_req_ready),
      .m_data(loop_req_msg)
  );

  kmr_slice_in #(
      .WIDTH(MSG_W),
      .DESTS(1)
  ) u_req_in (
      .clk(clk),
      .rst(rst),
      .s_link_valid(s_ln_req_valid),
      .s_link_ready(s_ln_req_ready),
      .s_link_link(s_ln_req_link),
      .s_link_data(s_ln_req_msg),
      .s_loop_valid(loop_req_valid),
      .s_loop_ready(loop_req_ready),
      .s_loop_data(loop_req_msg),
      .m_valid(m_home_req_valid),
      .m_ready(m_home_req_ready),
      .m_link(m_home_req_link),
      .m_data(m_home_req_msg)
  );

  // snoops, home tracker to the links or to its own engine
  wire loop_snp_valid;
  wire loop_snp_ready;
  wire [MSG_W-1:0] loop_snp_msg;

  kmr_slice_out #(
      .N(1),
      .WIDTH(MSG_W),
      .PAIRS(0)
  ) u_snp_out (
      .clk(clk),
      .rst(rst),
      .s_valid(s_home_snp_valid),
      .s_ready(s_home_snp_ready),
      .s_link(s_home_snp_link),
      .s_data(s_home_snp_msg),
      .m_link_valid(m_ln_snp_valid),
      .m_link_ready(m_ln_snp_ready),
      .m_link_link(m_ln_snp_link),
      .m_link_data(m_ln_snp_msg),
      .m_loop_valid(loop_snp_valid),
      .m_loop_ready(loop_snp_ready),
      .m_loop_data(loop_snp_msg)
  );

  kmr_slice_in #(
      .WIDTH(MSG_W),
      .DESTS(1)
  ) u_snp_in (
      .clk(clk),
      .rst(rst),
      .s_link_valid(s_ln_snp_valid),
      .s_link_ready(s_ln_snp_ready),
      .s_link_link(s_ln_snp_link),
      .s_link_data(s_ln_snp_msg),
      .s_loop_valid(loop_snp_valid),
      .s_loop_ready(loop_snp_ready),
      .s_loop_data(loop_snp_msg),
      .m_valid(m_engine_snp_valid),
      .m_ready(m_engine_snp_ready),
      .m_link(m_engine_snp_link),
      .m_data(m_engine_snp_msg)
  );

  // responses: CompAck, SnpResp and WbGo; WbGo goes to the remote side, the rest to the home
  wire loop_rsp_valid;
  wire loop_rsp_ready;
  wire [MSG_W-1:0] loop_rsp_msg;

  kmr_slice_out #(
      .N(3),
      .WIDTH(MSG_W),
      .PAIRS(0)
  ) u_rsp_out (
      .clk(clk),
      .rst(rst),
      .s_valid({s_home_rsp_valid, s_engine_rsp_valid, s_remote_rsp_valid}),
      .s_ready({s_home_rsp_ready, s_engine_rsp_ready, s_remote_rsp_ready}),
      .s_link({s_home_rsp_link, s_engine_rsp_link, s_remote_rsp_link}),
      .s_data({s_home_rsp_msg, s_engine_rsp_msg, s_remote_rsp_msg}),
      .m_link_valid(m_ln_rsp_valid),
      .m_link_ready(m_ln_rsp_ready),
      .m_link_link(m_ln_rsp_link),
      .m_link_data(m_ln_rsp_msg),
      .m_loop_valid(loop_rsp_valid),
      .m_loop_ready(loop_rsp_ready),
      .m_loop_data(loop_rsp_msg)
  );

  kmr_slice_in #(
      .WIDTH(MSG_W),
      .DESTS(2),
      .OP_LSB(MSG_OP_LSB),
      .FIRST_OP(`KMR_LOP_WB_GO)
  ) u_rsp_in (
      .clk(clk),
      .rst(rst),
      .s_link_valid(s_ln_rsp_valid),
      .s_link_ready(s_ln_rsp_ready),
      .s_link_link(s_ln_rsp_link),
      .s_link_data(s_ln_rsp_msg),
      .s_loop_valid(loop_rsp_valid),
      .s_loop_ready(loop_rsp_ready),
      .s_loop_data(loop_rsp_msg),
      .m_valid({m_home_rsp_valid, m_remote_rsp_valid}),
      .m_ready({m_home_rsp_ready, m_remote_rsp_ready}),
      .m_link({m_home_rsp_link, m_remote_rsp_link}),
      .m_data({m_home_rsp_msg, m_remote_rsp_msg})
  );

  // data beats: Data goes to the remote side, SnpRespData and WbData to the home
  wire loop_dat_valid;
  wire loop_dat_ready;
  wire [DAT_W-1:0] loop_dat_data;

  kmr_slice_out #(
      .N(3),
      .WIDTH(DAT_W),
      .PAIRS(1)
  ) u_dat_out (
      .clk(clk),
      .rst(rst),
      .s_valid({s_home_dat_valid, s_engine_dat_valid, s_remote_dat_valid}),
      .s_ready({s_home_dat_ready, s_engine_dat_ready, s_remote_dat_ready}),
      .s_link({s_home_dat_link, s_engine_dat_link, s_remote_dat_link}),
      .s_data({
        s_home_dat_beat,
        s_home_dat_hdr,
        s_engine_dat_beat,
        s_engine_dat_hdr,
        s_remote_dat_beat,
        s_remote_dat_hdr
      }),
      .m_link_valid(m_ln_dat_valid),
      .m_link_ready(m_ln_dat_ready),
      .m_link_link(m_ln_dat_link),
      .m_link_data({m_ln_dat_beat, m_ln_dat_hdr}),
      .m_loop_valid(loop_dat_valid),
      .m_loop_ready(loop_dat_ready),
      .m_loop_data(loop_dat_data)
  );

  kmr_slice_in #(
      .WIDTH(DAT_W),
      .DESTS(2),
      .OP_LSB(DAT_OP_LSB),
      .FIRST_OP(`KMR_LOP_DATA)
  ) u_dat_in (
      .clk(clk),
      .rst(rst),
      .s_link_valid(s_ln_dat_valid),
      .s_link_ready(s_ln_dat_ready),
      .s_link_link(s_ln_dat_link),
      .s_link_data({s_ln_dat_beat, s_ln_dat_hdr}),
      .s_loop_valid(loop_dat_valid),
      .s_loop_ready(loop_dat_ready),
      .s_loop_data(loop_dat_data),
      .m_valid({m_home_dat_valid, m_remote_dat_valid}),
      .m_ready({m_home_dat_ready, m_remote_dat_ready}),
      .m_link({m_home_dat_link, m_remote_dat_link}),
      .m_data({m_home_dat_beat, m_home_dat_hdr, m_remote_dat_beat, m_remote_dat_hdr})
  );

endmodule
