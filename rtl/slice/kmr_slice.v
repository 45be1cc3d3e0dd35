`include "kmr_defs.vh"

module kmr_slice (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_SOCKET_W-1:0] socket_id,
    input [23:0] cfg_scrub_interval,
    input [15:0] cfg_hold,
    input [`KMR_LINKS-1:0] link_up,
    input [`KMR_LINKS-1:0] link_down,
    input [23:0] cfg_timeout_snoop,
    input [23:0] cfg_timeout_req,
    input cfg_inject_arm,
    input cfg_inject_target,
    input cfg_inject_double,
    input [`KMR_CLUSTER_W-1:0] cfg_inject_cluster,
    input [5:0] cfg_inject_bit,
    input [23:0] cfg_timeout_core,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] contain_core_mask,
    output m_init_done,
    output m_home_open,

    // cluster ports (same as kmr_engine's s_cl_*/m_cl_* ports)
    input [`KMR_CLUSTERS-1:0] s_cl_req_valid,
    output [`KMR_CLUSTERS-1:0] s_cl_req_ready,
    input [`KMR_CLUSTERS*`KMR_CREQ_W-1:0] s_cl_req_msg,
    input [`KMR_CLUSTERS-1:0] s_cl_rsp_valid,
    output [`KMR_CLUSTERS-1:0] s_cl_rsp_ready,
    input [`KMR_CLUSTERS*`KMR_CRSPU_W-1:0] s_cl_rsp_msg,
    input [`KMR_CLUSTERS-1:0] s_cl_dat_valid,
    output [`KMR_CLUSTERS-1:0] s_cl_dat_ready,
    input [`KMR_CLUSTERS*`KMR_CDATU_W-1:0] s_cl_dat_msg,
    output [`KMR_CLUSTERS-1:0] m_cl_snp_valid,
    input [`KMR_CLUSTERS-1:0] m_cl_snp_ready,
    output [`KMR_CLUSTERS*`KMR_CSNP_W-1:0] m_cl_snp_msg,
    output [`KMR_CLUSTERS-1:0] m_cl_rsp_valid,
    input [`KMR_CLUSTERS-1:0] m_cl_rsp_ready,
    output [`KMR_CLUSTERS*`KMR_CRSPD_W-1:0] m_cl_rsp_msg,
    output [`KMR_CLUSTERS-1:0] m_cl_dat_valid,
    input [`KMR_CLUSTERS-1:0] m_cl_dat_ready,
    output [`KMR_CLUSTERS*`KMR_CDATD_W-1:0] m_cl_dat_msg,
    output [`KMR_CLUSTERS-1:0] m_cl_done_valid,
    output [`KMR_CLUSTERS*`KMR_REQID_W-1:0] m_cl_done_reqid,

    // link switch, this slice's streams (links 0-2 only), requests on one stream per link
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

    // memory (same as kmr_home's m_mem_*/s_mem_* ports)
    output m_mem_rd_valid,
    input m_mem_rd_ready,
    output [`KMR_TAG_W-1:0] m_mem_rd_tag,
    output [`KMR_LINE_W-1:0] m_mem_rd_line,
    output m_mem_wr_valid,
    input m_mem_wr_ready,
    output [`KMR_TAG_W-1:0] m_mem_wr_tag,
    output [`KMR_LINE_W-1:0] m_mem_wr_line,
    output [2*`KMR_BEAT_W-1:0] m_mem_wr_data,
    output [1:0] m_mem_wr_poison,
    input s_mem_rdata_valid,
    input [`KMR_TAG_W-1:0] s_mem_rdata_tag,
    input s_mem_rdata_beat,
    input [`KMR_BEAT_W-1:0] s_mem_rdata_data,
    input s_mem_rdata_poison,
    input s_mem_wresp_valid,
    input [`KMR_TAG_W-1:0] s_mem_wresp_tag,
    input s_mem_wresp_err,

    // RAS events, one-cycle pulses
    output [`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] m_err_sf_ce,
    output [`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] m_err_sf_ue,
    output [`KMR_CLUSTERS*`KMR_SF_SET_W-1:0] m_err_sf_set,
    output [`KMR_DIR_ERR_W-1:0] m_err_dir_ce,
    output [`KMR_DIR_ERR_W-1:0] m_err_dir_ue,
    output [`KMR_LINE_W-1:0] m_err_dir_ce_line,
    output [`KMR_LINE_W-1:0] m_err_dir_ue_line,
    output [`KMR_SLICE_ERR_W-1:0] m_err_protocol,
    output [`KMR_CLUSTERS-1:0] m_perf_lookup,

    // timeouts, lost data and the home's clean-up of contained links
    output [`KMR_LINKS-1:0] m_contain_link,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_contain_core,
    output m_err_timeout,
    output [1:0] m_err_timeout_level,
    output [`KMR_LINK_W-1:0] m_err_timeout_link,
    output [`KMR_CLUSTER_W-1:0] m_err_timeout_cluster,
    output [`KMR_CORE_W-1:0] m_err_timeout_core,
    output [`KMR_LINE_W-1:0] m_err_timeout_line,
    output m_err_poison_lost,
    output [`KMR_LINE_W-1:0] m_err_poison_lost_line,
    output m_err_poison_cluster,
    output [`KMR_CLUSTER_W-1:0] m_err_poison_cluster_id,
    output [`KMR_LINE_W-1:0] m_err_poison_cluster_line,
    output [1:0] m_err_poison_link,
    output [`KMR_LINK_W-1:0] m_err_poison_link_id,
    output [`KMR_LINE_W-1:0] m_err_poison_link_line,
    output [`KMR_LINKS-1:0] m_cleanup_done,
    output m_inject_done
);

  localparam LINK_W = `KMR_LINK_W;
  localparam MSG_W = `KMR_LMSG_W;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam WB_INDEX_W = $clog2(`KMR_WB_ENTRIES);
  localparam LINKS = `KMR_LINKS;
  localparam LINE_W = `KMR_LINE_W;

  // engine to remote side
  wire esc_valid;
  wire esc_ready;
  wire [`KMR_ENTRY_W-1:0] esc_index;
  wire [`KMR_LINE_W-1:0] esc_line;
  wire esc_unique;
  wire upgrade_valid;
  wire [`KMR_ENTRY_W-1:0] upgrade_index;
  wire upgrade_unique;
  wire grant_valid;
  wire grant_ready;
  wire [`KMR_ENTRY_W-1:0] grant_index;
  wire [1:0] grant_state;
  wire grant_err;
  wire grant_beat;
  wire [BEAT_W-1:0] grant_data;
  wire grant_poison;
  wire ack_valid;
  wire ack_ready;
  wire [`KMR_ENTRY_W-1:0] ack_index;
  wire wb_valid;
  wire wb_ready;
  wire [`KMR_LINE_W-1:0] wb_line;
  wire wb_beat;
  wire [BEAT_W-1:0] wb_data;
  wire wb_poison;
  wire wb_room;
  wire evict_valid;
  wire evict_ready;
  wire [`KMR_LINE_W-1:0] evict_line;
  wire [`KMR_LINE_W-1:0] wbq_line;
  wire wbq_hit;
  wire [WB_INDEX_W-1:0] wbq_index;
  wire wbsnp_valid;
  wire wbsnp_ready;
  wire [WB_INDEX_W-1:0] wbsnp_index;
  wire [LINK_W-1:0] wbsnp_link;
  wire [`KMR_TAG_W-1:0] wbsnp_tag;
  wire [`KMR_TAG_W-1:0] wbsnp_src_tag;

  // engine to home
  wire dir_scrub_valid;
  wire [`KMR_DIR_SET_W-1:0] dir_scrub_set;
  wire engine_init_done;
  wire home_init_done;
  wire [`KMR_ENGINE_ERR_SOURCES-1:0] engine_protocol;
  wire [`KMR_REMOTE_ERR_SOURCES-1:0] remote_protocol;
  wire [LINKS-1:0] remote_contain;
  wire remote_timeout_valid;
  wire remote_timeout_ready;
  wire [LINK_W-1:0] remote_timeout_link;
  wire [LINE_W-1:0] remote_timeout_line;
  wire remote_lost_valid;
  wire remote_lost_ready;
  wire [LINE_W-1:0] remote_lost_line;
  wire [LINKS-1:0] home_contain;
  wire home_timeout_valid;
  wire home_timeout_ready;
  wire [LINK_W-1:0] home_timeout_link;
  wire [LINE_W-1:0] home_timeout_line;
  wire home_lost_valid;
  wire home_inject_done;
  wire engine_inject_done;
  wire [LINE_W-1:0] home_lost_line;
  wire [`KMR_HOME_ERR_SOURCES-1:0] home_protocol;
  wire engine_poison;
  wire [LINK_W-1:0] engine_poison_link;
  wire [LINE_W-1:0] engine_poison_line;
  wire home_poison;
  wire [LINK_W-1:0] home_poison_link;
  wire [LINE_W-1:0] home_poison_line;

  // link-format streams of the units
  wire engine_snp_valid;
  wire engine_snp_ready;
  wire [LINK_W-1:0] engine_snp_link;
  wire [MSG_W-1:0] engine_snp_msg;
  wire engine_rsp_valid;
  wire engine_rsp_ready;
  wire [LINK_W-1:0] engine_rsp_link;
  wire [MSG_W-1:0] engine_rsp_msg;
  wire engine_dat_valid;
  wire engine_dat_ready;
  wire [LINK_W-1:0] engine_dat_link;
  wire [HDR_W-1:0] engine_dat_hdr;
  wire [BEAT_W-1:0] engine_dat_beat;

  wire [LINKS:0] remote_req_valid;
  wire [LINKS:0] remote_req_ready;
  wire [(LINKS+1)*MSG_W-1:0] remote_req_msg;
  wire remote_rsp_valid;
  wire remote_rsp_ready;
  wire [LINK_W-1:0] remote_rsp_link;
  wire [MSG_W-1:0] remote_rsp_msg;
  wire remote_dat_valid;
  wire remote_dat_ready;
  wire [LINK_W-1:0] remote_dat_link;
  wire [HDR_W-1:0] remote_dat_hdr;
  wire [BEAT_W-1:0] remote_dat_beat;
  wire remote_in_rsp_valid;
  wire remote_in_rsp_ready;
  wire [LINK_W-1:0] remote_in_rsp_link;
  wire [MSG_W-1:0] remote_in_rsp_msg;
  wire remote_in_dat_valid;
  wire remote_in_dat_ready;
  wire [LINK_W-1:0] remote_in_dat_link;
  wire [HDR_W-1:0] remote_in_dat_hdr;
  wire [BEAT_W-1:0] remote_in_dat_beat;

  wire home_req_valid;
  wire home_req_ready;
  wire [LINK_W-1:0] home_req_link;
  wire [MSG_W-1:0] home_req_msg;
  wire home_in_rsp_valid;
  wire home_in_rsp_ready;
  wire [LINK_W-1:0] home_in_rsp_link;
  wire [MSG_W-1:0] home_in_rsp_msg;
  wire home_in_dat_valid;
  wire home_in_dat_ready;
  wire [LINK_W-1:0] home_in_dat_link;
  wire [HDR_W-1:0] home_in_dat_hdr;
  wire [BEAT_W-1:0] home_in_dat_beat;
  wire home_snp_valid;
  wire home_snp_ready;
  wire [LINK_W-1:0] home_snp_link;
  wire [MSG_W-1:0] home_snp_msg;
  wire home_rsp_valid;
  wire home_rsp_ready;
  wire [LINK_W-1:0] home_rsp_link;
  wire [MSG_W-1:0] home_rsp_msg;
  wire home_dat_valid;
  wire home_dat_ready;
  wire [LINK_W-1:0] home_dat_link;
  wire [HDR_W-1:0] home_dat_hdr;
  wire [BEAT_W-1:0] home_dat_beat;

  // core timeouts and lost data of contained cores
  wire engine_timeout_valid;
  wire engine_timeout_ready;
  wire [`KMR_CLUSTER_W-1:0] engine_timeout_cluster;
  wire [`KMR_CORE_W-1:0] engine_timeout_core;
  wire [LINE_W-1:0] engine_timeout_line;
  wire engine_lost_valid;
  wire engine_lost_ready;
  wire [LINE_W-1:0] engine_lost_line;

  // units
  kmr_engine u_engine (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .socket_id(socket_id),
      .cfg_scrub_interval(cfg_scrub_interval),
      .link_down(link_down),
      .cfg_inject_arm(cfg_inject_arm & ~cfg_inject_target),
      .cfg_inject_cluster(cfg_inject_cluster),
      .cfg_inject_bit(cfg_inject_bit),
      .cfg_inject_double(cfg_inject_double),
      .cfg_timeout_core(cfg_timeout_core),
      .contain_core_mask(contain_core_mask),
      .m_contain_core(m_contain_core),
      .m_timeout_valid(engine_timeout_valid),
      .m_timeout_ready(engine_timeout_ready),
      .m_timeout_cluster(engine_timeout_cluster),
      .m_timeout_core(engine_timeout_core),
      .m_timeout_line(engine_timeout_line),
      .m_lost_valid(engine_lost_valid),
      .m_lost_ready(engine_lost_ready),
      .m_lost_line(engine_lost_line),
      .m_init_done(engine_init_done),
      .s_cl_req_valid(s_cl_req_valid),
      .s_cl_req_ready(s_cl_req_ready),
      .s_cl_req_msg(s_cl_req_msg),
      .s_cl_rsp_valid(s_cl_rsp_valid),
      .s_cl_rsp_ready(s_cl_rsp_ready),
      .s_cl_rsp_msg(s_cl_rsp_msg),
      .s_cl_dat_valid(s_cl_dat_valid),
      .s_cl_dat_ready(s_cl_dat_ready),
      .s_cl_dat_msg(s_cl_dat_msg),
      .m_cl_snp_valid(m_cl_snp_valid),
      .m_cl_snp_ready(m_cl_snp_ready),
      .m_cl_snp_msg(m_cl_snp_msg),
      .m_cl_rsp_valid(m_cl_rsp_valid),
      .m_cl_rsp_ready(m_cl_rsp_ready),
      .m_cl_rsp_msg(m_cl_rsp_msg),
      .m_cl_dat_valid(m_cl_dat_valid),
      .m_cl_dat_ready(m_cl_dat_ready),
      .m_cl_dat_msg(m_cl_dat_msg),
      .m_cl_done_valid(m_cl_done_valid),
      .m_cl_done_reqid(m_cl_done_reqid),
      .s_ln_snp_valid(engine_snp_valid),
      .s_ln_snp_ready(engine_snp_ready),
      .s_ln_snp_link(engine_snp_link),
      .s_ln_snp_msg(engine_snp_msg),
      .m_ln_rsp_valid(engine_rsp_valid),
      .m_ln_rsp_ready(engine_rsp_ready),
      .m_ln_rsp_link(engine_rsp_link),
      .m_ln_rsp_msg(engine_rsp_msg),
      .m_ln_dat_valid(engine_dat_valid),
      .m_ln_dat_ready(engine_dat_ready),
      .m_ln_dat_link(engine_dat_link),
      .m_ln_dat_hdr(engine_dat_hdr),
      .m_ln_dat_beat(engine_dat_beat),
      .m_esc_valid(esc_valid),
      .m_esc_ready(esc_ready),
      .m_esc_index(esc_index),
      .m_esc_line(esc_line),
      .m_esc_unique(esc_unique),
      .m_upgrade_valid(upgrade_valid),
      .m_upgrade_index(upgrade_index),
      .m_upgrade_unique(upgrade_unique),
      .s_grant_valid(grant_valid),
      .s_grant_ready(grant_ready),
      .s_grant_index(grant_index),
      .s_grant_state(grant_state),
      .s_grant_err(grant_err),
      .s_grant_beat(grant_beat),
      .s_grant_data(grant_data),
      .s_grant_poison(grant_poison),
      .m_ack_valid(ack_valid),
      .m_ack_ready(ack_ready),
      .m_ack_index(ack_index),
      .m_wb_valid(wb_valid),
      .m_wb_ready(wb_ready),
      .m_wb_line(wb_line),
      .m_wb_beat(wb_beat),
      .m_wb_data(wb_data),
      .m_wb_poison(wb_poison),
      .s_wb_room(wb_room),
      .m_evict_valid(evict_valid),
      .m_evict_ready(evict_ready),
      .m_evict_line(evict_line),
      .m_wbq_line(wbq_line),
      .s_wbq_hit(wbq_hit),
      .s_wbq_index(wbq_index),
      .m_wbsnp_valid(wbsnp_valid),
      .m_wbsnp_ready(wbsnp_ready),
      .m_wbsnp_index(wbsnp_index),
      .m_wbsnp_link(wbsnp_link),
      .m_wbsnp_tag(wbsnp_tag),
      .m_wbsnp_src_tag(wbsnp_src_tag),
      .m_dir_scrub_valid(dir_scrub_valid),
      .m_dir_scrub_set(dir_scrub_set),
      .m_err_sf_ce(m_err_sf_ce),
      .m_err_sf_ue(m_err_sf_ue),
      .m_err_sf_set(m_err_sf_set),
      .m_err_protocol(engine_protocol),
      .m_err_poison_cluster(m_err_poison_cluster),
      .m_err_poison_cluster_id(m_err_poison_cluster_id),
      .m_err_poison_cluster_line(m_err_poison_cluster_line),
      .m_err_poison_link(engine_poison),
      .m_err_poison_link_id(engine_poison_link),
      .m_err_poison_link_line(engine_poison_line),
      .m_perf_lookup(m_perf_lookup),
      .m_inject_done(engine_inject_done)
  );

  kmr_remote u_remote (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .socket_id(socket_id),
      .link_down(link_down),
      .cfg_timeout_req(cfg_timeout_req[19:0]),
      .s_esc_valid(esc_valid),
      .s_esc_ready(esc_ready),
      .s_esc_index(esc_index),
      .s_esc_line(esc_line),
      .s_esc_unique(esc_unique),
      .s_upgrade_valid(upgrade_valid),
      .s_upgrade_index(upgrade_index),
      .s_upgrade_unique(upgrade_unique),
      .m_grant_valid(grant_valid),
      .m_grant_ready(grant_ready),
      .m_grant_index(grant_index),
      .m_grant_state(grant_state),
      .m_grant_err(grant_err),
      .m_grant_beat(grant_beat),
      .m_grant_data(grant_data),
      .m_grant_poison(grant_poison),
      .s_ack_valid(ack_valid),
      .s_ack_ready(ack_ready),
      .s_ack_index(ack_index),
      .s_wb_valid(wb_valid),
      .s_wb_ready(wb_ready),
      .s_wb_line(wb_line),
      .s_wb_beat(wb_beat),
      .s_wb_data(wb_data),
      .s_wb_poison(wb_poison),
      .m_wb_room(wb_room),
      .s_evict_valid(evict_valid),
      .s_evict_ready(evict_ready),
      .s_evict_line(evict_line),
      .s_wbq_line(wbq_line),
      .m_wbq_hit(wbq_hit),
      .m_wbq_index(wbq_index),
      .s_wbsnp_valid(wbsnp_valid),
      .s_wbsnp_ready(wbsnp_ready),
      .s_wbsnp_index(wbsnp_index),
      .s_wbsnp_link(wbsnp_link),
      .s_wbsnp_tag(wbsnp_tag),
      .s_wbsnp_src_tag(wbsnp_src_tag),
      .m_ln_req_valid(remote_req_valid),
      .m_ln_req_ready(remote_req_ready),
      .m_ln_req_msg(remote_req_msg),
      .m_ln_rsp_valid(remote_rsp_valid),
      .m_ln_rsp_ready(remote_rsp_ready),
      .m_ln_rsp_link(remote_rsp_link),
      .m_ln_rsp_msg(remote_rsp_msg),
      .m_ln_dat_valid(remote_dat_valid),
      .m_ln_dat_ready(remote_dat_ready),
      .m_ln_dat_link(remote_dat_link),
      .m_ln_dat_hdr(remote_dat_hdr),
      .m_ln_dat_beat(remote_dat_beat),
      .s_ln_rsp_valid(remote_in_rsp_valid),
      .s_ln_rsp_ready(remote_in_rsp_ready),
      .s_ln_rsp_link(remote_in_rsp_link),
      .s_ln_rsp_msg(remote_in_rsp_msg),
      .s_ln_dat_valid(remote_in_dat_valid),
      .s_ln_dat_ready(remote_in_dat_ready),
      .s_ln_dat_link(remote_in_dat_link),
      .s_ln_dat_hdr(remote_in_dat_hdr),
      .s_ln_dat_beat(remote_in_dat_beat),
      .m_contain_link(remote_contain),
      .m_timeout_valid(remote_timeout_valid),
      .m_timeout_ready(remote_timeout_ready),
      .m_timeout_link(remote_timeout_link),
      .m_timeout_line(remote_timeout_line),
      .m_lost_valid(remote_lost_valid),
      .m_lost_ready(remote_lost_ready),
      .m_lost_line(remote_lost_line),
      .m_err_protocol(remote_protocol)
  );

  kmr_home u_home (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .socket_id(socket_id),
      .cfg_hold(cfg_hold),
      .link_up(link_up),
      .link_down(link_down),
      .cfg_timeout_snoop(cfg_timeout_snoop[19:0]),
      .m_init_done(home_init_done),
      .m_home_open(m_home_open),
      .s_ln_req_valid(home_req_valid),
      .s_ln_req_ready(home_req_ready),
      .s_ln_req_link(home_req_link),
      .s_ln_req_msg(home_req_msg),
      .s_ln_rsp_valid(home_in_rsp_valid),
      .s_ln_rsp_ready(home_in_rsp_ready),
      .s_ln_rsp_link(home_in_rsp_link),
      .s_ln_rsp_msg(home_in_rsp_msg),
      .s_ln_dat_valid(home_in_dat_valid),
      .s_ln_dat_ready(home_in_dat_ready),
      .s_ln_dat_link(home_in_dat_link),
      .s_ln_dat_hdr(home_in_dat_hdr),
      .s_ln_dat_beat(home_in_dat_beat),
      .m_ln_snp_valid(home_snp_valid),
      .m_ln_snp_ready(home_snp_ready),
      .m_ln_snp_link(home_snp_link),
      .m_ln_snp_msg(home_snp_msg),
      .m_ln_rsp_valid(home_rsp_valid),
      .m_ln_rsp_ready(home_rsp_ready),
      .m_ln_rsp_link(home_rsp_link),
      .m_ln_rsp_msg(home_rsp_msg),
      .m_ln_dat_valid(home_dat_valid),
      .m_ln_dat_ready(home_dat_ready),
      .m_ln_dat_link(home_dat_link),
      .m_ln_dat_hdr(home_dat_hdr),
      .m_ln_dat_beat(home_dat_beat),
      .m_mem_rd_valid(m_mem_rd_valid),
      .m_mem_rd_ready(m_mem_rd_ready),
      .m_mem_rd_tag(m_mem_rd_tag),
      .m_mem_rd_line(m_mem_rd_line),
      .m_mem_wr_valid(m_mem_wr_valid),
      .m_mem_wr_ready(m_mem_wr_ready),
      .m_mem_wr_tag(m_mem_wr_tag),
      .m_mem_wr_line(m_mem_wr_line),
      .m_mem_wr_data(m_mem_wr_data),
      .m_mem_wr_poison(m_mem_wr_poison),
      .s_mem_rdata_valid(s_mem_rdata_valid),
      .s_mem_rdata_tag(s_mem_rdata_tag),
      .s_mem_rdata_beat(s_mem_rdata_beat),
      .s_mem_rdata_data(s_mem_rdata_data),
      .s_mem_rdata_poison(s_mem_rdata_poison),
      .s_mem_wresp_valid(s_mem_wresp_valid),
      .s_mem_wresp_tag(s_mem_wresp_tag),
      .s_mem_wresp_err(s_mem_wresp_err),
      .s_dir_scrub_valid(dir_scrub_valid),
      .s_dir_scrub_set(dir_scrub_set),
      .cfg_inject_arm(cfg_inject_arm & cfg_inject_target),
      .cfg_inject_bit(cfg_inject_bit),
      .cfg_inject_double(cfg_inject_double),
      .m_inject_done(home_inject_done),
      .m_err_dir_ce(m_err_dir_ce),
      .m_err_dir_ue(m_err_dir_ue),
      .m_err_dir_ce_line(m_err_dir_ce_line),
      .m_err_dir_ue_line(m_err_dir_ue_line),
      .m_err_protocol(home_protocol),
      .m_err_poison(home_poison),
      .m_err_poison_link(home_poison_link),
      .m_err_poison_line(home_poison_line),
      .m_contain_link(home_contain),
      .m_timeout_valid(home_timeout_valid),
      .m_timeout_ready(home_timeout_ready),
      .m_timeout_link(home_timeout_link),
      .m_timeout_line(home_timeout_line),
      .m_lost_valid(home_lost_valid),
      .m_lost_line(home_lost_line),
      .m_cleanup_done(m_cleanup_done)
  );

  assign m_init_done = engine_init_done & home_init_done;

  // timeout, lost-line, containment and protocol events
  kmr_slice_events u_events (
      .clk(clk),
      .rst(rst),
      .s_home_timeout_valid(home_timeout_valid),
      .s_home_timeout_ready(home_timeout_ready),
      .s_home_timeout_link(home_timeout_link),
      .s_home_timeout_line(home_timeout_line),
      .s_home_lost_valid(home_lost_valid),
      .s_home_lost_line(home_lost_line),
      .s_remote_timeout_valid(remote_timeout_valid),
      .s_remote_timeout_ready(remote_timeout_ready),
      .s_remote_timeout_link(remote_timeout_link),
      .s_remote_timeout_line(remote_timeout_line),
      .s_remote_lost_valid(remote_lost_valid),
      .s_remote_lost_ready(remote_lost_ready),
      .s_remote_lost_line(remote_lost_line),
      .s_engine_timeout_valid(engine_timeout_valid),
      .s_engine_timeout_ready(engine_timeout_ready),
      .s_engine_timeout_cluster(engine_timeout_cluster),
      .s_engine_timeout_core(engine_timeout_core),
      .s_engine_timeout_line(engine_timeout_line),
      .s_engine_lost_valid(engine_lost_valid),
      .s_engine_lost_ready(engine_lost_ready),
      .s_engine_lost_line(engine_lost_line),
      .s_home_contain(home_contain),
      .s_remote_contain(remote_contain),
      .s_home_protocol(home_protocol),
      .s_remote_protocol(remote_protocol),
      .s_engine_protocol(engine_protocol),
      .s_home_inject_done(home_inject_done),
      .s_engine_inject_done(engine_inject_done),
      .s_engine_poison(engine_poison),
      .s_engine_poison_link(engine_poison_link),
      .s_engine_poison_line(engine_poison_line),
      .s_home_poison(home_poison),
      .s_home_poison_link(home_poison_link),
      .s_home_poison_line(home_poison_line),
      .m_contain_link(m_contain_link),
      .m_err_timeout(m_err_timeout),
      .m_err_timeout_level(m_err_timeout_level),
      .m_err_timeout_link(m_err_timeout_link),
      .m_err_timeout_cluster(m_err_timeout_cluster),
      .m_err_timeout_core(m_err_timeout_core),
      .m_err_timeout_line(m_err_timeout_line),
      .m_err_poison_lost(m_err_poison_lost),
      .m_err_poison_lost_line(m_err_poison_lost_line),
      .m_err_poison_link(m_err_poison_link),
      .m_err_poison_link_id(m_err_poison_link_id),
      .m_err_poison_link_line(m_err_poison_link_line),
      .m_err_protocol(m_err_protocol),
      .m_inject_done(m_inject_done)
  );

  wire unused_config = ^{cfg_timeout_snoop[23:20], cfg_timeout_req[23:20]};

  // requests, snoops, responses and data between the units, the link switch and the loopback
  kmr_slice_streams u_streams (
      .clk(clk),
      .rst(rst),
      .m_ln_req_valid(m_ln_req_valid),
      .m_ln_req_ready(m_ln_req_ready),
      .m_ln_req_msg(m_ln_req_msg),
      .m_ln_snp_valid(m_ln_snp_valid),
      .m_ln_snp_ready(m_ln_snp_ready),
      .m_ln_snp_link(m_ln_snp_link),
      .m_ln_snp_msg(m_ln_snp_msg),
      .m_ln_rsp_valid(m_ln_rsp_valid),
      .m_ln_rsp_ready(m_ln_rsp_ready),
      .m_ln_rsp_link(m_ln_rsp_link),
      .m_ln_rsp_msg(m_ln_rsp_msg),
      .m_ln_dat_valid(m_ln_dat_valid),
      .m_ln_dat_ready(m_ln_dat_ready),
      .m_ln_dat_link(m_ln_dat_link),
      .m_ln_dat_hdr(m_ln_dat_hdr),
      .m_ln_dat_beat(m_ln_dat_beat),
      .s_ln_req_valid(s_ln_req_valid),
      .s_ln_req_ready(s_ln_req_ready),
      .s_ln_req_link(s_ln_req_link),
      .s_ln_req_msg(s_ln_req_msg),
      .s_ln_snp_valid(s_ln_snp_valid),
      .s_ln_snp_ready(s_ln_snp_ready),
      .s_ln_snp_link(s_ln_snp_link),
      .s_ln_snp_msg(s_ln_snp_msg),
      .s_ln_rsp_valid(s_ln_rsp_valid),
      .s_ln_rsp_ready(s_ln_rsp_ready),
      .s_ln_rsp_link(s_ln_rsp_link),
      .s_ln_rsp_msg(s_ln_rsp_msg),
      .s_ln_dat_valid(s_ln_dat_valid),
      .s_ln_dat_ready(s_ln_dat_ready),
      .s_ln_dat_link(s_ln_dat_link),
      .s_ln_dat_hdr(s_ln_dat_hdr),
      .s_ln_dat_beat(s_ln_dat_beat),
      .s_remote_req_valid(remote_req_valid),
      .s_remote_req_ready(remote_req_ready),
      .s_remote_req_msg(remote_req_msg),
      .s_home_snp_valid(home_snp_valid),
      .s_home_snp_ready(home_snp_ready),
      .s_home_snp_link(home_snp_link),
      .s_home_snp_msg(home_snp_msg),
      .s_home_rsp_valid(home_rsp_valid),
      .s_home_rsp_ready(home_rsp_ready),
      .s_home_rsp_link(home_rsp_link),
      .s_home_rsp_msg(home_rsp_msg),
      .s_engine_rsp_valid(engine_rsp_valid),
      .s_engine_rsp_ready(engine_rsp_ready),
      .s_engine_rsp_link(engine_rsp_link),
      .s_engine_rsp_msg(engine_rsp_msg),
      .s_remote_rsp_valid(remote_rsp_valid),
      .s_remote_rsp_ready(remote_rsp_ready),
      .s_remote_rsp_link(remote_rsp_link),
      .s_remote_rsp_msg(remote_rsp_msg),
      .s_home_dat_valid(home_dat_valid),
      .s_home_dat_ready(home_dat_ready),
      .s_home_dat_link(home_dat_link),
      .s_home_dat_hdr(home_dat_hdr),
      .s_home_dat_beat(home_dat_beat),
      .s_engine_dat_valid(engine_dat_valid),
      .s_engine_dat_ready(engine_dat_ready),
      .s_engine_dat_link(engine_dat_link),
      .s_engine_dat_hdr(engine_dat_hdr),
      .s_engine_dat_beat(engine_dat_beat),
      .s_remote_dat_valid(remote_dat_valid),
      .s_remote_dat_ready(remote_dat_ready),
      .s_remote_dat_link(remote_dat_link),
      .s_remote_dat_hdr(remote_dat_hdr),
      .s_remote_dat_beat(remote_dat_beat),
      .m_home_req_valid(home_req_valid),
      .m_home_req_ready(home_req_ready),
      .m_home_req_link(home_req_link),
      .m_home_req_msg(home_req_msg),
      .m_engine_snp_valid(engine_snp_valid),
      .m_engine_snp_ready(engine_snp_ready),
      .m_engine_snp_link(engine_snp_link),
      .m_engine_snp_msg(engine_snp_msg),
      .m_home_rsp_valid(home_in_rsp_valid),
      .m_home_rsp_ready(home_in_rsp_ready),
      .m_home_rsp_link(home_in_rsp_link),
      .m_home_rsp_msg(home_in_rsp_msg),
      .m_remote_rsp_valid(remote_in_rsp_valid),
      .m_remote_rsp_ready(remote_in_rsp_ready),
      .m_remote_rsp_link(remote_in_rsp_link),
      .m_remote_rsp_msg(remote_in_rsp_msg),
      .m_home_dat_valid(home_in_dat_valid),
      .m_home_dat_ready(home_in_dat_ready),
      .m_home_dat_link(home_in_dat_link),
      .m_home_dat_hdr(home_in_dat_hdr),
      .m_home_dat_beat(home_in_dat_beat),
      .m_remote_dat_valid(remote_in_dat_valid),
      .m_remote_dat_ready(remote_in_dat_ready),
      .m_remote_dat_link(remote_in_dat_link),
      .m_remote_dat_hdr(remote_in_dat_hdr),
      .m_remote_dat_beat(remote_in_dat_beat)
  );

endmodule
