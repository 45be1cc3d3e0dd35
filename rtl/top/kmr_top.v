`include "kmr_defs.vh"

module kmr_top (
    input clk,
    input rst,
    input [`KMR_SOCKET_W-1:0] socket_id,

    input [`KMR_CLUSTERS-1:0] s_cl_req_valid,
    input [`KMR_CLUSTERS*`KMR_CREQ_W-1:0] s_cl_req_msg,
    output [`KMR_CLUSTERS-1:0] s_cl_req_credit,
    input [`KMR_CLUSTERS-1:0] s_cl_rsp_valid,
    input [`KMR_CLUSTERS*`KMR_CRSPU_W-1:0] s_cl_rsp_msg,
    output [`KMR_CLUSTERS-1:0] s_cl_rsp_credit,
    input [`KMR_CLUSTERS-1:0] s_cl_dat_valid,
    input [`KMR_CLUSTERS*`KMR_CDATU_W-1:0] s_cl_dat_msg,
    output [`KMR_CLUSTERS-1:0] s_cl_dat_credit,
    output [`KMR_CLUSTERS-1:0] m_cl_snp_valid,
    output [`KMR_CLUSTERS*`KMR_CSNP_W-1:0] m_cl_snp_msg,
    input [`KMR_CLUSTERS-1:0] m_cl_snp_credit,
    output [`KMR_CLUSTERS-1:0] m_cl_rsp_valid,
    output [`KMR_CLUSTERS*`KMR_CRSPD_W-1:0] m_cl_rsp_msg,
    input [`KMR_CLUSTERS-1:0] m_cl_rsp_credit,
    output [`KMR_CLUSTERS-1:0] m_cl_dat_valid,
    output [`KMR_CLUSTERS*`KMR_CDATD_W-1:0] m_cl_dat_msg,
    input [`KMR_CLUSTERS-1:0] m_cl_dat_credit,

    output [`KMR_LINKS-1:0] m_phy_tx_valid,
    output [`KMR_LINKS*`KMR_FLIT_W-1:0] m_phy_tx_flit,
    input [`KMR_LINKS-1:0] s_phy_rx_valid,
    input [`KMR_LINKS*`KMR_FLIT_W-1:0] s_phy_rx_flit,
    input [`KMR_LINKS-1:0] s_phy_ready,
    output [`KMR_LINKS-1:0] m_phy_retrain_req,
    input [`KMR_LINKS-1:0] s_phy_retrain_done,
    input [`KMR_LINKS-1:0] s_phy_retrain_ok,

    output [`KMR_AXI_PORTS-1:0] m_axi_awvalid,
    input [`KMR_AXI_PORTS-1:0] m_axi_awready,
    output [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_awid,
    output [`KMR_AXI_PORTS*`KMR_AXI_ADDR_W-1:0] m_axi_awaddr,
    output [`KMR_AXI_PORTS*8-1:0] m_axi_awlen,
    output [`KMR_AXI_PORTS*3-1:0] m_axi_awsize,
    output [`KMR_AXI_PORTS*2-1:0] m_axi_awburst,
    output [`KMR_AXI_PORTS*`KMR_AXI_USER_W-1:0] m_axi_awuser,
    output [`KMR_AXI_PORTS-1:0] m_axi_wvalid,
    input [`KMR_AXI_PORTS-1:0] m_axi_wready,
    output [`KMR_AXI_PORTS*`KMR_AXI_DATA_W-1:0] m_axi_wdata,
    output [`KMR_AXI_PORTS*`KMR_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output [`KMR_AXI_PORTS-1:0] m_axi_wlast,
    output [`KMR_AXI_PORTS*`KMR_AXI_USER_W-1:0] m_axi_wuser,
    input [`KMR_AXI_PORTS-1:0] m_axi_bvalid,
    output [`KMR_AXI_PORTS-1:0] m_axi_bready,
    input [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_bid,
    input [`KMR_AXI_PORTS*2-1:0] m_axi_bresp,
    output [`KMR_AXI_PORTS-1:0] m_axi_arvalid,
    input [`KMR_AXI_PORTS-1:0] m_axi_arready,
    output [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_arid,
    output [`KMR_AXI_PORTS*`KMR_AXI_ADDR_W-1:0] m_axi_araddr,
    output [`KMR_AXI_PORTS*8-1:0] m_axi_arlen,
    output [`KMR_AXI_PORTS*3-1:0] m_axi_arsize,
    output [`KMR_AXI_PORTS*2-1:0] m_axi_arburst,
    input [`KMR_AXI_PORTS-1:0] m_axi_rvalid,
    output [`KMR_AXI_PORTS-1:0] m_axi_rready,
    input [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_rid,
    input [`KMR_AXI_PORTS*`KMR_AXI_DATA_W-1:0] m_axi_rdata,
    input [`KMR_AXI_PORTS*2-1:0] m_axi_rresp,
    input [`KMR_AXI_PORTS-1:0] m_axi_rlast,
    input [`KMR_AXI_PORTS*`KMR_AXI_USER_W-1:0] m_axi_ruser,

    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pwrite,
    input [`KMR_APB_ADDR_W-1:0] s_apb_paddr,
    input [`KMR_APB_DATA_W-1:0] s_apb_pwdata,
    input [3:0] s_apb_pstrb,
    input [2:0] s_apb_pprot,
    output s_apb_pready,
    output [`KMR_APB_DATA_W-1:0] s_apb_prdata,
    output s_apb_pslverr,

    output irq
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam SLICES = `KMR_SLICES;
  localparam LINKS = `KMR_LINKS;
  localparam LINK_W = `KMR_LINK_W;
  localparam REQ_W = `KMR_CREQ_W;
  localparam RSPU_W = `KMR_CRSPU_W;
  localparam DATU_W = `KMR_CDATU_W;
  localparam SNP_W = `KMR_CSNP_W;
  localparam RSPD_W = `KMR_CRSPD_W;
  localparam DATD_W = `KMR_CDATD_W;
  localparam REQID_W = `KMR_REQID_W;
  localparam MSG_W = `KMR_LMSG_W;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam TAG_W = `KMR_TAG_W;
  localparam FLIT_W = `KMR_FLIT_W;
  localparam SF_SET_W = `KMR_SF_SET_W;
  localparam INFO_W = 29;

  // configuration and status
  wire [23:0] cfg_timeout_core;
  wire [23:0] cfg_timeout_snoop;
  wire [23:0] cfg_timeout_req;
  wire [23:0] cfg_scrub_interval;
  wire cfg_inject_arm;
  wire cfg_inject_target;
  wire cfg_inject_double;
  wire [`KMR_SLICE_W-1:0] cfg_inject_slice;
  wire [`KMR_CLUSTER_W-1:0] cfg_inject_cluster;
  wire [5:0] cfg_inject_bit;
  wire [15:0] cfg_hold;
  wire [15:0] cfg_replay_timeout;
  wire [15:0] cfg_retrain_timeout;
  wire [LINKS-1:0] cfg_link_enable;
  wire [SLICES-1:0] slice_init_done;
  wire [SLICES-1:0] slice_home_open;
  wire sweep_done;
  wire home_open;
  wire [LINKS-1:0] layer_up;
  wire [LINKS-1:0] layer_down;
  wire [LINKS-1:0] link_contain;
  wire [LINKS-1:0] slice_link_up;
  wire [LINKS-1:0] slice_link_down;
  wire [LINKS-1:0] contained;
  wire [LINKS-1:0] contained_by_init;
  wire [LINKS-1:0] evt_link_down;
  wire [LINKS-1:0] evt_link_contain;

  // the bridge is initialized once every slice has finished its sweep
  assign sweep_done = &slice_init_done;
  assign home_open  = &slice_home_open;

  // port and slice sides of the crossbar, port k and slice s at [k*4+s] in port order and
  // [s*4+k] in slice order
  wire [CLUSTERS*SLICES-1:0] port_req_valid;
  wire [CLUSTERS*SLICES-1:0] port_req_ready;
  wire [CLUSTERS*SLICES*REQ_W-1:0] port_req_msg;
  wire [SLICES*CLUSTERS-1:0] slice_req_valid;
  wire [SLICES*CLUSTERS-1:0] slice_req_ready;
  wire [SLICES*CLUSTERS*REQ_W-1:0] slice_req_msg;
  wire [CLUSTERS*SLICES-1:0] port_rsp_valid;
  wire [CLUSTERS*SLICES-1:0] port_rsp_ready;
  wire [CLUSTERS*SLICES*RSPU_W-1:0] port_rsp_msg;
  wire [SLICES*CLUSTERS-1:0] slice_rsp_valid;
  wire [SLICES*CLUSTERS-1:0] slice_rsp_ready;
  wire [SLICES*CLUSTERS*RSPU_W-1:0] slice_rsp_msg;
  wire [CLUSTERS*SLICES-1:0] port_dat_valid;
  wire [CLUSTERS*SLICES-1:0] port_dat_ready;
  wire [CLUSTERS*SLICES*DATU_W-1:0] port_dat_msg;
  wire [SLICES*CLUSTERS-1:0] slice_dat_valid;
  wire [SLICES*CLUSTERS-1:0] slice_dat_ready;
  wire [SLICES*CLUSTERS*DATU_W-1:0] slice_dat_msg;
  wire [CLUSTERS*SLICES-1:0] port_snp_valid;
  wire [CLUSTERS*SLICES-1:0] port_snp_ready;
  wire [CLUSTERS*SLICES*SNP_W-1:0] port_snp_msg;
  wire [SLICES*CLUSTERS-1:0] slice_snp_valid;
  wire [SLICES*CLUSTERS-1:0] slice_snp_ready;
  wire [SLICES*CLUSTERS*SNP_W-1:0] slice_snp_msg;
  wire [CLUSTERS*SLICES-1:0] port_rspd_valid;
  wire [CLUSTERS*SLICES-1:0] port_rspd_ready;
  wire [CLUSTERS*SLICES*RSPD_W-1:0] port_rspd_msg;
  wire [SLICES*CLUSTERS-1:0] slice_rspd_valid;
  wire [SLICES*CLUSTERS-1:0] slice_rspd_ready;
  wire [SLICES*CLUSTERS*RSPD_W-1:0] slice_rspd_msg;
  wire [CLUSTERS*SLICES-1:0] port_datd_valid;
  wire [CLUSTERS*SLICES-1:0] port_datd_ready;
  wire [CLUSTERS*SLICES*DATD_W-1:0] port_datd_msg;
  wire [SLICES*CLUSTERS-1:0] slice_datd_valid;
  wire [SLICES*CLUSTERS-1:0] slice_datd_ready;
  wire [SLICES*CLUSTERS*DATD_W-1:0] slice_datd_msg;
  wire [CLUSTERS*SLICES-1:0] port_done_valid;
  wire [CLUSTERS*SLICES*REQID_W-1:0] port_done_reqid;
  wire [SLICES*CLUSTERS-1:0] slice_done_valid;
  wire [SLICES*CLUSTERS*REQID_W-1:0] slice_done_reqid;
  wire [CLUSTERS-1:0] port_protocol;

  genvar port;
  genvar slice;
  genvar link;
  generate
    for (port = 0; port < CLUSTERS; port = port + 1) begin : g_cross_port
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_cross_slice
        localparam P = port * SLICES + slice;
        localparam S = slice * CLUSTERS + port;

        assign slice_req_valid[S] = port_req_valid[P];
        assign slice_req_msg[S*REQ_W+:REQ_W] = port_req_msg[P*REQ_W+:REQ_W];
        assign port_req_ready[P] = slice_req_ready[S];
        assign slice_rsp_valid[S] = port_rsp_valid[P];
        assign slice_rsp_msg[S*RSPU_W+:RSPU_W] = port_rsp_msg[P*RSPU_W+:RSPU_W];
        assign port_rsp_ready[P] = slice_rsp_ready[S];
        assign slice_dat_valid[S] = port_dat_valid[P];
        assign slice_dat_msg[S*DATU_W+:DATU_W] = port_dat_msg[P*DATU_W+:DATU_W];
        assign port_dat_ready[P] = slice_dat_ready[S];
        assign port_snp_valid[P] = slice_snp_valid[S];
        assign port_snp_msg[P*SNP_W+:SNP_W] = slice_snp_msg[S*SNP_W+:SNP_W];
        assign slice_snp_ready[S] = port_snp_ready[P];
        assign port_rspd_valid[P] = slice_rspd_valid[S];
        assign port_rspd_msg[P*RSPD_W+:RSPD_W] = slice_rspd_msg[S*RSPD_W+:RSPD_W];
        assign slice_rspd_ready[S] = port_rspd_ready[P];
        assign port_datd_valid[P] = slice_datd_valid[S];
        assign port_datd_msg[P*DATD_W+:DATD_W] = slice_datd_msg[S*DATD_W+:DATD_W];
        assign slice_datd_ready[S] = port_datd_ready[P];
        assign port_done_valid[P] = slice_done_valid[S];
        assign port_done_reqid[P*REQID_W+:REQID_W] = slice_done_reqid[S*REQID_W+:REQID_W];
      end
    end
  endgenerate

  // cluster ports
  generate
    for (port = 0; port < CLUSTERS; port = port + 1) begin : g_port
      localparam LOW = port * SLICES;

      kmr_port u_port (
          .clk(clk),
          .rst(rst),
          .init_done(sweep_done),
          .s_cl_req_valid(s_cl_req_valid[port]),
          .s_cl_req_msg(s_cl_req_msg[port*REQ_W+:REQ_W]),
          .s_cl_req_credit(s_cl_req_credit[port]),
          .s_cl_rsp_valid(s_cl_rsp_valid[port]),
          .s_cl_rsp_msg(s_cl_rsp_msg[port*RSPU_W+:RSPU_W]),
          .s_cl_rsp_credit(s_cl_rsp_credit[port]),
          .s_cl_dat_valid(s_cl_dat_valid[port]),
          .s_cl_dat_msg(s_cl_dat_msg[port*DATU_W+:DATU_W]),
          .s_cl_dat_credit(s_cl_dat_credit[port]),
          .m_cl_snp_valid(m_cl_snp_valid[port]),
          .m_cl_snp_msg(m_cl_snp_msg[port*SNP_W+:SNP_W]),
          .m_cl_snp_credit(m_cl_snp_credit[port]),
          .m_cl_rsp_valid(m_cl_rsp_valid[port]),
          .m_cl_rsp_msg(m_cl_rsp_msg[port*RSPD_W+:RSPD_W]),
          .m_cl_rsp_credit(m_cl_rsp_credit[port]),
          .m_cl_dat_valid(m_cl_dat_valid[port]),
          .m_cl_dat_msg(m_cl_dat_msg[port*DATD_W+:DATD_W]),
          .m_cl_dat_credit(m_cl_dat_credit[port]),
          .p2s_req_valid(port_req_valid[LOW+:SLICES]),
          .p2s_req_ready(port_req_ready[LOW+:SLICES]),
          .p2s_req_msg(port_req_msg[LOW*REQ_W+:SLICES*REQ_W]),
          .p2s_rsp_valid(port_rsp_valid[LOW+:SLICES]),
          .p2s_rsp_ready(port_rsp_ready[LOW+:SLICES]),
          .p2s_rsp_msg(port_rsp_msg[LOW*RSPU_W+:SLICES*RSPU_W]),
          .p2s_dat_valid(port_dat_valid[LOW+:SLICES]),
          .p2s_dat_ready(port_dat_ready[LOW+:SLICES]),
          .p2s_dat_msg(port_dat_msg[LOW*DATU_W+:SLICES*DATU_W]),
          .s2p_snp_valid(port_snp_valid[LOW+:SLICES]),
          .s2p_snp_ready(port_snp_ready[LOW+:SLICES]),
          .s2p_snp_msg(port_snp_msg[LOW*SNP_W+:SLICES*SNP_W]),
          .s2p_rsp_valid(port_rspd_valid[LOW+:SLICES]),
          .s2p_rsp_ready(port_rspd_ready[LOW+:SLICES]),
          .s2p_rsp_msg(port_rspd_msg[LOW*RSPD_W+:SLICES*RSPD_W]),
          .s2p_dat_valid(port_datd_valid[LOW+:SLICES]),
          .s2p_dat_ready(port_datd_ready[LOW+:SLICES]),
          .s2p_dat_msg(port_datd_msg[LOW*DATD_W+:SLICES*DATD_W]),
          .s2p_done_valid(port_done_valid[LOW+:SLICES]),
          .s2p_done_reqid(port_done_reqid[LOW*REQID_W+:SLICES*REQID_W]),
          .err_protocol(port_protocol[port])
      );
    end
  endgenerate

  // slice streams to and from the link switch and the memory adapter, slice s at [s*W +: W]
  wire [SLICES-1:0] s2l_req_valid;
  wire [SLICES-1:0] s2l_req_ready;
  wire [SLICES*LINK_W-1:0] s2l_req_link;
  wire [SLICES*MSG_W-1:0] s2l_req_msg;
  wire [SLICES-1:0] s2l_snp_valid;
  wire [SLICES-1:0] s2l_snp_ready;
  wire [SLICES*LINK_W-1:0] s2l_snp_link;
  wire [SLICES*MSG_W-1:0] s2l_snp_msg;
  wire [SLICES-1:0] s2l_rsp_valid;
  wire [SLICES-1:0] s2l_rsp_ready;
  wire [SLICES*LINK_W-1:0] s2l_rsp_link;
  wire [SLICES*MSG_W-1:0] s2l_rsp_msg;
  wire [SLICES-1:0] s2l_dat_valid;
  wire [SLICES-1:0] s2l_dat_ready;
  wire [SLICES*LINK_W-1:0] s2l_dat_link;
  wire [SLICES*HDR_W-1:0] s2l_dat_hdr;
  wire [SLICES*BEAT_W-1:0] s2l_dat_beat;
  wire [SLICES-1:0] l2s_req_valid;
  wire [SLICES-1:0] l2s_req_ready;
  wire [SLICES*LINK_W-1:0] l2s_req_link;
  wire [SLICES*MSG_W-1:0] l2s_req_msg;
  wire [SLICES-1:0] l2s_snp_valid;
  wire [SLICES-1:0] l2s_snp_ready;
  wire [SLICES*LINK_W-1:0] l2s_snp_link;
  wire [SLICES*MSG_W-1:0] l2s_snp_msg;
  wire [SLICES-1:0] l2s_rsp_valid;
  wire [SLICES-1:0] l2s_rsp_ready;
  wire [SLICES*LINK_W-1:0] l2s_rsp_link;
  wire [SLICES*MSG_W-1:0] l2s_rsp_msg;
  wire [SLICES-1:0] l2s_dat_valid;
  wire [SLICES-1:0] l2s_dat_ready;
  wire [SLICES*LINK_W-1:0] l2s_dat_link;
  wire [SLICES*HDR_W-1:0] l2s_dat_hdr;
  wire [SLICES*BEAT_W-1:0] l2s_dat_beat;
  wire [SLICES-1:0] mem_rd_valid;
  wire [SLICES-1:0] mem_rd_ready;
  wire [SLICES*TAG_W-1:0] mem_rd_tag;
  wire [SLICES*LINE_W-1:0] mem_rd_line;
  wire [SLICES-1:0] mem_wr_valid;
  wire [SLICES-1:0] mem_wr_ready;
  wire [SLICES*TAG_W-1:0] mem_wr_tag;
  wire [SLICES*LINE_W-1:0] mem_wr_line;
  wire [SLICES*2*BEAT_W-1:0] mem_wr_data;
  wire [SLICES*2-1:0] mem_wr_poison;
  wire [SLICES-1:0] mem_rdata_valid;
  wire [SLICES*TAG_W-1:0] mem_rdata_tag;
  wire [SLICES-1:0] mem_rdata_beat;
  wire [SLICES*BEAT_W-1:0] mem_rdata_data;
  wire [SLICES-1:0] mem_rdata_poison;
  wire [SLICES-1:0] mem_wresp_valid;
  wire [SLICES*TAG_W-1:0] mem_wresp_tag;
  wire [SLICES-1:0] mem_wresp_err;

  // slice events
  wire [SLICES*CLUSTERS-1:0] slice_sf_ce;
  wire [SLICES*CLUSTERS-1:0] slice_sf_ue;
  wire [SLICES*CLUSTERS*SF_SET_W-1:0] slice_sf_set;
  wire [SLICES-1:0] slice_dir_ce;
  wire [SLICES-1:0] slice_dir_ue;
  wire [SLICES*LINE_W-1:0] slice_dir_line;
  wire [SLICES-1:0] slice_protocol;
  wire [SLICES*CLUSTERS-1:0] slice_perf_lookup;

  // slice reports
  wire [SLICES-1:0] slice_timeout;
  wire [SLICES*2-1:0] slice_timeout_level;
  wire [SLICES*`KMR_CLUSTER_W-1:0] slice_timeout_cluster;
  wire [SLICES*`KMR_CORE_W-1:0] slice_timeout_core;
  wire [SLICES*LINK_W-1:0] slice_timeout_link;
  wire [SLICES*LINE_W-1:0] slice_timeout_line;
  wire [SLICES-1:0] slice_poison_lost;
  wire [SLICES*LINE_W-1:0] slice_poison_lost_line;
  wire [SLICES*LINKS-1:0] slice_contain_link;
  wire [SLICES*LINKS-1:0] slice_cleanup_done;
  wire [LINKS-1:0] slice_link_timeout;
  wire [LINKS-1:0] cleanup_done;

  wire [SLICES-1:0] slice_inject_arm;
  wire [SLICES-1:0] slice_inject_done;

  // Core timeouts and core containment requests are not yet ports of the slice units, so these inputs
  // of the event merge and the RAS unit are tied off.
  wire [CLUSTERS*`KMR_CORES-1:0] slice_contain_core;

  assign slice_timeout_cluster = {SLICES * `KMR_CLUSTER_W{1'b0}};
  assign slice_timeout_core = {SLICES * `KMR_CORE_W{1'b0}};
  assign slice_contain_core = {CLUSTERS * `KMR_CORES{1'b0}};

  // a link is contained when any slice times out on it, and cleaned up when every slice has
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link_report
      wire [SLICES-1:0] timed_out;
      wire [SLICES-1:0] cleaned;

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_timed_out
        assign timed_out[slice] = slice_contain_link[slice*LINKS+link];
        assign cleaned[slice]   = slice_cleanup_done[slice*LINKS+link];
      end

      assign slice_link_timeout[link] = |timed_out;
      assign cleanup_done[link] = &cleaned;
    end
  endgenerate

  // address slices
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam LOW = slice * CLUSTERS;
      localparam [`KMR_SLICE_W-1:0] SLICE_NUMBER = slice;

      kmr_slice u_slice (
          .clk(clk),
          .rst(rst),
          .slice_id(SLICE_NUMBER),
          .socket_id(socket_id),
          .cfg_scrub_interval(cfg_scrub_interval),
          .cfg_hold(cfg_hold),
          .link_up(slice_link_up),
          .link_down(slice_link_down),
          .cfg_timeout_snoop(cfg_timeout_snoop),
          .cfg_timeout_req(cfg_timeout_req),
          .cfg_inject_arm(slice_inject_arm[slice]),
          .cfg_inject_target(cfg_inject_target),
          .cfg_inject_double(cfg_inject_double),
          .cfg_inject_cluster(cfg_inject_cluster),
          .cfg_inject_bit(cfg_inject_bit),
          .m_init_done(slice_init_done[slice]),
          .m_home_open(slice_home_open[slice]),
          .s_cl_req_valid(slice_req_valid[LOW+:CLUSTERS]),
          .s_cl_req_ready(slice_req_ready[LOW+:CLUSTERS]),
          .s_cl_req_msg(slice_req_msg[LOW*REQ_W+:CLUSTERS*REQ_W]),
          .s_cl_rsp_valid(slice_rsp_valid[LOW+:CLUSTERS]),
          .s_cl_rsp_ready(slice_rsp_ready[LOW+:CLUSTERS]),
          .s_cl_rsp_msg(slice_rsp_msg[LOW*RSPU_W+:CLUSTERS*RSPU_W]),
          .s_cl_dat_valid(slice_dat_valid[LOW+:CLUSTERS]),
          .s_cl_dat_ready(slice_dat_ready[LOW+:CLUSTERS]),
          .s_cl_dat_msg(slice_dat_msg[LOW*DATU_W+:CLUSTERS*DATU_W]),
          .m_cl_snp_valid(slice_snp_valid[LOW+:CLUSTERS]),
          .m_cl_snp_ready(slice_snp_ready[LOW+:CLUSTERS]),
          .m_cl_snp_msg(slice_snp_msg[LOW*SNP_W+:CLUSTERS*SNP_W]),
          .m_cl_rsp_valid(slice_rspd_valid[LOW+:CLUSTERS]),
          .m_cl_rsp_ready(slice_rspd_ready[LOW+:CLUSTERS]),
          .m_cl_rsp_msg(slice_rspd_msg[LOW*RSPD_W+:CLUSTERS*RSPD_W]),
          .m_cl_dat_valid(slice_datd_valid[LOW+:CLUSTERS]),
          .m_cl_dat_ready(slice_datd_ready[LOW+:CLUSTERS]),
          .m_cl_dat_msg(slice_datd_msg[LOW*DATD_W+:CLUSTERS*DATD_W]),
          .m_cl_done_valid(slice_done_valid[LOW+:CLUSTERS]),
          .m_cl_done_reqid(slice_done_reqid[LOW*REQID_W+:CLUSTERS*REQID_W]),
          .m_ln_req_valid(s2l_req_valid[slice]),
          .m_ln_req_ready(s2l_req_ready[slice]),
          .m_ln_req_link(s2l_req_link[slice*LINK_W+:LINK_W]),
          .m_ln_req_msg(s2l_req_msg[slice*MSG_W+:MSG_W]),
          .m_ln_snp_valid(s2l_snp_valid[slice]),
          .m_ln_snp_ready(s2l_snp_ready[slice]),
          .m_ln_snp_link(s2l_snp_link[slice*LINK_W+:LINK_W]),
          .m_ln_snp_msg(s2l_snp_msg[slice*MSG_W+:MSG_W]),
          .m_ln_rsp_valid(s2l_rsp_valid[slice]),
          .m_ln_rsp_ready(s2l_rsp_ready[slice]),
          .m_ln_rsp_link(s2l_rsp_link[slice*LINK_W+:LINK_W]),
          .m_ln_rsp_msg(s2l_rsp_msg[slice*MSG_W+:MSG_W]),
          .m_ln_dat_valid(s2l_dat_valid[slice]),
          .m_ln_dat_ready(s2l_dat_ready[slice]),
          .m_ln_dat_link(s2l_dat_link[slice*LINK_W+:LINK_W]),
          .m_ln_dat_hdr(s2l_dat_hdr[slice*HDR_W+:HDR_W]),
          .m_ln_dat_beat(s2l_dat_beat[slice*BEAT_W+:BEAT_W]),
          .s_ln_req_valid(l2s_req_valid[slice]),
          .s_ln_req_ready(l2s_req_ready[slice]),
          .s_ln_req_link(l2s_req_link[slice*LINK_W+:LINK_W]),
          .s_ln_req_msg(l2s_req_msg[slice*MSG_W+:MSG_W]),
          .s_ln_snp_valid(l2s_snp_valid[slice]),
          .s_ln_snp_ready(l2s_snp_ready[slice]),
          .s_ln_snp_link(l2s_snp_link[slice*LINK_W+:LINK_W]),
          .s_ln_snp_msg(l2s_snp_msg[slice*MSG_W+:MSG_W]),
          .s_ln_rsp_valid(l2s_rsp_valid[slice]),
          .s_ln_rsp_ready(l2s_rsp_ready[slice]),
          .s_ln_rsp_link(l2s_rsp_link[slice*LINK_W+:LINK_W]),
          .s_ln_rsp_msg(l2s_rsp_msg[slice*MSG_W+:MSG_W]),
          .s_ln_dat_valid(l2s_dat_valid[slice]),
          .s_ln_dat_ready(l2s_dat_ready[slice]),
          .s_ln_dat_link(l2s_dat_link[slice*LINK_W+:LINK_W]),
          .s_ln_dat_hdr(l2s_dat_hdr[slice*HDR_W+:HDR_W]),
          .s_ln_dat_beat(l2s_dat_beat[slice*BEAT_W+:BEAT_W]),
          .m_mem_rd_valid(mem_rd_valid[slice]),
          .m_mem_rd_ready(mem_rd_ready[slice]),
          .m_mem_rd_tag(mem_rd_tag[slice*TAG_W+:TAG_W]),
          .m_mem_rd_line(mem_rd_line[slice*LINE_W+:LINE_W]),
          .m_mem_wr_valid(mem_wr_valid[slice]),
          .m_mem_wr_ready(mem_wr_ready[slice]),
          .m_mem_wr_tag(mem_wr_tag[slice*TAG_W+:TAG_W]),
          .m_mem_wr_line(mem_wr_line[slice*LINE_W+:LINE_W]),
          .m_mem_wr_data(mem_wr_data[slice*2*BEAT_W+:2*BEAT_W]),
          .m_mem_wr_poison(mem_wr_poison[slice*2+:2]),
          .s_mem_rdata_valid(mem_rdata_valid[slice]),
          .s_mem_rdata_tag(mem_rdata_tag[slice*TAG_W+:TAG_W]),
          .s_mem_rdata_beat(mem_rdata_beat[slice]),
          .s_mem_rdata_data(mem_rdata_data[slice*BEAT_W+:BEAT_W]),
          .s_mem_rdata_poison(mem_rdata_poison[slice]),
          .s_mem_wresp_valid(mem_wresp_valid[slice]),
          .s_mem_wresp_tag(mem_wresp_tag[slice*TAG_W+:TAG_W]),
          .s_mem_wresp_err(mem_wresp_err[slice]),
          .m_err_sf_ce(slice_sf_ce[LOW+:CLUSTERS]),
          .m_err_sf_ue(slice_sf_ue[LOW+:CLUSTERS]),
          .m_err_sf_set(slice_sf_set[LOW*SF_SET_W+:CLUSTERS*SF_SET_W]),
          .m_err_dir_ce(slice_dir_ce[slice]),
          .m_err_dir_ue(slice_dir_ue[slice]),
          .m_err_dir_line(slice_dir_line[slice*LINE_W+:LINE_W]),
          .m_err_protocol(slice_protocol[slice]),
          .m_perf_lookup(slice_perf_lookup[LOW+:CLUSTERS]),
          .m_contain_link(slice_contain_link[slice*LINKS+:LINKS]),
          .m_err_timeout(slice_timeout[slice]),
          .m_err_timeout_level(slice_timeout_level[slice*2+:2]),
          .m_err_timeout_link(slice_timeout_link[slice*LINK_W+:LINK_W]),
          .m_err_timeout_line(slice_timeout_line[slice*LINE_W+:LINE_W]),
          .m_err_poison_lost(slice_poison_lost[slice]),
          .m_err_poison_lost_line(slice_poison_lost_line[slice*LINE_W+:LINE_W]),
          .m_cleanup_done(slice_cleanup_done[slice*LINKS+:LINKS]),
          .m_inject_done(slice_inject_done[slice])
      );
    end
  endgenerate

  // link switch and link layers, link k at [k*W +: W]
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
      .link_down(layer_down),
      .l2s_link_down(slice_link_down),
      .s2l_req_valid(s2l_req_valid),
      .s2l_req_ready(s2l_req_ready),
      .s2l_req_link(s2l_req_link),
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

  wire [LINKS-1:0] link_crc_error;
  wire [LINKS-1:0] link_replay;
  wire [LINKS-1:0] link_retrain;

  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link
      kmr_link u_link (
          .clk(clk),
          .rst(rst),
          .cfg_replay_timeout(cfg_replay_timeout),
          .cfg_retrain_timeout(cfg_retrain_timeout),
          .s_contain(link_contain[link]),
          .link_up(layer_up[link]),
          .link_down(layer_down[link]),
          .evt_crc_error(link_crc_error[link]),
          .evt_replay(link_replay[link]),
          .evt_retrain(link_retrain[link]),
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

  // poisoned beats as the slices take them from a cluster port or a link
  wire [CLUSTERS-1:0] port_poison;
  wire [LINKS-1:0] link_poison;

  generate
    for (port = 0; port < CLUSTERS; port = port + 1) begin : g_port_poison
      wire [SLICES-1:0] taken;

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_taken
        localparam P = port * SLICES + slice;

        assign taken[slice] = port_dat_valid[P] & port_dat_ready[P]
            & port_dat_msg[P*DATU_W+`KMR_CDATU_POISON];
      end

      assign port_poison[port] = |taken;
    end

    for (link = 0; link < LINKS; link = link + 1) begin : g_link_poison
      assign link_poison[link] = rx_dat_valid[link] & rx_dat_ready[link]
          & rx_dat_hdr[link*HDR_W+`KMR_LDAT_POISON];
    end
  endgenerate

  // link containment and the initialization limit
  wire [LINKS-1:0] contained_by_timeout;

  kmr_top_contain u_contain (
      .clk(clk),
      .rst(rst),
      .sweep_done(sweep_done),
      .cfg_link_enable(cfg_link_enable),
      .s_timeout(slice_link_timeout),
      .s_layer_up(layer_up),
      .s_layer_down(layer_down),
      .m_contain(link_contain),
      .m_slice_link_up(slice_link_up),
      .m_contained(contained),
      .m_by_init(contained_by_init),
      .m_by_timeout(contained_by_timeout),
      .m_evt_down(evt_link_down),
      .m_evt_contain(evt_link_contain)
  );

  // memory adapter
  wire mem_err_valid;
  wire [LINE_W-1:0] mem_err_line;
  wire [INFO_W-1:0] mem_err_info;
  wire poison_err_valid;
  wire [LINE_W-1:0] poison_err_line;
  wire [INFO_W-1:0] poison_err_info;

  kmr_mem #(
      .INFO_W(INFO_W)
  ) u_mem (
      .clk(clk),
      .rst(rst),
      .s2m_rd_valid(mem_rd_valid),
      .s2m_rd_ready(mem_rd_ready),
      .s2m_rd_tag(mem_rd_tag),
      .s2m_rd_line(mem_rd_line),
      .s2m_wr_valid(mem_wr_valid),
      .s2m_wr_ready(mem_wr_ready),
      .s2m_wr_tag(mem_wr_tag),
      .s2m_wr_line(mem_wr_line),
      .s2m_wr_data(mem_wr_data),
      .s2m_wr_poison(mem_wr_poison),
      .m2s_rdata_valid(mem_rdata_valid),
      .m2s_rdata_tag(mem_rdata_tag),
      .m2s_rdata_beat(mem_rdata_beat),
      .m2s_rdata_data(mem_rdata_data),
      .m2s_rdata_poison(mem_rdata_poison),
      .m2s_wresp_valid(mem_wresp_valid),
      .m2s_wresp_tag(mem_wresp_tag),
      .m2s_wresp_err(mem_wresp_err),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awuser(m_axi_awuser),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .err_mem_valid(mem_err_valid),
      .err_mem_line(mem_err_line),
      .err_mem_info(mem_err_info),
      .err_poison_valid(poison_err_valid),
      .err_poison_line(poison_err_line),
      .err_poison_info(poison_err_info)
  );

  // error events, merged per class
  wire [CLUSTERS*`KMR_CORES-1:0] contain_core_mask;
  wire [`KMR_ERR_CLASSES-1:0] evt_valid;
  wire [`KMR_ERR_CLASSES*LINE_W-1:0] evt_line;
  wire [`KMR_ERR_CLASSES*INFO_W-1:0] evt_info;

  kmr_top_events #(
      .INFO_W(INFO_W)
  ) u_events (
      .clk(clk),
      .rst(rst),
      .s_sf_ce(slice_sf_ce),
      .s_sf_ue(slice_sf_ue),
      .s_sf_set(slice_sf_set),
      .s_dir_ce(slice_dir_ce),
      .s_dir_ue(slice_dir_ue),
      .s_dir_line(slice_dir_line),
      .s_slice_protocol(slice_protocol),
      .s_timeout(slice_timeout),
      .s_timeout_level(slice_timeout_level),
      .s_timeout_cluster(slice_timeout_cluster),
      .s_timeout_core(slice_timeout_core),
      .s_timeout_link(slice_timeout_link),
      .s_timeout_line(slice_timeout_line),
      .s_poison_lost(slice_poison_lost),
      .s_poison_lost_line(slice_poison_lost_line),
      .s_port_protocol(port_protocol),
      .s_port_poison(port_poison),
      .s_link_crc(link_crc_error),
      .s_link_replay(link_replay),
      .s_link_retrain(link_retrain),
      .s_link_down(evt_link_down),
      .s_link_contain(evt_link_contain),
      .s_link_poison(link_poison),
      .s_contain_core_mask(contain_core_mask),
      .s_mem_valid(mem_err_valid),
      .s_mem_line(mem_err_line),
      .s_mem_info(mem_err_info),
      .s_poison_valid(poison_err_valid),
      .s_poison_line(poison_err_line),
      .s_poison_info(poison_err_info),
      .m_evt_valid(evt_valid),
      .m_evt_line(evt_line),
      .m_evt_info(evt_info)
  );

  // registers

  kmr_ras #(
      .INFO_W(INFO_W)
  ) u_ras (
      .clk(clk),
      .rst(rst),
      .socket_id(socket_id),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .evt_valid(evt_valid),
      .evt_line(evt_line),
      .evt_info(evt_info),
      .sweep_done(sweep_done),
      .home_open(home_open),
      .link_up(layer_up),
      .link_down(layer_down),
      .cleanup_done(cleanup_done),
      .contain_core_set(slice_contain_core),
      .contain_core_mask(contain_core_mask),
      .contain_link(contained),
      .contain_link_timeout(contained_by_timeout),
      .contain_link_init(contained_by_init),
      .perf_lookup(slice_perf_lookup),
      .inject_done(|slice_inject_done),
      .cfg_timeout_core(cfg_timeout_core),
      .cfg_timeout_snoop(cfg_timeout_snoop),
      .cfg_timeout_req(cfg_timeout_req),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_retrain_timeout(cfg_retrain_timeout),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_hold(cfg_hold),
      .cfg_link_enable(cfg_link_enable),
      .cfg_inject_arm(cfg_inject_arm),
      .cfg_inject_target(cfg_inject_target),
      .cfg_inject_double(cfg_inject_double),
      .cfg_inject_slice(cfg_inject_slice),
      .cfg_inject_cluster(cfg_inject_cluster),
      .cfg_inject_bit(cfg_inject_bit)
  );

  // INJECT is armed only in the selected slice
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_inject
      localparam [`KMR_SLICE_W-1:0] SLICE_NUMBER = slice;

      assign slice_inject_arm[slice] = cfg_inject_arm & (cfg_inject_slice == SLICE_NUMBER);
    end
  endgenerate

  // The slice units have no TO_CORE or contained-core inputs yet, so these settings end here.
  wire unused_config;

  assign unused_config = ^{cfg_timeout_core, contain_core_mask};

endmodule
