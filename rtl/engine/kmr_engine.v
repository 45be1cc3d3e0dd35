`include "kmr_defs.vh"

module kmr_engine (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_SOCKET_W-1:0] socket_id,
    input [23:0] cfg_scrub_interval,
    input cfg_inject_arm,
    input [`KMR_CLUSTER_W-1:0] cfg_inject_cluster,
    input [5:0] cfg_inject_bit,
    input cfg_inject_double,
    input [`KMR_LINKS-1:0] link_down,
    input [23:0] cfg_timeout_core,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] contain_core_mask,
    output m_init_done,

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

    input s_ln_snp_valid,
    output s_ln_snp_ready,
    input [`KMR_LINK_W-1:0] s_ln_snp_link,
    input [`KMR_LMSG_W-1:0] s_ln_snp_msg,
    output m_ln_rsp_valid,
    input m_ln_rsp_ready,
    output [`KMR_LINK_W-1:0] m_ln_rsp_link,
    output [`KMR_LMSG_W-1:0] m_ln_rsp_msg,
    output m_ln_dat_valid,
    input m_ln_dat_ready,
    output [`KMR_LINK_W-1:0] m_ln_dat_link,
    output [`KMR_LDAT_HDR_W-1:0] m_ln_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_ln_dat_beat,

    output m_esc_valid,
    input m_esc_ready,
    output [`KMR_ENTRY_W-1:0] m_esc_index,
    output [`KMR_LINE_W-1:0] m_esc_line,
    output m_esc_unique,
    output m_upgrade_valid,
    output [`KMR_ENTRY_W-1:0] m_upgrade_index,
    output m_upgrade_unique,
    input s_grant_valid,
    output s_grant_ready,
    input [`KMR_ENTRY_W-1:0] s_grant_index,
    input [1:0] s_grant_state,
    input s_grant_err,
    input s_grant_beat,
    input [`KMR_BEAT_W-1:0] s_grant_data,
    input s_grant_poison,
    output m_ack_valid,
    input m_ack_ready,
    output [`KMR_ENTRY_W-1:0] m_ack_index,
    output m_wb_valid,
    input m_wb_ready,
    output [`KMR_LINE_W-1:0] m_wb_line,
    output m_wb_beat,
    output [`KMR_BEAT_W-1:0] m_wb_data,
    output m_wb_poison,
    input s_wb_room,
    output m_evict_valid,
    input m_evict_ready,
    output [`KMR_LINE_W-1:0] m_evict_line,
    output [`KMR_LINE_W-1:0] m_wbq_line,
    input s_wbq_hit,
    input [$clog2(`KMR_WB_ENTRIES)-1:0] s_wbq_index,
    output m_wbsnp_valid,
    input m_wbsnp_ready,
    output [$clog2(`KMR_WB_ENTRIES)-1:0] m_wbsnp_index,
    output [`KMR_LINK_W-1:0] m_wbsnp_link,
    output [`KMR_TAG_W-1:0] m_wbsnp_tag,
    output [`KMR_TAG_W-1:0] m_wbsnp_src_tag,

    output m_dir_scrub_valid,
    output [`KMR_DIR_SET_W-1:0] m_dir_scrub_set,

    output [`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] m_err_sf_ce,
    output [`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] m_err_sf_ue,
    output [`KMR_CLUSTERS*`KMR_SF_SET_W-1:0] m_err_sf_set,
    output [`KMR_ENGINE_ERR_SOURCES-1:0] m_err_protocol,
    output m_err_poison_cluster,
    output [`KMR_CLUSTER_W-1:0] m_err_poison_cluster_id,
    output [`KMR_LINE_W-1:0] m_err_poison_cluster_line,
    output m_err_poison_link,
    output [`KMR_LINK_W-1:0] m_err_poison_link_id,
    output [`KMR_LINE_W-1:0] m_err_poison_link_line,
    output m_inject_done,
    output [`KMR_CLUSTERS-1:0] m_perf_lookup,

    // core timeouts, containment requests and lines poisoned by containment
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_contain_core,
    output m_timeout_valid,
    input m_timeout_ready,
    output [`KMR_CLUSTER_W-1:0] m_timeout_cluster,
    output [`KMR_CORE_W-1:0] m_timeout_core,
    output [`KMR_LINE_W-1:0] m_timeout_line,
    output m_lost_valid,
    input m_lost_ready,
    output [`KMR_LINE_W-1:0] m_lost_line
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam ENTRIES = `KMR_LTT_ENTRIES;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUEST_W = $clog2(`KMR_LTT_REQ_ENTRIES);
  localparam WAYS = `KMR_SF_WAYS;
  localparam SF_ERR_W = `KMR_SF_ERR_W;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam DATA_W = `KMR_SF_DATA_W;
  localparam CORES = `KMR_CORES;
  localparam LINE_W = `KMR_LINE_W;
  localparam BEAT_W = `KMR_BEAT_W;

  wire init_done;
  wire free_snoop_valid;
  wire [INDEX_W-1:0] free_snoop_index;

  // lookup path
  wire snp_lookup_valid;
  wire snp_lookup_ready;
  wire req_lookup_valid;
  wire req_lookup_ready;
  wire [LINE_W-1:0] req_lookup_line;
  wire [INDEX_W-1:0] req_lookup_index;
  wire req_lookup_insert;
  wire remove_valid;
  wire [INDEX_W-1:0] remove_index;
  wire wake_valid;
  wire [INDEX_W-1:0] wake_index;
  wire peek_valid;
  wire [INDEX_W-1:0] peek_index;
  wire hand_valid;
  wire [INDEX_W-1:0] hand_index;
  wire busy_query_valid;
  wire [`KMR_SF_SET_W-1:0] busy_query_set;
  wire [CLUSTERS*WAYS-1:0] busy_ways;
  wire rec_valid;
  wire [1:0] rec_kind;
  wire [INDEX_W-1:0] rec_index;
  wire [LINE_W-1:0] rec_line;
  wire [`KMR_SF_SET_W-1:0] rec_set;
  wire rec_cam_hit;
  wire [INDEX_W-1:0] rec_cam_pred;
  wire [CLUSTERS-1:0] rec_hit;
  wire [CLUSTERS*WAY_W-1:0] rec_hit_way;
  wire [CLUSTERS*CORES-1:0] rec_presence;
  wire [CLUSTERS*`KMR_SF_ST_W-1:0] rec_state;
  wire [CLUSTERS-1:0] rec_bcast_valid;
  wire [CLUSTERS*WAY_W-1:0] rec_bcast_way;
  wire [CLUSTERS*8-1:0] rec_bcast_count;
  wire [CLUSTERS-1:0] rec_victim_valid;
  wire [CLUSTERS-1:0] rec_victim_free;
  wire [CLUSTERS*WAY_W-1:0] rec_victim_way;
  wire [CLUSTERS*LINE_W-1:0] rec_victim_line;
  wire [CLUSTERS*CORES-1:0] rec_victim_presence;
  wire [CLUSTERS*`KMR_SF_ST_W-1:0] rec_victim_state;
  wire [CLUSTERS*WAYS-1:0] rec_corrected;
  wire [CLUSTERS*WAYS-1:0] rec_uncorrectable;
  wire [CLUSTERS-1:0] dec_write_valid;
  wire [CLUSTERS*WAY_W-1:0] dec_write_way;
  wire [CLUSTERS*DATA_W-1:0] dec_write_mask;
  wire [CLUSTERS*DATA_W-1:0] dec_write_value;
  wire [CLUSTERS-1:0] dec_hold_valid;
  wire [CLUSTERS*WAY_W-1:0] dec_hold_way;
  wire dec_evict_valid;
  wire [`KMR_CLUSTER_W-1:0] dec_evict_cluster;
  wire [INDEX_W-1:0] dec_evict_index;
  wire [CLUSTERS-1:0] dec_walk_taken;
  wire upd_valid;
  wire upd_ready;
  wire [`KMR_LTT_EVENT_WRITES-1:0] wait_valid;
  wire [`KMR_LTT_EVENT_WRITES*`KMR_SF_SET_W-1:0] wait_set;
  wire push_valid;
  wire [`KMR_SF_SET_W-1:0] push_set;
  wire [`KMR_CLUSTER_W-1:0] upd_cluster;
  wire [`KMR_SF_SET_W-1:0] upd_set;
  wire [WAY_W-1:0] upd_way;
  wire [DATA_W-1:0] upd_mask;
  wire [DATA_W-1:0] upd_value;
  wire [CLUSTERS-1:0] err_valid;
  wire [CLUSTERS*`KMR_SF_SET_W-1:0] err_set;
  wire [CLUSTERS*WAYS-1:0] err_corrected;
  wire [CLUSTERS*WAYS-1:0] err_uncorrectable;
  wire [`KMR_SOCKETS-1:0] lost_homes;

  kmr_sf_lookup u_lookup (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .socket_id(socket_id),
      .link_down(link_down),
      .m_lost_homes(lost_homes),
      .cfg_scrub_interval(cfg_scrub_interval),
      .m_init_done(init_done),
      .s_inject_arm(cfg_inject_arm),
      .s_inject_cluster(cfg_inject_cluster),
      .s_inject_bit(cfg_inject_bit),
      .s_inject_double(cfg_inject_double),
      .m_inject_done(m_inject_done),
      .s_snp_valid(snp_lookup_valid),
      .s_snp_ready(snp_lookup_ready),
      .s_snp_line(s_ln_snp_msg[`KMR_LMSG_LINE]),
      .s_snp_index(free_snoop_index),
      .s_req_valid(req_lookup_valid),
      .s_req_ready(req_lookup_ready),
      .s_req_line(req_lookup_line),
      .s_req_index(req_lookup_index),
      .s_req_insert(req_lookup_insert),
      .m_dir_scrub_valid(m_dir_scrub_valid),
      .m_dir_scrub_set(m_dir_scrub_set),
      .s_remove_valid(remove_valid),
      .s_remove_index(remove_index),
      .m_wake_valid(wake_valid),
      .m_wake_index(wake_index),
      .s_peek_valid(peek_valid),
      .s_peek_index(peek_index),
      .m_peek_valid(hand_valid),
      .m_peek_index(hand_index),
      .m_busy_query_valid(busy_query_valid),
      .m_busy_query_set(busy_query_set),
      .s_busy_ways(busy_ways),
      .m_rec_valid(rec_valid),
      .m_rec_kind(rec_kind),
      .m_rec_index(rec_index),
      .m_rec_line(rec_line),
      .m_rec_set(rec_set),
      .m_rec_cam_hit(rec_cam_hit),
      .m_rec_cam_pred(rec_cam_pred),
      .m_rec_hit(rec_hit),
      .m_rec_hit_way(rec_hit_way),
      .m_rec_presence(rec_presence),
      .m_rec_state(rec_state),
      .m_rec_bcast_valid(rec_bcast_valid),
      .m_rec_bcast_way(rec_bcast_way),
      .m_rec_bcast_count(rec_bcast_count),
      .m_rec_victim_valid(rec_victim_valid),
      .m_rec_victim_free(rec_victim_free),
      .m_rec_victim_way(rec_victim_way),
      .m_rec_victim_line(rec_victim_line),
      .m_rec_victim_presence(rec_victim_presence),
      .m_rec_victim_state(rec_victim_state),
      .m_rec_corrected(rec_corrected),
      .m_rec_uncorrectable(rec_uncorrectable),
      .s_dec_write_valid(dec_write_valid),
      .s_dec_write_way(dec_write_way),
      .s_dec_write_mask(dec_write_mask),
      .s_dec_write_value(dec_write_value),
      .s_dec_hold_valid(dec_hold_valid),
      .s_dec_hold_way(dec_hold_way),
      .s_dec_evict_valid(dec_evict_valid),
      .s_dec_evict_cluster(dec_evict_cluster),
      .s_dec_evict_index(dec_evict_index),
      .s_dec_walk_taken(dec_walk_taken),
      .s_upd_valid(upd_valid),
      .s_upd_ready(upd_ready),
      .s_upd_cluster(upd_cluster),
      .s_upd_set(upd_set),
      .s_upd_way(upd_way),
      .s_upd_mask(upd_mask),
      .s_upd_value(upd_value),
      .s_wait_valid(wait_valid),
      .s_wait_set(wait_set),
      .s_push_valid(push_valid),
      .s_push_set(push_set),
      .m_err_valid(err_valid),
      .m_err_set(err_set),
      .m_err_corrected(err_corrected),
      .m_err_uncorrectable(err_uncorrectable)
  );

  assign m_init_done = init_done;

  // request and snoop ingress
  wire free_request_valid;
  wire [INDEX_W-1:0] free_request_index;
  wire retry_valid;
  wire [INDEX_W-1:0] retry_index;
  wire [LINE_W-1:0] retry_line;
  wire [`KMR_CLUSTER_W-1:0] retry_cluster;
  wire retry_insert;
  wire retry_taken;
  wire new_taken;
  wire [`KMR_CLUSTER_W-1:0] new_cluster;
  wire [`KMR_CREQ_W-1:0] new_msg;
  wire snoop_set_busy;
  wire request_set_busy;
  wire snoop_taken;
  wire snoop_bad;
  wire wbq_valid;
  wire [INDEX_W-1:0] wbq_entry;

  kmr_engine_ingress u_ingress (
      .clk(clk),
      .rst(rst),
      .s_init_done(init_done),
      .s_cl_req_valid(s_cl_req_valid),
      .s_cl_req_ready(s_cl_req_ready),
      .s_cl_req_msg(s_cl_req_msg),
      .s_ln_snp_valid(s_ln_snp_valid),
      .s_ln_snp_ready(s_ln_snp_ready),
      .s_ln_snp_op(s_ln_snp_msg[`KMR_LMSG_OP]),
      .s_ln_snp_line(s_ln_snp_msg[`KMR_LMSG_LINE]),
      .s_free_request_valid(free_request_valid),
      .s_free_request_index(free_request_index),
      .s_free_snoop_valid(free_snoop_valid),
      .s_free_snoop_index(free_snoop_index),
      .s_retry_valid(retry_valid),
      .s_retry_index(retry_index),
      .s_retry_line(retry_line),
      .s_retry_cluster(retry_cluster),
      .s_retry_insert(retry_insert),
      .m_retry_taken(retry_taken),
      .m_new_taken(new_taken),
      .m_new_cluster(new_cluster),
      .m_new_msg(new_msg),
      .m_snoop_taken(snoop_taken),
      .m_snoop_bad(snoop_bad),
      .s_snoop_set_busy(snoop_set_busy),
      .s_request_set_busy(request_set_busy),
      .m_snp_lookup_valid(snp_lookup_valid),
      .s_snp_lookup_ready(snp_lookup_ready),
      .m_req_lookup_valid(req_lookup_valid),
      .s_req_lookup_ready(req_lookup_ready),
      .m_req_lookup_line(req_lookup_line),
      .m_req_lookup_index(req_lookup_index),
      .m_req_lookup_insert(req_lookup_insert),
      .m_perf_lookup(m_perf_lookup),
      .m_wbq_valid(wbq_valid),
      .m_wbq_entry(wbq_entry),
      .m_wbq_line(m_wbq_line)
  );

  // RSP and DAT up
  wire rsp_valid;
  wire rsp_ready;
  wire [`KMR_CLUSTER_W-1:0] rsp_cluster;
  wire [`KMR_CRSPU_W-1:0] rsp_msg;
  wire rsp_error;
  wire [`KMR_CLUSTER_W-1:0] map_cluster;
  wire [`KMR_REQID_W-1:0] map_reqid;
  wire [INDEX_W-1:0] map_index;
  wire [ENTRIES-1:0] beat_drop;
  wire forge_dat_valid;
  wire [INDEX_W-1:0] forge_dat_index;
  wire forge_dat_beat;
  wire grant_taken;
  wire beat_valid;
  wire [INDEX_W-1:0] beat_index;
  wire beat_number;
  wire [1:0] write_valid;
  wire write_ready;
  wire [2*INDEX_W-1:0] write_entry;
  wire [1:0] write_beat;
  wire [2*BEAT_W-1:0] write_data;
  wire [1:0] write_poison;

  wire dat_taken;
  wire dat_poison;
  wire [INDEX_W-1:0] dat_entry;
  wire [`KMR_CLUSTER_W-1:0] dat_cluster;

  kmr_engine_upstream u_upstream (
      .clk(clk),
      .rst(rst),
      .s_init_done(init_done),
      .s_cl_rsp_valid(s_cl_rsp_valid),
      .s_cl_rsp_ready(s_cl_rsp_ready),
      .s_cl_rsp_msg(s_cl_rsp_msg),
      .m_rsp_valid(rsp_valid),
      .m_rsp_ready(rsp_ready),
      .m_rsp_cluster(rsp_cluster),
      .m_rsp_msg(rsp_msg),
      .s_cl_dat_valid(s_cl_dat_valid),
      .s_cl_dat_ready(s_cl_dat_ready),
      .s_cl_dat_msg(s_cl_dat_msg),
      .m_map_cluster(map_cluster),
      .m_map_reqid(map_reqid),
      .s_map_index(map_index),
      .s_beat_drop(beat_drop),
      .s_forge_valid(forge_dat_valid),
      .s_forge_index(forge_dat_index),
      .s_forge_beat(forge_dat_beat),
      .s_grant_valid(s_grant_valid),
      .s_grant_ready(s_grant_ready),
      .s_grant_index(s_grant_index),
      .s_grant_beat(s_grant_beat),
      .s_grant_data(s_grant_data),
      .s_grant_poison(s_grant_poison),
      .m_grant_taken(grant_taken),
      .m_write_valid(write_valid),
      .s_write_ready(write_ready),
      .m_write_entry(write_entry),
      .m_write_beat(write_beat),
      .m_write_data(write_data),
      .m_write_poison(write_poison),
      .m_beat_valid(beat_valid),
      .m_beat_index(beat_index),
      .m_beat_number(beat_number),
      .m_dat_taken(dat_taken),
      .m_dat_poison(dat_poison),
      .m_dat_entry(dat_entry),
      .m_dat_cluster(dat_cluster)
  );

  // line buffers
  wire [1:0] read_valid;
  wire [2*INDEX_W-1:0] read_entry;
  wire [1:0] read_beat;
  wire [1:0] read_result_valid;
  wire [2*BEAT_W-1:0] read_data;
  wire [1:0] read_poison;

  kmr_dbuf #(
      .ENTRIES(ENTRIES)
  ) u_dbuf (
      .clk(clk),
      .rst(rst),
      .s_write_valid(write_valid),
      .s_write_ready(write_ready),
      .s_write_entry(write_entry),
      .s_write_beat(write_beat),
      .s_write_data(write_data),
      .s_write_poison(write_poison),
      .s_read_valid(read_valid),
      .s_read_entry(read_entry),
      .s_read_beat(read_beat),
      .m_read_valid(read_result_valid),
      .m_read_data(read_data),
      .m_read_poison(read_poison)
  );

  // snoop filter writes of events
  wire ltt_upd_valid;
  wire [`KMR_CLUSTER_W-1:0] ltt_upd_cluster;
  wire [`KMR_SF_SET_W-1:0] ltt_upd_set;
  wire [WAY_W-1:0] ltt_upd_way;
  wire [DATA_W-1:0] ltt_upd_mask;
  wire [DATA_W-1:0] ltt_upd_value;
  wire upd_space;
  wire [INDEX_W-1:0] ltt_upd_owner;
  wire [ENTRIES-1:0] upd_pending;

  kmr_engine_update_queue u_update_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(ltt_upd_valid),
      .m_space(upd_space),
      .s_owner(ltt_upd_owner),
      .s_cluster(ltt_upd_cluster),
      .s_set(ltt_upd_set),
      .s_way(ltt_upd_way),
      .s_mask(ltt_upd_mask),
      .s_value(ltt_upd_value),
      .m_valid(upd_valid),
      .m_ready(upd_ready),
      .m_cluster(upd_cluster),
      .m_set(upd_set),
      .m_way(upd_way),
      .m_mask(upd_mask),
      .m_value(upd_value),
      .m_owner_pending(upd_pending),
      .s_snoop_line(s_ln_snp_msg[`KMR_LMSG_LINE]),
      .s_request_line(req_lookup_line),
      .m_snoop_set_busy(snoop_set_busy),
      .m_request_set_busy(request_set_busy),
      .m_wait_valid(wait_valid),
      .m_wait_set(wait_set),
      .m_push_valid(push_valid),
      .m_push_set(push_set)
  );


  // data egress
  wire [CLUSTERS-1:0] fill_space;
  wire fill_read_valid;
  wire [INDEX_W-1:0] fill_read_index;
  wire fill_read_beat;
  wire [`KMR_CLUSTER_W-1:0] fill_read_cluster;
  wire [`KMR_CDATD_W-1:0] fill_read_header;
  wire ldat_space;
  wire wb_space;
  wire [ENTRIES-1:0] wb_drop;
  wire lend_valid;
  wire [INDEX_W-1:0] lend_index;
  wire wb_left;
  wire [INDEX_W-1:0] wb_left_index;
  wire wb_left_beat;
  wire out_read_valid;
  wire [INDEX_W-1:0] out_read_index;
  wire out_read_beat;
  wire out_read_wb;
  wire [`KMR_LINK_W-1:0] out_read_link;
  wire [`KMR_LDAT_HDR_W-1:0] out_read_header;
  wire [LINE_W-1:0] out_read_line;
  wire [ENTRIES*LINE_W-1:0] entry_line;

  kmr_ltt u_ltt (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .socket_id(socket_id),
      .cfg_timeout_core(cfg_timeout_core),
      .s_contain(contain_core_mask),
      .s_lost_homes(lost_homes),
      .m_free_request_valid(free_request_valid),
      .m_free_request_index(free_request_index),
      .m_free_snoop_valid(free_snoop_valid),
      .m_free_snoop_index(free_snoop_index),
      .s_new_valid(new_taken),
      .s_new_index(free_request_index),
      .s_new_cluster(new_cluster),
      .s_new_msg(new_msg),
      .s_snoop_valid(snoop_taken),
      .s_snoop_index(free_snoop_index),
      .s_snoop_link(s_ln_snp_link),
      .s_snoop_msg(s_ln_snp_msg),
      .m_retry_valid(retry_valid),
      .m_retry_index(retry_index),
      .m_retry_line(retry_line),
      .m_retry_cluster(retry_cluster),
      .m_retry_insert(retry_insert),
      .s_retry_taken(retry_taken),
      .s_wake_valid(wake_valid),
      .s_wake_index(wake_index),
      .m_peek_valid(peek_valid),
      .m_peek_index(peek_index),
      .s_hand_valid(hand_valid),
      .s_hand_index(hand_index),
      .m_remove_valid(remove_valid),
      .m_remove_index(remove_index),
      .s_busy_query_valid(busy_query_valid),
      .s_busy_query_set(busy_query_set),
      .m_busy_ways(busy_ways),
      .s_rec_valid(rec_valid),
      .s_rec_kind(rec_kind),
      .s_rec_index(rec_index),
      .s_rec_line(rec_line),
      .s_rec_cam_hit(rec_cam_hit),
      .s_rec_cam_pred(rec_cam_pred),
      .s_rec_hit(rec_hit),
      .s_rec_hit_way(rec_hit_way),
      .s_rec_presence(rec_presence),
      .s_rec_state(rec_state),
      .s_rec_victim_valid(rec_victim_valid),
      .s_rec_victim_free(rec_victim_free),
      .s_rec_victim_way(rec_victim_way),
      .s_rec_victim_line(rec_victim_line),
      .s_rec_victim_presence(rec_victim_presence),
      .s_rec_victim_state(rec_victim_state),
      .s_rec_bcast_valid(rec_bcast_valid),
      .s_rec_uncorrectable(rec_uncorrectable),
      .m_dec_write_valid(dec_write_valid),
      .m_dec_write_way(dec_write_way),
      .m_dec_write_mask(dec_write_mask),
      .m_dec_write_value(dec_write_value),
      .m_dec_hold_valid(dec_hold_valid),
      .m_dec_hold_way(dec_hold_way),
      .m_dec_evict_valid(dec_evict_valid),
      .m_dec_evict_cluster(dec_evict_cluster),
      .m_dec_evict_index(dec_evict_index),
      .m_dec_walk_taken(dec_walk_taken),
      .s_wbq_valid(wbq_valid),
      .s_wbq_entry(wbq_entry),
      .s_wbq_hit(s_wbq_hit),
      .s_wbq_index(s_wbq_index),
      .s_rsp_valid(rsp_valid),
      .s_rsp_ready(rsp_ready),
      .s_rsp_cluster(rsp_cluster),
      .s_rsp_msg(rsp_msg),
      .m_rsp_error(rsp_error),
      .s_map_cluster(map_cluster),
      .s_map_reqid(map_reqid),
      .m_map_index(map_index),
      .s_beat_valid(beat_valid),
      .s_beat_index(beat_index),
      .s_beat_number(beat_number),
      .m_beat_drop(beat_drop),
      .s_grant_valid(grant_taken),
      .s_grant_index(s_grant_index),
      .s_grant_state(s_grant_state),
      .s_grant_err(s_grant_err),
      .s_grant_beat(s_grant_beat),
      .m_upd_valid(ltt_upd_valid),
      .s_upd_space(upd_space),
      .m_upd_owner(ltt_upd_owner),
      .s_upd_pending(upd_pending),
      .m_upd_cluster(ltt_upd_cluster),
      .m_upd_set(ltt_upd_set),
      .m_upd_way(ltt_upd_way),
      .m_upd_mask(ltt_upd_mask),
      .m_upd_value(ltt_upd_value),
      .m_cl_snp_valid(m_cl_snp_valid),
      .m_cl_snp_ready(m_cl_snp_ready),
      .m_cl_snp_msg(m_cl_snp_msg),
      .m_cl_rsp_valid(m_cl_rsp_valid),
      .m_cl_rsp_ready(m_cl_rsp_ready),
      .m_cl_rsp_msg(m_cl_rsp_msg),
      .m_cl_done_valid(m_cl_done_valid),
      .m_cl_done_reqid(m_cl_done_reqid),
      .m_ln_rsp_valid(m_ln_rsp_valid),
      .m_ln_rsp_ready(m_ln_rsp_ready),
      .m_ln_rsp_link(m_ln_rsp_link),
      .m_ln_rsp_msg(m_ln_rsp_msg),
      .m_esc_valid(m_esc_valid),
      .m_esc_ready(m_esc_ready),
      .m_esc_index(m_esc_index),
      .m_esc_line(m_esc_line),
      .m_esc_unique(m_esc_unique),
      .m_upgrade_valid(m_upgrade_valid),
      .m_upgrade_index(m_upgrade_index),
      .m_upgrade_unique(m_upgrade_unique),
      .m_ack_valid(m_ack_valid),
      .m_ack_ready(m_ack_ready),
      .m_ack_index(m_ack_index),
      .m_evict_valid(m_evict_valid),
      .m_evict_ready(m_evict_ready),
      .m_evict_line(m_evict_line),
      .m_wbsnp_valid(m_wbsnp_valid),
      .m_wbsnp_ready(m_wbsnp_ready),
      .m_wbsnp_index(m_wbsnp_index),
      .m_wbsnp_link(m_wbsnp_link),
      .m_wbsnp_tag(m_wbsnp_tag),
      .m_wbsnp_src_tag(m_wbsnp_src_tag),
      .s_fill_space(fill_space),
      .m_fill_read_valid(fill_read_valid),
      .m_fill_read_index(fill_read_index),
      .m_fill_read_beat(fill_read_beat),
      .m_fill_read_cluster(fill_read_cluster),
      .m_fill_read_header(fill_read_header),
      .s_ldat_space(ldat_space),
      .s_wb_space(wb_space),
      .s_wb_left(wb_left),
      .s_wb_left_index(wb_left_index),
      .s_wb_left_beat(wb_left_beat),
      .m_wb_drop(wb_drop),
      .m_lend_valid(lend_valid),
      .m_lend_index(lend_index),
      .m_out_read_valid(out_read_valid),
      .m_out_read_index(out_read_index),
      .m_out_read_beat(out_read_beat),
      .m_out_read_wb(out_read_wb),
      .m_out_read_link(out_read_link),
      .m_out_read_header(out_read_header),
      .m_out_read_line(out_read_line),
      .m_forge_dat_valid(forge_dat_valid),
      .s_forge_dat_ready(write_ready),
      .m_forge_dat_index(forge_dat_index),
      .m_forge_dat_beat(forge_dat_beat),
      .m_contain_core(m_contain_core),
      .m_timeout_valid(m_timeout_valid),
      .m_timeout_ready(m_timeout_ready),
      .m_timeout_cluster(m_timeout_cluster),
      .m_timeout_core(m_timeout_core),
      .m_timeout_line(m_timeout_line),
      .m_lost_valid(m_lost_valid),
      .m_lost_ready(m_lost_ready),
      .m_lost_line(m_lost_line),
      .m_entry_line(entry_line)
  );

  assign read_valid = {out_read_valid, fill_read_valid};
  assign read_entry = {out_read_index, fill_read_index};
  assign read_beat  = {out_read_beat, fill_read_beat};

  kmr_engine_egress u_egress (
      .clk(clk),
      .rst(rst),
      .s_fill_read_valid(fill_read_valid),
      .s_fill_read_cluster(fill_read_cluster),
      .s_fill_read_header(fill_read_header),
      .s_out_read_valid(out_read_valid),
      .s_out_read_index(out_read_index),
      .s_out_read_wb(out_read_wb),
      .s_out_read_link(out_read_link),
      .s_out_read_header(out_read_header),
      .s_out_read_line(out_read_line),
      .s_read_data(read_data),
      .s_read_poison(read_poison),
      .m_fill_space(fill_space),
      .m_ldat_space(ldat_space),
      .m_wb_space(wb_space),
      .s_wb_room(s_wb_room),
      .s_wb_drop(wb_drop),
      .s_lend_valid(lend_valid),
      .s_lend_index(lend_index),
      .m_wb_left(wb_left),
      .m_wb_left_index(wb_left_index),
      .m_wb_left_beat(wb_left_beat),
      .m_cl_dat_valid(m_cl_dat_valid),
      .m_cl_dat_ready(m_cl_dat_ready),
      .m_cl_dat_msg(m_cl_dat_msg),
      .m_ln_dat_valid(m_ln_dat_valid),
      .m_ln_dat_ready(m_ln_dat_ready),
      .m_ln_dat_link(m_ln_dat_link),
      .m_ln_dat_hdr(m_ln_dat_hdr),
      .m_ln_dat_beat(m_ln_dat_beat),
      .m_wb_valid(m_wb_valid),
      .m_wb_ready(m_wb_ready),
      .m_wb_line(m_wb_line),
      .m_wb_beat(m_wb_beat),
      .m_wb_data(m_wb_data),
      .m_wb_poison(m_wb_poison)
  );

  // ways in error per set read, each way one event
  wire [CLUSTERS*SF_ERR_W-1:0] sf_ce_next;
  wire [CLUSTERS*SF_ERR_W-1:0] sf_ue_next;
  reg [CLUSTERS*SF_ERR_W-1:0] sf_ce_reg;
  reg [CLUSTERS*SF_ERR_W-1:0] sf_ue_reg;
  reg [CLUSTERS*`KMR_SF_SET_W-1:0] sf_set_reg;

  genvar error_port;
  generate
    for (error_port = 0; error_port < CLUSTERS; error_port = error_port + 1) begin : g_error
      kmr_count_ones #(
          .WIDTH  (WAYS),
          .COUNT_W(SF_ERR_W)
      ) u_corrected (
          .s_vector(err_corrected[error_port*WAYS+:WAYS] & {WAYS{err_valid[error_port]}}),
          .m_count (sf_ce_next[error_port*SF_ERR_W+:SF_ERR_W])
      );

      kmr_count_ones #(
          .WIDTH  (WAYS),
          .COUNT_W(SF_ERR_W)
      ) u_uncorrectable (
          .s_vector(err_uncorrectable[error_port*WAYS+:WAYS] & {WAYS{err_valid[error_port]}}),
          .m_count (sf_ue_next[error_port*SF_ERR_W+:SF_ERR_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      sf_ce_reg <= {(CLUSTERS * SF_ERR_W) {1'b0}};
      sf_ue_reg <= {(CLUSTERS * SF_ERR_W) {1'b0}};
    end else begin
      sf_ce_reg <= sf_ce_next;
      sf_ue_reg <= sf_ue_next;
    end
    sf_set_reg <= err_set;
  end

  assign m_err_sf_ce  = sf_ce_reg;
  assign m_err_sf_ue  = sf_ue_reg;
  assign m_err_sf_set = sf_set_reg;

  // poisoned data received
  kmr_engine_poison #(
      .ENTRIES(ENTRIES)
  ) u_poison (
      .clk(clk),
      .rst(rst),
      .socket_id(socket_id),
      .s_entry_line(entry_line),
      .s_beat_valid(dat_taken),
      .s_beat_poison(dat_poison),
      .s_beat_entry(dat_entry),
      .s_beat_cluster(dat_cluster),
      .s_grant_valid(grant_taken),
      .s_grant_poison(s_grant_poison),
      .s_grant_err(s_grant_err),
      .s_grant_entry({{(INDEX_W - REQUEST_W) {1'b0}}, s_grant_index[REQUEST_W-1:0]}),
      .m_cluster_valid(m_err_poison_cluster),
      .m_cluster(m_err_poison_cluster_id),
      .m_cluster_line(m_err_poison_cluster_line),
      .m_link_valid(m_err_poison_link),
      .m_link(m_err_poison_link_id),
      .m_link_line(m_err_poison_link_line)
  );

  assign m_err_protocol = {snoop_bad, rsp_error};

  wire unused_engine;
  assign unused_engine = ^{
    rec_set,
    rec_bcast_way,
    rec_bcast_count,
    rec_corrected,
    read_result_valid
  };

endmodule
