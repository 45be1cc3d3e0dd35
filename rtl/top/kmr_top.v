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
  localparam MSG_W = `KMR_LMSG_W;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam TAG_W = `KMR_TAG_W;
  localparam SF_SET_W = `KMR_SF_SET_W;
  localparam INFO_W = 29;
  // errors of one class in a cycle, at most 320 (SF_CE or SF_UE, every way of every cluster)
  localparam EVENTS_W = 9;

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
  wire [CLUSTERS*`KMR_CORES-1:0] contain_core_mask;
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

  // slice streams to and from the link switch and the memory adapter, slice s at [s*W +: W]
  wire [SLICES*LINKS-1:0] s2l_req_valid;
  wire [SLICES*LINKS-1:0] s2l_req_ready;
  wire [SLICES*LINKS*MSG_W-1:0] s2l_req_msg;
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
  wire [SLICES*CLUSTERS*`KMR_SF_ERR_W-1:0] slice_sf_ce;
  wire [SLICES*CLUSTERS*`KMR_SF_ERR_W-1:0] slice_sf_ue;
  wire [SLICES*CLUSTERS*SF_SET_W-1:0] slice_sf_set;
  wire [SLICES*`KMR_DIR_ERR_W-1:0] slice_dir_ce;
  wire [SLICES*`KMR_DIR_ERR_W-1:0] slice_dir_ue;
  wire [SLICES*LINE_W-1:0] slice_dir_ce_line;
  wire [SLICES*LINE_W-1:0] slice_dir_ue_line;
  wire [SLICES*`KMR_SLICE_ERR_W-1:0] slice_protocol;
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
  wire [LINKS-1:0] slice_link_timeout;
  wire [LINKS-1:0] cleanup_done;
  wire [CLUSTERS*`KMR_CORES-1:0] slice_contain_core;
  wire inject_done;
  wire [CLUSTERS*`KMR_PORT_ERR_W-1:0] port_protocol;
  wire [SLICES-1:0] slice_poison_cluster;
  wire [SLICES*`KMR_CLUSTER_W-1:0] slice_poison_cluster_id;
  wire [SLICES*LINE_W-1:0] slice_poison_cluster_line;
  wire [SLICES*2-1:0] slice_poison_link;
  wire [SLICES*`KMR_LINK_W-1:0] slice_poison_link_id;
  wire [SLICES*LINE_W-1:0] slice_poison_link_line;

  // cluster ports and address slices
  kmr_top_slices u_slices (
      .clk(clk),
      .rst(rst),
      .socket_id(socket_id),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_hold(cfg_hold),
      .cfg_timeout_core(cfg_timeout_core),
      .cfg_timeout_snoop(cfg_timeout_snoop),
      .cfg_timeout_req(cfg_timeout_req),
      .cfg_inject_arm(cfg_inject_arm),
      .cfg_inject_target(cfg_inject_target),
      .cfg_inject_double(cfg_inject_double),
      .cfg_inject_slice(cfg_inject_slice),
      .cfg_inject_cluster(cfg_inject_cluster),
      .cfg_inject_bit(cfg_inject_bit),
      .contain_core_mask(contain_core_mask),
      .link_up(slice_link_up),
      .link_down(slice_link_down),
      .m_sweep_done(sweep_done),
      .m_home_open(home_open),
      .s_cl_req_valid(s_cl_req_valid),
      .s_cl_req_msg(s_cl_req_msg),
      .s_cl_req_credit(s_cl_req_credit),
      .s_cl_rsp_valid(s_cl_rsp_valid),
      .s_cl_rsp_msg(s_cl_rsp_msg),
      .s_cl_rsp_credit(s_cl_rsp_credit),
      .s_cl_dat_valid(s_cl_dat_valid),
      .s_cl_dat_msg(s_cl_dat_msg),
      .s_cl_dat_credit(s_cl_dat_credit),
      .m_cl_snp_valid(m_cl_snp_valid),
      .m_cl_snp_msg(m_cl_snp_msg),
      .m_cl_snp_credit(m_cl_snp_credit),
      .m_cl_rsp_valid(m_cl_rsp_valid),
      .m_cl_rsp_msg(m_cl_rsp_msg),
      .m_cl_rsp_credit(m_cl_rsp_credit),
      .m_cl_dat_valid(m_cl_dat_valid),
      .m_cl_dat_msg(m_cl_dat_msg),
      .m_cl_dat_credit(m_cl_dat_credit),
      .m_ln_req_valid(s2l_req_valid),
      .m_ln_req_ready(s2l_req_ready),
      .m_ln_req_msg(s2l_req_msg),
      .m_ln_snp_valid(s2l_snp_valid),
      .m_ln_snp_ready(s2l_snp_ready),
      .m_ln_snp_link(s2l_snp_link),
      .m_ln_snp_msg(s2l_snp_msg),
      .m_ln_rsp_valid(s2l_rsp_valid),
      .m_ln_rsp_ready(s2l_rsp_ready),
      .m_ln_rsp_link(s2l_rsp_link),
      .m_ln_rsp_msg(s2l_rsp_msg),
      .m_ln_dat_valid(s2l_dat_valid),
      .m_ln_dat_ready(s2l_dat_ready),
      .m_ln_dat_link(s2l_dat_link),
      .m_ln_dat_hdr(s2l_dat_hdr),
      .m_ln_dat_beat(s2l_dat_beat),
      .s_ln_req_valid(l2s_req_valid),
      .s_ln_req_ready(l2s_req_ready),
      .s_ln_req_link(l2s_req_link),
      .s_ln_req_msg(l2s_req_msg),
      .s_ln_snp_valid(l2s_snp_valid),
      .s_ln_snp_ready(l2s_snp_ready),
      .s_ln_snp_link(l2s_snp_link),
      .s_ln_snp_msg(l2s_snp_msg),
      .s_ln_rsp_valid(l2s_rsp_valid),
      .s_ln_rsp_ready(l2s_rsp_ready),
      .s_ln_rsp_link(l2s_rsp_link),
      .s_ln_rsp_msg(l2s_rsp_msg),
      .s_ln_dat_valid(l2s_dat_valid),
      .s_ln_dat_ready(l2s_dat_ready),
      .s_ln_dat_link(l2s_dat_link),
      .s_ln_dat_hdr(l2s_dat_hdr),
      .s_ln_dat_beat(l2s_dat_beat),
      .m_mem_rd_valid(mem_rd_valid),
      .m_mem_rd_ready(mem_rd_ready),
      .m_mem_rd_tag(mem_rd_tag),
      .m_mem_rd_line(mem_rd_line),
      .m_mem_wr_valid(mem_wr_valid),
      .m_mem_wr_ready(mem_wr_ready),
      .m_mem_wr_tag(mem_wr_tag),
      .m_mem_wr_line(mem_wr_line),
      .m_mem_wr_data(mem_wr_data),
      .m_mem_wr_poison(mem_wr_poison),
      .s_mem_rdata_valid(mem_rdata_valid),
      .s_mem_rdata_tag(mem_rdata_tag),
      .s_mem_rdata_beat(mem_rdata_beat),
      .s_mem_rdata_data(mem_rdata_data),
      .s_mem_rdata_poison(mem_rdata_poison),
      .s_mem_wresp_valid(mem_wresp_valid),
      .s_mem_wresp_tag(mem_wresp_tag),
      .s_mem_wresp_err(mem_wresp_err),
      .m_err_sf_ce(slice_sf_ce),
      .m_err_sf_ue(slice_sf_ue),
      .m_err_sf_set(slice_sf_set),
      .m_err_dir_ce(slice_dir_ce),
      .m_err_dir_ue(slice_dir_ue),
      .m_err_dir_ce_line(slice_dir_ce_line),
      .m_err_dir_ue_line(slice_dir_ue_line),
      .m_err_slice_protocol(slice_protocol),
      .m_err_port_protocol(port_protocol),
      .m_perf_lookup(slice_perf_lookup),
      .m_err_timeout(slice_timeout),
      .m_err_timeout_level(slice_timeout_level),
      .m_err_timeout_cluster(slice_timeout_cluster),
      .m_err_timeout_core(slice_timeout_core),
      .m_err_timeout_link(slice_timeout_link),
      .m_err_timeout_line(slice_timeout_line),
      .m_err_poison_lost(slice_poison_lost),
      .m_err_poison_lost_line(slice_poison_lost_line),
      .m_err_poison_cluster(slice_poison_cluster),
      .m_err_poison_cluster_id(slice_poison_cluster_id),
      .m_err_poison_cluster_line(slice_poison_cluster_line),
      .m_err_poison_link(slice_poison_link),
      .m_err_poison_link_id(slice_poison_link_id),
      .m_err_poison_link_line(slice_poison_link_line),
      .m_link_timeout(slice_link_timeout),
      .m_cleanup_done(cleanup_done),
      .m_contain_core(slice_contain_core),
      .m_inject_done(inject_done)
  );

  // link switch and link layers
  wire [LINKS-1:0] link_crc_error;
  wire [LINKS-1:0] link_replay;
  wire [LINKS-1:0] link_retrain;

  kmr_top_links u_links (
      .clk(clk),
      .rst(rst),
      .sweep_done(sweep_done),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_retrain_timeout(cfg_retrain_timeout),
      .s_contain(link_contain),
      .m_layer_up(layer_up),
      .m_layer_down(layer_down),
      .m_slice_link_down(slice_link_down),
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
      .m_phy_tx_valid(m_phy_tx_valid),
      .m_phy_tx_flit(m_phy_tx_flit),
      .s_phy_rx_valid(s_phy_rx_valid),
      .s_phy_rx_flit(s_phy_rx_flit),
      .s_phy_ready(s_phy_ready),
      .m_phy_retrain_req(m_phy_retrain_req),
      .s_phy_retrain_done(s_phy_retrain_done),
      .s_phy_retrain_ok(s_phy_retrain_ok),
      .m_evt_crc_error(link_crc_error),
      .m_evt_replay(link_replay),
      .m_evt_retrain(link_retrain)
  );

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
  wire [EVENTS_W-1:0] mem_err_count;
  wire [  LINE_W-1:0] mem_err_line;
  wire [  INFO_W-1:0] mem_err_info;
  wire [EVENTS_W-1:0] poison_err_count;
  wire [  LINE_W-1:0] poison_err_line;
  wire [  INFO_W-1:0] poison_err_info;

  kmr_mem #(
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W)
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
      .err_mem_count(mem_err_count),
      .err_mem_line(mem_err_line),
      .err_mem_info(mem_err_info),
      .err_poison_count(poison_err_count),
      .err_poison_line(poison_err_line),
      .err_poison_info(poison_err_info)
  );

  // error events, merged per class
  wire [`KMR_ERR_CLASSES*EVENTS_W-1:0] evt_count;
  wire [  `KMR_ERR_CLASSES*LINE_W-1:0] evt_line;
  wire [  `KMR_ERR_CLASSES*INFO_W-1:0] evt_info;

  kmr_top_events #(
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W)
  ) u_events (
      .clk(clk),
      .rst(rst),
      .s_sf_ce(slice_sf_ce),
      .s_sf_ue(slice_sf_ue),
      .s_sf_set(slice_sf_set),
      .s_dir_ce(slice_dir_ce),
      .s_dir_ue(slice_dir_ue),
      .s_dir_ce_line(slice_dir_ce_line),
      .s_dir_ue_line(slice_dir_ue_line),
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
      .s_slice_poison_cluster(slice_poison_cluster),
      .s_slice_poison_cluster_id(slice_poison_cluster_id),
      .s_slice_poison_cluster_line(slice_poison_cluster_line),
      .s_slice_poison_link(slice_poison_link),
      .s_slice_poison_link_id(slice_poison_link_id),
      .s_slice_poison_link_line(slice_poison_link_line),
      .s_link_crc(link_crc_error),
      .s_link_replay(link_replay),
      .s_link_retrain(link_retrain),
      .s_link_down(evt_link_down),
      .s_link_contain(evt_link_contain),
      .s_contain_core_mask(contain_core_mask),
      .s_mem_count(mem_err_count),
      .s_mem_line(mem_err_line),
      .s_mem_info(mem_err_info),
      .s_poison_count(poison_err_count),
      .s_poison_line(poison_err_line),
      .s_poison_info(poison_err_info),
      .m_evt_count(evt_count),
      .m_evt_line(evt_line),
      .m_evt_info(evt_info)
  );

  // registers

  kmr_ras #(
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W)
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
      .evt_count(evt_count),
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
      .inject_done(inject_done),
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

endmodule
