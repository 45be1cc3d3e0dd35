`include "kmr_defs.vh"

module kmr_top_slices (
    input clk,
    input rst,
    input [`KMR_SOCKET_W-1:0] socket_id,

    // configuration and containment
    input [23:0] cfg_scrub_interval,
    input [15:0] cfg_hold,
    input [23:0] cfg_timeout_core,
    input [23:0] cfg_timeout_snoop,
    input [23:0] cfg_timeout_req,
    input cfg_inject_arm,
    input cfg_inject_target,
    input cfg_inject_double,
    input [`KMR_SLICE_W-1:0] cfg_inject_slice,
    input [`KMR_CLUSTER_W-1:0] cfg_inject_cluster,
    input [5:0] cfg_inject_bit,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] contain_core_mask,
    input [`KMR_LINKS-1:0] link_up,
    input [`KMR_LINKS-1:0] link_down,
    output m_sweep_done,
    output m_home_open,

    // cluster ports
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

    // link switch, slice s at [s*W +: W], and the requests of slice s for link k at
    // [(s*LINKS + k)*W +: W]
    output [`KMR_SLICES*`KMR_LINKS-1:0] m_ln_req_valid,
    input [`KMR_SLICES*`KMR_LINKS-1:0] m_ln_req_ready,
    output [`KMR_SLICES*`KMR_LINKS*`KMR_LMSG_W-1:0] m_ln_req_msg,
    output [`KMR_SLICES-1:0] m_ln_snp_valid,
    input [`KMR_SLICES-1:0] m_ln_snp_ready,
    output [`KMR_SLICES*`KMR_LINK_W-1:0] m_ln_snp_link,
    output [`KMR_SLICES*`KMR_LMSG_W-1:0] m_ln_snp_msg,
    output [`KMR_SLICES-1:0] m_ln_rsp_valid,
    input [`KMR_SLICES-1:0] m_ln_rsp_ready,
    output [`KMR_SLICES*`KMR_LINK_W-1:0] m_ln_rsp_link,
    output [`KMR_SLICES*`KMR_LMSG_W-1:0] m_ln_rsp_msg,
    output [`KMR_SLICES-1:0] m_ln_dat_valid,
    input [`KMR_SLICES-1:0] m_ln_dat_ready,
    output [`KMR_SLICES*`KMR_LINK_W-1:0] m_ln_dat_link,
    output [`KMR_SLICES*`KMR_LDAT_HDR_W-1:0] m_ln_dat_hdr,
    output [`KMR_SLICES*`KMR_BEAT_W-1:0] m_ln_dat_beat,
    input [`KMR_SLICES-1:0] s_ln_req_valid,
    output [`KMR_SLICES-1:0] s_ln_req_ready,
    input [`KMR_SLICES*`KMR_LINK_W-1:0] s_ln_req_link,
    input [`KMR_SLICES*`KMR_LMSG_W-1:0] s_ln_req_msg,
    input [`KMR_SLICES-1:0] s_ln_snp_valid,
    output [`KMR_SLICES-1:0] s_ln_snp_ready,
    input [`KMR_SLICES*`KMR_LINK_W-1:0] s_ln_snp_link,
    input [`KMR_SLICES*`KMR_LMSG_W-1:0] s_ln_snp_msg,
    input [`KMR_SLICES-1:0] s_ln_rsp_valid,
    output [`KMR_SLICES-1:0] s_ln_rsp_ready,
    input [`KMR_SLICES*`KMR_LINK_W-1:0] s_ln_rsp_link,
    input [`KMR_SLICES*`KMR_LMSG_W-1:0] s_ln_rsp_msg,
    input [`KMR_SLICES-1:0] s_ln_dat_valid,
    output [`KMR_SLICES-1:0] s_ln_dat_ready,
    input [`KMR_SLICES*`KMR_LINK_W-1:0] s_ln_dat_link,
    input [`KMR_SLICES*`KMR_LDAT_HDR_W-1:0] s_ln_dat_hdr,
    input [`KMR_SLICES*`KMR_BEAT_W-1:0] s_ln_dat_beat,

    // memory adapter, slice s at [s*W +: W]
    output [`KMR_SLICES-1:0] m_mem_rd_valid,
    input [`KMR_SLICES-1:0] m_mem_rd_ready,
    output [`KMR_SLICES*`KMR_TAG_W-1:0] m_mem_rd_tag,
    output [`KMR_SLICES*`KMR_LINE_W-1:0] m_mem_rd_line,
    output [`KMR_SLICES-1:0] m_mem_wr_valid,
    input [`KMR_SLICES-1:0] m_mem_wr_ready,
    output [`KMR_SLICES*`KMR_TAG_W-1:0] m_mem_wr_tag,
    output [`KMR_SLICES*`KMR_LINE_W-1:0] m_mem_wr_line,
    output [`KMR_SLICES*2*`KMR_BEAT_W-1:0] m_mem_wr_data,
    output [`KMR_SLICES*2-1:0] m_mem_wr_poison,
    input [`KMR_SLICES-1:0] s_mem_rdata_valid,
    input [`KMR_SLICES*`KMR_TAG_W-1:0] s_mem_rdata_tag,
    input [`KMR_SLICES-1:0] s_mem_rdata_beat,
    input [`KMR_SLICES*`KMR_BEAT_W-1:0] s_mem_rdata_data,
    input [`KMR_SLICES-1:0] s_mem_rdata_poison,
    input [`KMR_SLICES-1:0] s_mem_wresp_valid,
    input [`KMR_SLICES*`KMR_TAG_W-1:0] s_mem_wresp_tag,
    input [`KMR_SLICES-1:0] s_mem_wresp_err,

    // events, cluster c of slice s at [(4s+c)*W +: W]
    output [`KMR_SLICES*`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] m_err_sf_ce,
    output [`KMR_SLICES*`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] m_err_sf_ue,
    output [`KMR_SLICES*`KMR_CLUSTERS*`KMR_SF_SET_W-1:0] m_err_sf_set,
    output [`KMR_SLICES*`KMR_DIR_ERR_W-1:0] m_err_dir_ce,
    output [`KMR_SLICES*`KMR_DIR_ERR_W-1:0] m_err_dir_ue,
    output [`KMR_SLICES*`KMR_LINE_W-1:0] m_err_dir_ce_line,
    output [`KMR_SLICES*`KMR_LINE_W-1:0] m_err_dir_ue_line,
    output [`KMR_SLICES*`KMR_SLICE_ERR_W-1:0] m_err_slice_protocol,
    output [`KMR_CLUSTERS*`KMR_PORT_ERR_W-1:0] m_err_port_protocol,
    output [`KMR_SLICES*`KMR_CLUSTERS-1:0] m_perf_lookup,
    output [`KMR_SLICES-1:0] m_err_timeout,
    output [`KMR_SLICES*2-1:0] m_err_timeout_level,
    output [`KMR_SLICES*`KMR_CLUSTER_W-1:0] m_err_timeout_cluster,
    output [`KMR_SLICES*`KMR_CORE_W-1:0] m_err_timeout_core,
    output [`KMR_SLICES*`KMR_LINK_W-1:0] m_err_timeout_link,
    output [`KMR_SLICES*`KMR_LINE_W-1:0] m_err_timeout_line,
    output [`KMR_SLICES-1:0] m_err_poison_lost,
    output [`KMR_SLICES*`KMR_LINE_W-1:0] m_err_poison_lost_line,
    output [`KMR_SLICES-1:0] m_err_poison_cluster,
    output [`KMR_SLICES*`KMR_CLUSTER_W-1:0] m_err_poison_cluster_id,
    output [`KMR_SLICES*`KMR_LINE_W-1:0] m_err_poison_cluster_line,
    output [`KMR_SLICES*2-1:0] m_err_poison_link,
    output [`KMR_SLICES*`KMR_LINK_W-1:0] m_err_poison_link_id,
    output [`KMR_SLICES*`KMR_LINE_W-1:0] m_err_poison_link_line,

    // reports merged over the slices
    output [`KMR_LINKS-1:0] m_link_timeout,
    output [`KMR_LINKS-1:0] m_cleanup_done,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_contain_core,
    output m_inject_done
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
  localparam SF_SET_W = `KMR_SF_SET_W;
  localparam SF_ERR_W = `KMR_SF_ERR_W;
  localparam DIR_ERR_W = `KMR_DIR_ERR_W;
  localparam SLICE_ERR_W = `KMR_SLICE_ERR_W;

  wire [SLICES-1:0] slice_init_done;
  wire [SLICES-1:0] slice_home_open;
  wire sweep_done;

  // the bridge is initialized once every slice has finished its sweep
  assign sweep_done   = &slice_init_done;
  assign m_sweep_done = sweep_done;
  assign m_home_open  = &slice_home_open;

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
          .contain_core_mask(contain_core_mask[port*`KMR_CORES+:`KMR_CORES]),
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
          .err_protocol(m_err_port_protocol[port*`KMR_PORT_ERR_W+:`KMR_PORT_ERR_W])
      );
    end
  endgenerate

  // slice reports
  wire [SLICES*LINKS-1:0] slice_contain_link;
  wire [SLICES*LINKS-1:0] slice_cleanup_done;
  wire [SLICES-1:0] slice_inject_arm;
  wire [SLICES-1:0] slice_inject_done;
  wire [SLICES*CLUSTERS*`KMR_CORES-1:0] slice_contain_core;

  // a link is contained when any slice times out on it, and cleaned up when every slice has
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_link_report
      wire [SLICES-1:0] timed_out;
      wire [SLICES-1:0] cleaned;

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_timed_out
        assign timed_out[slice] = slice_contain_link[slice*LINKS+link];
        assign cleaned[slice]   = slice_cleanup_done[slice*LINKS+link];
      end

      assign m_link_timeout[link] = |timed_out;
      assign m_cleanup_done[link] = &cleaned;
    end
  endgenerate

  // cores that any slice asks to contain
  reg [CLUSTERS*`KMR_CORES-1:0] contain_core;

  always @* begin : b_contain_core
    integer index;

    contain_core = {CLUSTERS * `KMR_CORES{1'b0}};
    for (index = 0; index < SLICES; index = index + 1) begin
      contain_core = contain_core | slice_contain_core[index*CLUSTERS*`KMR_CORES+:CLUSTERS*`KMR_CORES];
    end
  end

  assign m_contain_core = contain_core;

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
          .link_up(link_up),
          .link_down(link_down),
          .cfg_timeout_snoop(cfg_timeout_snoop),
          .cfg_timeout_req(cfg_timeout_req),
          .cfg_timeout_core(cfg_timeout_core),
          .contain_core_mask(contain_core_mask),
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
          .m_ln_req_valid(m_ln_req_valid[slice*LINKS+:LINKS]),
          .m_ln_req_ready(m_ln_req_ready[slice*LINKS+:LINKS]),
          .m_ln_req_msg(m_ln_req_msg[slice*LINKS*MSG_W+:LINKS*MSG_W]),
          .m_ln_snp_valid(m_ln_snp_valid[slice]),
          .m_ln_snp_ready(m_ln_snp_ready[slice]),
          .m_ln_snp_link(m_ln_snp_link[slice*LINK_W+:LINK_W]),
          .m_ln_snp_msg(m_ln_snp_msg[slice*MSG_W+:MSG_W]),
          .m_ln_rsp_valid(m_ln_rsp_valid[slice]),
          .m_ln_rsp_ready(m_ln_rsp_ready[slice]),
          .m_ln_rsp_link(m_ln_rsp_link[slice*LINK_W+:LINK_W]),
          .m_ln_rsp_msg(m_ln_rsp_msg[slice*MSG_W+:MSG_W]),
          .m_ln_dat_valid(m_ln_dat_valid[slice]),
          .m_ln_dat_ready(m_ln_dat_ready[slice]),
          .m_ln_dat_link(m_ln_dat_link[slice*LINK_W+:LINK_W]),
          .m_ln_dat_hdr(m_ln_dat_hdr[slice*HDR_W+:HDR_W]),
          .m_ln_dat_beat(m_ln_dat_beat[slice*BEAT_W+:BEAT_W]),
          .s_ln_req_valid(s_ln_req_valid[slice]),
          .s_ln_req_ready(s_ln_req_ready[slice]),
          .s_ln_req_link(s_ln_req_link[slice*LINK_W+:LINK_W]),
          .s_ln_req_msg(s_ln_req_msg[slice*MSG_W+:MSG_W]),
          .s_ln_snp_valid(s_ln_snp_valid[slice]),
          .s_ln_snp_ready(s_ln_snp_ready[slice]),
          .s_ln_snp_link(s_ln_snp_link[slice*LINK_W+:LINK_W]),
          .s_ln_snp_msg(s_ln_snp_msg[slice*MSG_W+:MSG_W]),
          .s_ln_rsp_valid(s_ln_rsp_valid[slice]),
          .s_ln_rsp_ready(s_ln_rsp_ready[slice]),
          .s_ln_rsp_link(s_ln_rsp_link[slice*LINK_W+:LINK_W]),
          .s_ln_rsp_msg(s_ln_rsp_msg[slice*MSG_W+:MSG_W]),
          .s_ln_dat_valid(s_ln_dat_valid[slice]),
          .s_ln_dat_ready(s_ln_dat_ready[slice]),
          .s_ln_dat_link(s_ln_dat_link[slice*LINK_W+:LINK_W]),
          .s_ln_dat_hdr(s_ln_dat_hdr[slice*HDR_W+:HDR_W]),
          .s_ln_dat_beat(s_ln_dat_beat[slice*BEAT_W+:BEAT_W]),
          .m_mem_rd_valid(m_mem_rd_valid[slice]),
          .m_mem_rd_ready(m_mem_rd_ready[slice]),
          .m_mem_rd_tag(m_mem_rd_tag[slice*TAG_W+:TAG_W]),
          .m_mem_rd_line(m_mem_rd_line[slice*LINE_W+:LINE_W]),
          .m_mem_wr_valid(m_mem_wr_valid[slice]),
          .m_mem_wr_ready(m_mem_wr_ready[slice]),
          .m_mem_wr_tag(m_mem_wr_tag[slice*TAG_W+:TAG_W]),
          .m_mem_wr_line(m_mem_wr_line[slice*LINE_W+:LINE_W]),
          .m_mem_wr_data(m_mem_wr_data[slice*2*BEAT_W+:2*BEAT_W]),
          .m_mem_wr_poison(m_mem_wr_poison[slice*2+:2]),
          .s_mem_rdata_valid(s_mem_rdata_valid[slice]),
          .s_mem_rdata_tag(s_mem_rdata_tag[slice*TAG_W+:TAG_W]),
          .s_mem_rdata_beat(s_mem_rdata_beat[slice]),
          .s_mem_rdata_data(s_mem_rdata_data[slice*BEAT_W+:BEAT_W]),
          .s_mem_rdata_poison(s_mem_rdata_poison[slice]),
          .s_mem_wresp_valid(s_mem_wresp_valid[slice]),
          .s_mem_wresp_tag(s_mem_wresp_tag[slice*TAG_W+:TAG_W]),
          .s_mem_wresp_err(s_mem_wresp_err[slice]),
          .m_err_sf_ce(m_err_sf_ce[LOW*SF_ERR_W+:CLUSTERS*SF_ERR_W]),
          .m_err_sf_ue(m_err_sf_ue[LOW*SF_ERR_W+:CLUSTERS*SF_ERR_W]),
          .m_err_sf_set(m_err_sf_set[LOW*SF_SET_W+:CLUSTERS*SF_SET_W]),
          .m_err_dir_ce(m_err_dir_ce[slice*DIR_ERR_W+:DIR_ERR_W]),
          .m_err_dir_ue(m_err_dir_ue[slice*DIR_ERR_W+:DIR_ERR_W]),
          .m_err_dir_ce_line(m_err_dir_ce_line[slice*LINE_W+:LINE_W]),
          .m_err_dir_ue_line(m_err_dir_ue_line[slice*LINE_W+:LINE_W]),
          .m_err_protocol(m_err_slice_protocol[slice*SLICE_ERR_W+:SLICE_ERR_W]),
          .m_perf_lookup(m_perf_lookup[LOW+:CLUSTERS]),
          .m_contain_link(slice_contain_link[slice*LINKS+:LINKS]),
          .m_contain_core(slice_contain_core[slice*CLUSTERS*`KMR_CORES+:CLUSTERS*`KMR_CORES]),
          .m_err_timeout(m_err_timeout[slice]),
          .m_err_timeout_level(m_err_timeout_level[slice*2+:2]),
          .m_err_timeout_cluster(m_err_timeout_cluster[slice*`KMR_CLUSTER_W+:`KMR_CLUSTER_W]),
          .m_err_timeout_core(m_err_timeout_core[slice*`KMR_CORE_W+:`KMR_CORE_W]),
          .m_err_timeout_link(m_err_timeout_link[slice*LINK_W+:LINK_W]),
          .m_err_timeout_line(m_err_timeout_line[slice*LINE_W+:LINE_W]),
          .m_err_poison_lost(m_err_poison_lost[slice]),
          .m_err_poison_lost_line(m_err_poison_lost_line[slice*LINE_W+:LINE_W]),
          .m_err_poison_cluster(m_err_poison_cluster[slice]),
          .m_err_poison_cluster_id(m_err_poison_cluster_id[slice*`KMR_CLUSTER_W+:`KMR_CLUSTER_W]),
          .m_err_poison_cluster_line(m_err_poison_cluster_line[slice*LINE_W+:LINE_W]),
          .m_err_poison_link(m_err_poison_link[slice*2+:2]),
          .m_err_poison_link_id(m_err_poison_link_id[slice*LINK_W+:LINK_W]),
          .m_err_poison_link_line(m_err_poison_link_line[slice*LINE_W+:LINE_W]),
          .m_cleanup_done(slice_cleanup_done[slice*LINKS+:LINKS]),
          .m_inject_done(slice_inject_done[slice])
      );
    end
  endgenerate

  // INJECT is armed only in the selected slice
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_inject
      localparam [`KMR_SLICE_W-1:0] SLICE_NUMBER = slice;

      assign slice_inject_arm[slice] = cfg_inject_arm & (cfg_inject_slice == SLICE_NUMBER);
    end
  endgenerate

  assign m_inject_done = |slice_inject_done;

endmodule
