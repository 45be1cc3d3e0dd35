`include "kmr_defs.vh"

module kmr_top_links (
    input clk,
    input rst,
    input sweep_done,
    input [15:0] cfg_replay_timeout,
    input [15:0] cfg_retrain_timeout,

    // containment and state of the link layers
    input  [`KMR_LINKS-1:0] s_contain,
    output [`KMR_LINKS-1:0] m_layer_up,
    output [`KMR_LINKS-1:0] m_layer_down,
    output [`KMR_LINKS-1:0] m_slice_link_down,

    // slices, slice s at [s*W +: W], and the requests of slice s for link k at
    // [(s*LINKS + k)*W +: W]
    input [`KMR_SLICES*`KMR_LINKS-1:0] s2l_req_valid,
    output [`KMR_SLICES*`KMR_LINKS-1:0] s2l_req_ready,
    input [`KMR_SLICES*`KMR_LINKS*`KMR_LMSG_W-1:0] s2l_req_msg,
    input [`KMR_SLICES-1:0] s2l_snp_valid,
    output [`KMR_SLICES-1:0] s2l_snp_ready,
    input [`KMR_SLICES*`KMR_LINK_W-1:0] s2l_snp_link,
    input [`KMR_SLICES*`KMR_LMSG_W-1:0] s2l_snp_msg,
    input [`KMR_SLICES-1:0] s2l_rsp_valid,
    output [`KMR_SLICES-1:0] s2l_rsp_ready,
    input [`KMR_SLICES*`KMR_LINK_W-1:0] s2l_rsp_link,
    input [`KMR_SLICES*`KMR_LMSG_W-1:0] s2l_rsp_msg,
    input [`KMR_SLICES-1:0] s2l_dat_valid,
    output [`KMR_SLICES-1:0] s2l_dat_ready,
    input [`KMR_SLICES*`KMR_LINK_W-1:0] s2l_dat_link,
    input [`KMR_SLICES*`KMR_LDAT_HDR_W-1:0] s2l_dat_hdr,
    input [`KMR_SLICES*`KMR_BEAT_W-1:0] s2l_dat_beat,
    output [`KMR_SLICES-1:0] l2s_req_valid,
    input [`KMR_SLICES-1:0] l2s_req_ready,
    output [`KMR_SLICES*`KMR_LINK_W-1:0] l2s_req_link,
    output [`KMR_SLICES*`KMR_LMSG_W-1:0] l2s_req_msg,
    output [`KMR_SLICES-1:0] l2s_snp_valid,
    input [`KMR_SLICES-1:0] l2s_snp_ready,
    output [`KMR_SLICES*`KMR_LINK_W-1:0] l2s_snp_link,
    output [`KMR_SLICES*`KMR_LMSG_W-1:0] l2s_snp_msg,
    output [`KMR_SLICES-1:0] l2s_rsp_valid,
    input [`KMR_SLICES-1:0] l2s_rsp_ready,
    output [`KMR_SLICES*`KMR_LINK_W-1:0] l2s_rsp_link,
    output [`KMR_SLICES*`KMR_LMSG_W-1:0] l2s_rsp_msg,
    output [`KMR_SLICES-1:0] l2s_dat_valid,
    input [`KMR_SLICES-1:0] l2s_dat_ready,
    output [`KMR_SLICES*`KMR_LINK_W-1:0] l2s_dat_link,
    output [`KMR_SLICES*`KMR_LDAT_HDR_W-1:0] l2s_dat_hdr,
    output [`KMR_SLICES*`KMR_BEAT_W-1:0] l2s_dat_beat,

    // PHYs, link k at [k*W +: W]
    output [`KMR_LINKS-1:0] m_phy_tx_valid,
    output [`KMR_LINKS*`KMR_FLIT_W-1:0] m_phy_tx_flit,
    input [`KMR_LINKS-1:0] s_phy_rx_valid,
    input [`KMR_LINKS*`KMR_FLIT_W-1:0] s_phy_rx_flit,
    input [`KMR_LINKS-1:0] s_phy_ready,
    output [`KMR_LINKS-1:0] m_phy_retrain_req,
    input [`KMR_LINKS-1:0] s_phy_retrain_done,
    input [`KMR_LINKS-1:0] s_phy_retrain_ok,

    // events, poisoned beats as the slices take them
    output [`KMR_LINKS-1:0] m_evt_crc_error,
    output [`KMR_LINKS-1:0] m_evt_replay,
    output [`KMR_LINKS-1:0] m_evt_retrain
);

  localparam LINKS = `KMR_LINKS;
  localparam MSG_W = `KMR_LMSG_W;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam FLIT_W = `KMR_FLIT_W;

  // link side of the switch, link k at [k*W +: W]
  wire [LINKS-1:0] tx_req_valid;
  wire [LINKS-1:0] tx_req_ready;
  wire [LINKS*MSG_W-1:0] tx_req_msg;
  wire [LINKS-1:0] tx_snp_valid;
  wire [LINKS-1:0] tx_snp_ready;
  wire [LINKS*MSG_W-1:0] tx_snp_msg;
  wire [LINKS-1:0] tx_rsp_valid;
  wire [LINKS-1:0] tx_rsp_ready;
  wire [LINKS*MSG_W-1:0] tx_rsp_msg;
  wire [LINKS-1:0] tx_dat_valid;
  wire [LINKS-1:0] tx_dat_ready;
  wire [LINKS*HDR_W-1:0] tx_dat_hdr;
  wire [LINKS*BEAT_W-1:0] tx_dat_beat;
  wire [LINKS-1:0] rx_req_valid;
  wire [LINKS-1:0] rx_req_ready;
  wire [LINKS*MSG_W-1:0] rx_req_msg;
  wire [LINKS-1:0] rx_snp_valid;
  wire [LINKS-1:0] rx_snp_ready;
  wire [LINKS*MSG_W-1:0] rx_snp_msg;
  wire [LINKS-1:0] rx_rsp_valid;
  wire [LINKS-1:0] rx_rsp_ready;
  wire [LINKS*MSG_W-1:0] rx_rsp_msg;
  wire [LINKS-1:0] rx_dat_valid;
  wire [LINKS-1:0] rx_dat_ready;
  wire [LINKS*HDR_W-1:0] rx_dat_hdr;
  wire [LINKS*BEAT_W-1:0] rx_dat_beat;
  wire [LINKS-1:0] switch_rx_req_valid;
  wire [LINKS-1:0] switch_rx_req_ready;
  wire [LINKS-1:0] switch_rx_snp_valid;
  wire [LINKS-1:0] switch_rx_snp_ready;
  wire [LINKS-1:0] switch_rx_rsp_valid;
  wire [LINKS-1:0] switch_rx_rsp_ready;
  wire [LINKS-1:0] switch_rx_dat_valid;
  wire [LINKS-1:0] switch_rx_dat_ready;

  // no message is taken from a link until the sweep has ended
  assign switch_rx_req_valid = rx_req_valid & {LINKS{sweep_done}};
  assign switch_rx_snp_valid = rx_snp_valid & {LINKS{sweep_done}};
  assign switch_rx_rsp_valid = rx_rsp_valid & {LINKS{sweep_done}};
  assign switch_rx_dat_valid = rx_dat_valid & {LINKS{sweep_done}};
  assign rx_req_ready = switch_rx_req_ready & {LINKS{sweep_done}};
  assign rx_snp_ready = switch_rx_snp_ready & {LINKS{sweep_done}};
  assign rx_rsp_ready = switch_rx_rsp_ready & {LINKS{sweep_done}};
  assign rx_dat_ready = switch_rx_dat_ready & {LINKS{sweep_done}};

  kmr_link_switch u_switch (
      .clk(clk),
      .rst(rst),
      .link_down(m_layer_down),
      .l2s_link_down(m_slice_link_down),
      .s2l_req_valid(s2l_req_valid),
      .s2l_req_ready(s2l_req_ready),
      .s2l_req_msg(s2l_req_msg),
      .s2l_snp_valid(s2l_snp_valid),
      .s2l_snp_ready(s2l_snp_ready),
      .s2l_snp_link(s2l_snp_link),
      .s2l_snp_msg(s2l_snp_msg),
      .s2l_rsp_valid(s2l_rsp_valid),
      .s2l_rsp_ready(s2l_rsp_ready),
      .s2l_rsp_link(s2l_rsp_link),
      .s2l_rsp_msg(s2l_rsp_msg),
      .s2l_dat_valid(s2l_dat_valid),
      .s2l_dat_ready(s2l_dat_ready),
      .s2l_dat_link(s2l_dat_link),
      .s2l_dat_hdr(s2l_dat_hdr),
      .s2l_dat_beat(s2l_dat_beat),
      .l2s_req_valid(l2s_req_valid),
      .l2s_req_ready(l2s_req_ready),
      .l2s_req_link(l2s_req_link),
      .l2s_req_msg(l2s_req_msg),
      .l2s_snp_valid(l2s_snp_valid),
      .l2s_snp_ready(l2s_snp_ready),
      .l2s_snp_link(l2s_snp_link),
      .l2s_snp_msg(l2s_snp_msg),
      .l2s_rsp_valid(l2s_rsp_valid),
      .l2s_rsp_ready(l2s_rsp_ready),
      .l2s_rsp_link(l2s_rsp_link),
      .l2s_rsp_msg(l2s_rsp_msg),
      .l2s_dat_valid(l2s_dat_valid),
      .l2s_dat_ready(l2s_dat_ready),
      .l2s_dat_link(l2s_dat_link),
      .l2s_dat_hdr(l2s_dat_hdr),
      .l2s_dat_beat(l2s_dat_beat),
      .m_link_req_valid(tx_req_valid),
      .m_link_req_ready(tx_req_ready),
      .m_link_req_msg(tx_req_msg),
      .m_link_snp_valid(tx_snp_valid),
      .m_link_snp_ready(tx_snp_ready),
      .m_link_snp_msg(tx_snp_msg),
      .m_link_rsp_valid(tx_rsp_valid),
      .m_link_rsp_ready(tx_rsp_ready),
      .m_link_rsp_msg(tx_rsp_msg),
      .m_link_dat_valid(tx_dat_valid),
      .m_link_dat_ready(tx_dat_ready),
      .m_link_dat_hdr(tx_dat_hdr),
      .m_link_dat_beat(tx_dat_beat),
      .s_link_req_valid(switch_rx_req_valid),
      .s_link_req_ready(switch_rx_req_ready),
      .s_link_req_msg(rx_req_msg),
      .s_link_snp_valid(switch_rx_snp_valid),
      .s_link_snp_ready(switch_rx_snp_ready),
      .s_link_snp_msg(rx_snp_msg),
      .s_link_rsp_valid(switch_rx_rsp_valid),
      .s_link_rsp_ready(switch_rx_rsp_ready),
      .s_link_rsp_msg(rx_rsp_msg),
      .s_link_dat_valid(switch_rx_dat_valid),
      .s_link_dat_ready(switch_rx_dat_ready),
      .s_link_dat_hdr(rx_dat_hdr),
      .s_link_dat_beat(rx_dat_beat)
  );

  genvar link;

  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link
      kmr_link u_link (
          .clk(clk),
          .rst(rst),
          .cfg_replay_timeout(cfg_replay_timeout),
          .cfg_retrain_timeout(cfg_retrain_timeout),
          .s_contain(s_contain[link]),
          .link_up(m_layer_up[link]),
          .link_down(m_layer_down[link]),
          .evt_crc_error(m_evt_crc_error[link]),
          .evt_replay(m_evt_replay[link]),
          .evt_retrain(m_evt_retrain[link]),
          .s_req_valid(tx_req_valid[link]),
          .s_req_ready(tx_req_ready[link]),
          .s_req_msg(tx_req_msg[link*MSG_W+:MSG_W]),
          .s_snp_valid(tx_snp_valid[link]),
          .s_snp_ready(tx_snp_ready[link]),
          .s_snp_msg(tx_snp_msg[link*MSG_W+:MSG_W]),
          .s_rsp_valid(tx_rsp_valid[link]),
          .s_rsp_ready(tx_rsp_ready[link]),
          .s_rsp_msg(tx_rsp_msg[link*MSG_W+:MSG_W]),
          .s_dat_valid(tx_dat_valid[link]),
          .s_dat_ready(tx_dat_ready[link]),
          .s_dat_hdr(tx_dat_hdr[link*HDR_W+:HDR_W]),
          .s_dat_beat(tx_dat_beat[link*BEAT_W+:BEAT_W]),
          .m_req_valid(rx_req_valid[link]),
          .m_req_ready(rx_req_ready[link]),
          .m_req_msg(rx_req_msg[link*MSG_W+:MSG_W]),
          .m_snp_valid(rx_snp_valid[link]),
          .m_snp_ready(rx_snp_ready[link]),
          .m_snp_msg(rx_snp_msg[link*MSG_W+:MSG_W]),
          .m_rsp_valid(rx_rsp_valid[link]),
          .m_rsp_ready(rx_rsp_ready[link]),
          .m_rsp_msg(rx_rsp_msg[link*MSG_W+:MSG_W]),
          .m_dat_valid(rx_dat_valid[link]),
          .m_dat_ready(rx_dat_ready[link]),
          .m_dat_hdr(rx_dat_hdr[link*HDR_W+:HDR_W]),
          .m_dat_beat(rx_dat_beat[link*BEAT_W+:BEAT_W]),
          .m_phy_tx_valid(m_phy_tx_valid[link]),
          .m_phy_tx_flit(m_phy_tx_flit[link*FLIT_W+:FLIT_W]),
          .s_phy_rx_valid(s_phy_rx_valid[link]),
          .s_phy_rx_flit(s_phy_rx_flit[link*FLIT_W+:FLIT_W]),
          .s_phy_ready(s_phy_ready[link]),
          .m_phy_retrain_req(m_phy_retrain_req[link]),
          .s_phy_retrain_done(s_phy_retrain_done[link]),
          .s_phy_retrain_ok(s_phy_retrain_ok[link])
      );
    end
  endgenerate

endmodule
