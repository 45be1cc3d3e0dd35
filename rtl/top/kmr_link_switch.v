`include "kmr_defs.vh"

module kmr_link_switch (
    input clk,
    input rst,

    input  [`KMR_LINKS-1:0] link_down,
    output [`KMR_LINKS-1:0] l2s_link_down,

    // requests of slice s for link k at s*LINKS + k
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

    output [`KMR_LINKS-1:0] m_link_req_valid,
    input [`KMR_LINKS-1:0] m_link_req_ready,
    output [`KMR_LINKS*`KMR_LMSG_W-1:0] m_link_req_msg,

    output [`KMR_LINKS-1:0] m_link_snp_valid,
    input [`KMR_LINKS-1:0] m_link_snp_ready,
    output [`KMR_LINKS*`KMR_LMSG_W-1:0] m_link_snp_msg,

    output [`KMR_LINKS-1:0] m_link_rsp_valid,
    input [`KMR_LINKS-1:0] m_link_rsp_ready,
    output [`KMR_LINKS*`KMR_LMSG_W-1:0] m_link_rsp_msg,

    output [`KMR_LINKS-1:0] m_link_dat_valid,
    input [`KMR_LINKS-1:0] m_link_dat_ready,
    output [`KMR_LINKS*`KMR_LDAT_HDR_W-1:0] m_link_dat_hdr,
    output [`KMR_LINKS*`KMR_BEAT_W-1:0] m_link_dat_beat,

    input [`KMR_LINKS-1:0] s_link_req_valid,
    output [`KMR_LINKS-1:0] s_link_req_ready,
    input [`KMR_LINKS*`KMR_LMSG_W-1:0] s_link_req_msg,

    input [`KMR_LINKS-1:0] s_link_snp_valid,
    output [`KMR_LINKS-1:0] s_link_snp_ready,
    input [`KMR_LINKS*`KMR_LMSG_W-1:0] s_link_snp_msg,

    input [`KMR_LINKS-1:0] s_link_rsp_valid,
    output [`KMR_LINKS-1:0] s_link_rsp_ready,
    input [`KMR_LINKS*`KMR_LMSG_W-1:0] s_link_rsp_msg,

    input [`KMR_LINKS-1:0] s_link_dat_valid,
    output [`KMR_LINKS-1:0] s_link_dat_ready,
    input [`KMR_LINKS*`KMR_LDAT_HDR_W-1:0] s_link_dat_hdr,
    input [`KMR_LINKS*`KMR_BEAT_W-1:0] s_link_dat_beat
);

  localparam SLICES = `KMR_SLICES;
  localparam LINKS = `KMR_LINKS;
  localparam LINK_W = `KMR_LINK_W;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam DAT_W = HDR_W + BEAT_W;
  localparam ROUTE_LINE = 0;
  localparam ROUTE_MESSAGE = 1;
  localparam ROUTE_HEADER = 2;

  // the slices see a link go down in the same cycle as the switch starts to drop its messages
  reg [LINKS-1:0] down_reg;

  always @(posedge clk) begin
    if (rst) begin
      down_reg <= {LINKS{1'b0}};
    end else begin
      down_reg <= link_down;
    end
  end

  assign l2s_link_down = down_reg;

  genvar slice;
  genvar link;

  // each request stream of a slice carries the messages of one link
  wire [SLICES*LINKS*LINK_W-1:0] req_tx_link;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice_req
      for (link = 0; link < LINKS; link = link + 1) begin : g_link_req
        localparam [LINK_W-1:0] THIS_LINK = link;

        assign req_tx_link[(slice*LINKS+link)*LINK_W+:LINK_W] = THIS_LINK;
      end
    end
  endgenerate

  // Requests and snoops go by line. Requests leave each slice on one stream per link, so that a
  // link without credit holds no other, and arrive held per slice, because a home tracker may be
  // full.
  kmr_link_switch_vc #(
      .WIDTH  (`KMR_LMSG_W),
      .ROUTE  (ROUTE_LINE),
      .PAIRS  (0),
      .QUEUES (1),
      .STREAMS(LINKS)
  ) u_req (
      .clk(clk),
      .rst(rst),
      .s_down(down_reg),
      .s_tx_valid(s2l_req_valid),
      .s_tx_ready(s2l_req_ready),
      .s_tx_link(req_tx_link),
      .s_tx_data(s2l_req_msg),
      .m_rx_valid(l2s_req_valid),
      .m_rx_ready(l2s_req_ready),
      .m_rx_link(l2s_req_link),
      .m_rx_data(l2s_req_msg),
      .m_link_valid(m_link_req_valid),
      .m_link_ready(m_link_req_ready),
      .m_link_data(m_link_req_msg),
      .s_link_valid(s_link_req_valid),
      .s_link_ready(s_link_req_ready),
      .s_link_data(s_link_req_msg)
  );

  kmr_link_switch_vc #(
      .WIDTH(`KMR_LMSG_W),
      .ROUTE(ROUTE_LINE),
      .PAIRS(0)
  ) u_snp (
      .clk(clk),
      .rst(rst),
      .s_down(down_reg),
      .s_tx_valid(s2l_snp_valid),
      .s_tx_ready(s2l_snp_ready),
      .s_tx_link(s2l_snp_link),
      .s_tx_data(s2l_snp_msg),
      .m_rx_valid(l2s_snp_valid),
      .m_rx_ready(l2s_snp_ready),
      .m_rx_link(l2s_snp_link),
      .m_rx_data(l2s_snp_msg),
      .m_link_valid(m_link_snp_valid),
      .m_link_ready(m_link_snp_ready),
      .m_link_data(m_link_snp_msg),
      .s_link_valid(s_link_snp_valid),
      .s_link_ready(s_link_snp_ready),
      .s_link_data(s_link_snp_msg)
  );

  // responses by tag
  kmr_link_switch_vc #(
      .WIDTH(`KMR_LMSG_W),
      .ROUTE(ROUTE_MESSAGE),
      .PAIRS(0)
  ) u_rsp (
      .clk(clk),
      .rst(rst),
      .s_down(down_reg),
      .s_tx_valid(s2l_rsp_valid),
      .s_tx_ready(s2l_rsp_ready),
      .s_tx_link(s2l_rsp_link),
      .s_tx_data(s2l_rsp_msg),
      .m_rx_valid(l2s_rsp_valid),
      .m_rx_ready(l2s_rsp_ready),
      .m_rx_link(l2s_rsp_link),
      .m_rx_data(l2s_rsp_msg),
      .m_link_valid(m_link_rsp_valid),
      .m_link_ready(m_link_rsp_ready),
      .m_link_data(m_link_rsp_msg),
      .s_link_valid(s_link_rsp_valid),
      .s_link_ready(s_link_rsp_ready),
      .s_link_data(s_link_rsp_msg)
  );

  // data by tag, beat and header packed per transfer with the header at the bottom
  wire [SLICES*DAT_W-1:0] tx_dat;
  wire [SLICES*DAT_W-1:0] rx_dat;
  wire [ LINKS*DAT_W-1:0] link_tx_dat;
  wire [ LINKS*DAT_W-1:0] link_rx_dat;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice_dat
      assign tx_dat[slice*DAT_W+:DAT_W] = {
        s2l_dat_beat[slice*BEAT_W+:BEAT_W], s2l_dat_hdr[slice*HDR_W+:HDR_W]
      };
      assign l2s_dat_hdr[slice*HDR_W+:HDR_W] = rx_dat[slice*DAT_W+:HDR_W];
      assign l2s_dat_beat[slice*BEAT_W+:BEAT_W] = rx_dat[slice*DAT_W+HDR_W+:BEAT_W];
    end
    for (link = 0; link < LINKS; link = link + 1) begin : g_link_dat
      assign link_rx_dat[link*DAT_W+:DAT_W] = {
        s_link_dat_beat[link*BEAT_W+:BEAT_W], s_link_dat_hdr[link*HDR_W+:HDR_W]
      };
      assign m_link_dat_hdr[link*HDR_W+:HDR_W] = link_tx_dat[link*DAT_W+:HDR_W];
      assign m_link_dat_beat[link*BEAT_W+:BEAT_W] = link_tx_dat[link*DAT_W+HDR_W+:BEAT_W];
    end
  endgenerate

  kmr_link_switch_vc #(
      .WIDTH(DAT_W),
      .ROUTE(ROUTE_HEADER),
      .PAIRS(1)
  ) u_dat (
      .clk(clk),
      .rst(rst),
      .s_down(down_reg),
      .s_tx_valid(s2l_dat_valid),
      .s_tx_ready(s2l_dat_ready),
      .s_tx_link(s2l_dat_link),
      .s_tx_data(tx_dat),
      .m_rx_valid(l2s_dat_valid),
      .m_rx_ready(l2s_dat_ready),
      .m_rx_link(l2s_dat_link),
      .m_rx_data(rx_dat),
      .m_link_valid(m_link_dat_valid),
      .m_link_ready(m_link_dat_ready),
      .m_link_data(link_tx_dat),
      .s_link_valid(s_link_dat_valid),
      .s_link_ready(s_link_dat_ready),
      .s_link_data(link_rx_dat)
  );

endmodule
