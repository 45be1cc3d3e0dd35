`include "kmr_defs.vh"

module kmr_ltt (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_SOCKET_W-1:0] socket_id,
    input [23:0] cfg_timeout_core,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain,
    input [`KMR_SOCKETS-1:0] s_lost_homes,

    // allocation of new requests and snoops
    output m_free_request_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_free_request_index,
    output m_free_snoop_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_free_snoop_index,
    input s_new_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_new_index,
    input [`KMR_CLUSTER_W-1:0] s_new_cluster,
    input [`KMR_CREQ_W-1:0] s_new_msg,
    input s_snoop_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_snoop_index,
    input [`KMR_LINK_W-1:0] s_snoop_link,
    input [`KMR_LMSG_W-1:0] s_snoop_msg,

    // repeated lookups
    output m_retry_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_retry_index,
    output [`KMR_LINE_W-1:0] m_retry_line,
    output [`KMR_CLUSTER_W-1:0] m_retry_cluster,
    output m_retry_insert,
    input s_retry_taken,

    // lookup path
    input s_wake_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_wake_index,
    output m_peek_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_peek_index,
    input s_hand_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_hand_index,
    output m_remove_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_remove_index,
    input s_busy_query_valid,
    input [`KMR_SF_SET_W-1:0] s_busy_query_set,
    output [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] m_busy_ways,
    input s_rec_valid,
    input [1:0] s_rec_kind,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_rec_index,
    input [`KMR_LINE_W-1:0] s_rec_line,
    input s_rec_cam_hit,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_rec_cam_pred,
    input [`KMR_CLUSTERS-1:0] s_rec_hit,
    input [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] s_rec_hit_way,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_rec_presence,
    input [`KMR_CLUSTERS*`KMR_SF_ST_W-1:0] s_rec_state,
    input [`KMR_CLUSTERS-1:0] s_rec_victim_valid,
    input [`KMR_CLUSTERS-1:0] s_rec_victim_free,
    input [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] s_rec_victim_way,
    input [`KMR_CLUSTERS*`KMR_LINE_W-1:0] s_rec_victim_line,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_rec_victim_presence,
    input [`KMR_CLUSTERS*`KMR_SF_ST_W-1:0] s_rec_victim_state,
    input [`KMR_CLUSTERS-1:0] s_rec_bcast_valid,
    input [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] s_rec_uncorrectable,
    output [`KMR_CLUSTERS-1:0] m_dec_write_valid,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_dec_write_way,
    output [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] m_dec_write_mask,
    output [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] m_dec_write_value,
    output [`KMR_CLUSTERS-1:0] m_dec_hold_valid,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_dec_hold_way,
    output m_dec_evict_valid,
    output [`KMR_CLUSTER_W-1:0] m_dec_evict_cluster,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_dec_evict_index,
    output [`KMR_CLUSTERS-1:0] m_dec_walk_taken,

    // writeback buffer search result for the snoop allocated or repeated one cycle earlier
    input s_wbq_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_wbq_entry,
    input s_wbq_hit,
    input [$clog2(`KMR_WB_ENTRIES)-1:0] s_wbq_index,

    // RSP up, one message per cycle
    input s_rsp_valid,
    output s_rsp_ready,
    input [`KMR_CLUSTER_W-1:0] s_rsp_cluster,
    input [`KMR_CRSPU_W-1:0] s_rsp_msg,
    output m_rsp_error,

    // DAT up and grant beats, already written into the line buffers
    input [`KMR_CLUSTER_W-1:0] s_map_cluster,
    input [`KMR_REQID_W-1:0] s_map_reqid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_map_index,
    input s_beat_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_beat_index,
    input s_beat_number,
    output [`KMR_LTT_ENTRIES-1:0] m_beat_drop,
    input s_grant_valid,
    input [`KMR_ENTRY_W-1:0] s_grant_index,
    input [1:0] s_grant_state,
    input s_grant_err,
    input s_grant_beat,

    // snoop filter writes of completions and answers
    output m_upd_valid,
    input s_upd_space,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_upd_owner,
    input [`KMR_LTT_ENTRIES-1:0] s_upd_pending,
    output [`KMR_CLUSTER_W-1:0] m_upd_cluster,
    output [`KMR_SF_SET_W-1:0] m_upd_set,
    output [`KMR_SF_WAY_W-1:0] m_upd_way,
    output [`KMR_SF_DATA_W-1:0] m_upd_mask,
    output [`KMR_SF_DATA_W-1:0] m_upd_value,

    // control egress
    output [`KMR_CLUSTERS-1:0] m_cl_snp_valid,
    input [`KMR_CLUSTERS-1:0] m_cl_snp_ready,
    output [`KMR_CLUSTERS*`KMR_CSNP_W-1:0] m_cl_snp_msg,
    output [`KMR_CLUSTERS-1:0] m_cl_rsp_valid,
    input [`KMR_CLUSTERS-1:0] m_cl_rsp_ready,
    output [`KMR_CLUSTERS*`KMR_CRSPD_W-1:0] m_cl_rsp_msg,
    output [`KMR_CLUSTERS-1:0] m_cl_done_valid,
    output [`KMR_CLUSTERS*`KMR_REQID_W-1:0] m_cl_done_reqid,
    output m_ln_rsp_valid,
    input m_ln_rsp_ready,
    output [`KMR_LINK_W-1:0] m_ln_rsp_link,
    output [`KMR_LMSG_W-1:0] m_ln_rsp_msg,
    output m_esc_valid,
    input m_esc_ready,
    output [`KMR_ENTRY_W-1:0] m_esc_index,
    output [`KMR_LINE_W-1:0] m_esc_line,
    output m_esc_unique,
    output m_upgrade_valid,
    output [`KMR_ENTRY_W-1:0] m_upgrade_index,
    output m_upgrade_unique,
    output m_ack_valid,
    input m_ack_ready,
    output [`KMR_ENTRY_W-1:0] m_ack_index,
    output m_evict_valid,
    input m_evict_ready,
    output [`KMR_LINE_W-1:0] m_evict_line,
    output m_wbsnp_valid,
    input m_wbsnp_ready,
    output [$clog2(`KMR_WB_ENTRIES)-1:0] m_wbsnp_index,
    output [`KMR_LINK_W-1:0] m_wbsnp_link,
    output [`KMR_TAG_W-1:0] m_wbsnp_tag,
    output [`KMR_TAG_W-1:0] m_wbsnp_src_tag,

    // line buffer reads for fills (port 0) and for SnpRespData and m_wb (port 1)
    input [`KMR_CLUSTERS-1:0] s_fill_space,
    output m_fill_read_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_fill_read_index,
    output m_fill_read_beat,
    output [`KMR_CLUSTER_W-1:0] m_fill_read_cluster,
    output [`KMR_CDATD_W-1:0] m_fill_read_header,
    input s_ldat_space,
    input s_wb_space,

    // writeback beats that left the egress by entry, lines lent to a home snoop on their way out,
    // and the entry whose line a home snoop takes now
    input s_wb_left,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_wb_left_index,
    input s_wb_left_beat,
    output [`KMR_LTT_ENTRIES-1:0] m_wb_drop,
    output m_lend_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_lend_index,
    output m_out_read_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_out_read_index,
    output m_out_read_beat,
    output m_out_read_wb,
    output [`KMR_LINK_W-1:0] m_out_read_link,
    output [`KMR_LDAT_HDR_W-1:0] m_out_read_header,
    output [`KMR_LINE_W-1:0] m_out_read_line,

    // data beats made up for contained cores, and the core timeout and containment reports
    output m_forge_dat_valid,
    input s_forge_dat_ready,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_forge_dat_index,
    output m_forge_dat_beat,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_contain_core,
    output m_timeout_valid,
    input m_timeout_ready,
    output [`KMR_CLUSTER_W-1:0] m_timeout_cluster,
    output [`KMR_CORE_W-1:0] m_timeout_core,
    output [`KMR_LINE_W-1:0] m_timeout_line,
    output m_lost_valid,
    input m_lost_ready,
    output [`KMR_LINE_W-1:0] m_lost_line,

    // line of every entry
    output [`KMR_LTT_ENTRIES*`KMR_LINE_W-1:0] m_entry_line
);

  localparam ENTRIES = `KMR_LTT_ENTRIES;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam SNOOPS = `KMR_LTT_SNP_ENTRIES;
  localparam SNOOP_W = $clog2(SNOOPS);
  localparam FIRST_EVICT = REQUESTS + SNOOPS;
  localparam REQUEST_W = $clog2(REQUESTS);
  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam WAYS = `KMR_SF_WAYS;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam LINE_W = `KMR_LINE_W;
  localparam SET_W = `KMR_SF_SET_W;
  localparam WB_W = $clog2(`KMR_WB_ENTRIES);

  localparam HOLDER_W = `KMR_CLUSTER_W + `KMR_CORE_W;
  localparam FORGE_W = HOLDER_W + 5;
  localparam WAIT_W = 17;
  localparam [2:0] PHASE_ACTIVE = 3'd7;
  localparam HAND_W = `KMR_CLUSTER_W + `KMR_CORE_W + WAY_W + 2;

  // entry outputs
  wire [ENTRIES-1:0] valid;
  wire [ENTRIES*3-1:0] phase;
  wire [ENTRIES-1:0] first;
  wire [ENTRIES-1:0] stale;
  wire [ENTRIES-1:0] woken;
  wire [ENTRIES*LINE_W-1:0] line;

  assign m_entry_line = line;
  wire [ENTRIES*SET_W-1:0] set;
  wire [ENTRIES*`KMR_CLUSTER_W-1:0] cluster;
  wire [ENTRIES*`KMR_CORE_W-1:0] core;
  wire [ENTRIES*`KMR_REQID_W-1:0] reqid;
  wire [ENTRIES*`KMR_CREQ_OP_W-1:0] op;
  wire [ENTRIES*`KMR_LINK_W-1:0] link;
  wire [ENTRIES*`KMR_TAG_W-1:0] src_tag;
  wire [ENTRIES*`KMR_LOP_W-1:0] lop;
  wire [ENTRIES-1:0] wbq_hit;
  wire [ENTRIES*WB_W-1:0] wbq_index;
  wire [ENTRIES*CLUSTERS-1:0] hold;
  wire [ENTRIES*CLUSTERS*WAY_W-1:0] way;
  wire [ENTRIES*HOLDERS-1:0] presence;
  wire [ENTRIES*CLUSTERS-1:0] busy;
  wire [ENTRIES*HOLDERS-1:0] snoop;
  wire [ENTRIES*`KMR_CLUSTER_W-1:0] spec_cluster;
  wire [ENTRIES*`KMR_CORE_W-1:0] spec_core;
  wire [ENTRIES*`KMR_CSNP_OP_W-1:0] spec_op;
  wire [ENTRIES-1:0] blocking;
  wire [ENTRIES-1:0] end_ready;
  wire [ENTRIES-1:0] retry;
  wire [ENTRIES-1:0] rsp_pend;
  wire [ENTRIES*`KMR_CRSPD_OP_W-1:0] rsp_op;
  wire [ENTRIES*`KMR_CORE_ST_W-1:0] rsp_state;
  wire [ENTRIES-1:0] fill_ready;
  wire [ENTRIES-1:0] fill_beat;
  wire [ENTRIES*`KMR_CORE_ST_W-1:0] fill_state;
  wire [ENTRIES-1:0] fill_err;
  wire [ENTRIES-1:0] fill_contained;
  wire [ENTRIES-1:0] escalated;
  wire [ENTRIES-1:0] esc_pend;
  wire [ENTRIES-1:0] unique_read;
  wire [ENTRIES*2-1:0] grant_state;
  wire [ENTRIES-1:0] grant_err;
  wire [ENTRIES-1:0] ack_pend;
  wire [ENTRIES-1:0] evict_pend;
  wire [ENTRIES-1:0] done_pend;
  wire [ENTRIES-1:0] mwb_ready;
  wire [ENTRIES-1:0] mwb_beat;
  wire [ENTRIES-1:0] present;
  wire [ENTRIES-1:0] lrsp_pend;
  wire [ENTRIES-1:0] ldat_ready;
  wire [ENTRIES-1:0] ldat_beat;
  wire [ENTRIES*2-1:0] answer_state;
  wire [ENTRIES-1:0] answer_hit;
  wire [ENTRIES-1:0] wbsnp_pend;
  wire [ENTRIES-1:0] lendable;
  wire [ENTRIES-1:0] bcast;
  wire [ENTRIES*CLUSTERS-1:0] bcast_done;
  wire [ENTRIES-1:0] in_cam;
  wire [ENTRIES-1:0] rsp_err;
  wire [ENTRIES*HOLDERS-1:0] contain_request;
  wire [ENTRIES-1:0] timeout_pending;
  wire [ENTRIES*HOLDER_W-1:0] timeout_holder;
  wire [ENTRIES-1:0] timeout_taken;
  wire [ENTRIES-1:0] forge;
  wire [ENTRIES-1:0] lost_pending;
  wire [ENTRIES-1:0] waiting;
  wire [ENTRIES*REQUESTS-1:0] older;
  wire [ENTRIES-1:0] lost_taken;
  wire [ENTRIES*FORGE_W-1:0] forge_fields;
  wire [ENTRIES-1:0] renew;
  wire [ENTRIES-1:0] kept;
  wire [ENTRIES-1:0] kept_dirty;
  wire [ENTRIES-1:0] kept_owned;
  wire [ENTRIES-1:0] successor;
  wire [ENTRIES-1:0] read_behind;
  wire [ENTRIES-1:0] lead_valid;
  wire [ENTRIES*REQUEST_W-1:0] lead;
  wire [ENTRIES-1:0] borrow;
  wire [ENTRIES*INDEX_W-1:0] source;
  wire [ENTRIES-1:0] source_valid;
  reg [ENTRIES-1:0] kept_used;
  wire [ENTRIES-1:0] keep;
  wire [ENTRIES-1:0] handable;
  wire [ENTRIES-1:0] hand;
  wire [ENTRIES-1:0] hand_write;
  wire [ENTRIES*HAND_W-1:0] hand_fields;
  wire tick;
  wire [WAIT_W-1:0] wait_limit;

  // decision of the lookup record
  wire [ENTRIES-1:0] line_match;
  wire [ENTRIES-1:0] keeper_match;
  wire [INDEX_W-1:0] keeper_index;
  wire decide;
  wire decide_successor;
  wire rec_first;
  wire snoop_decide;
  wire [SNOOP_W-1:0] snoop_slot;
  wire set_wake;
  wire [SET_W-1:0] rec_set;
  wire [2:0] d_phase;
  wire [SNOOP_W-1:0] d_waitsnp_index;
  wire [ENTRIES-1:0] d_ahead;
  wire [CLUSTERS-1:0] d_hold;
  wire [CLUSTERS*WAY_W-1:0] d_way;
  wire [HOLDERS-1:0] d_presence;
  wire [CLUSTERS-1:0] d_busy;
  wire [HOLDERS-1:0] d_snoop;
  wire [`KMR_CLUSTER_W-1:0] d_spec_cluster;
  wire [`KMR_CORE_W-1:0] d_spec_core;
  wire [`KMR_CSNP_OP_W-1:0] d_spec_op;
  wire d_fwd_after;
  wire d_escalated;
  wire d_fill_need;
  wire d_data_need;
  wire [`KMR_CORE_ST_W-1:0] d_fill_state;
  wire d_rsp_pend;
  wire d_rsp_after_wait;
  wire [`KMR_CRSPD_OP_W-1:0] d_rsp_op;
  wire [`KMR_CORE_ST_W-1:0] d_rsp_state;
  wire d_ack_wait;
  wire d_done_pend;
  wire d_wb_wait;
  wire d_present;
  wire d_evict_pend;
  wire d_answer_now;
  wire d_answer_after;
  wire [1:0] d_answer_state;
  wire d_answer_hit;
  wire d_wbsnp_pend;
  wire d_park_evict;
  wire d_lend_valid;
  wire [INDEX_W-1:0] d_lend_index;
  wire d_bcast;
  wire d_bcast_alone;
  wire [CLUSTERS-1:0] d_bcast_clusters;
  wire d_owned;
  wire d_fill_err;
  wire d_rsp_err;
  wire d_holders_any;
  wire d_borrow;
  wire d_kept_take;
  wire d_pass;
  wire d_read_chain;
  wire evict_alloc_valid;
  wire [`KMR_CLUSTER_W-1:0] evict_alloc_cluster;
  wire [LINE_W-1:0] evict_alloc_line;
  wire [HOLDERS-1:0] evict_alloc_targets;
  wire evict_alloc_owned;
  wire evict_alloc_walk;
  wire [CLUSTERS-1:0] evict_alloc_hold;
  wire [WAY_W-1:0] evict_alloc_way;
  wire free_evict_valid;
  wire [INDEX_W-1:0] free_evict_index;
  wire [CLUSTERS*WAYS-1:0] busy_decide;

  // Fields of the entries are read through one-hot selects, because index-driven reads of the
  // wide entry vectors become shifters that synthesis tries to share.
  localparam C_CLUSTER = LINE_W;
  localparam C_CORE = C_CLUSTER + `KMR_CLUSTER_W;
  localparam C_REQID = C_CORE + `KMR_CORE_W;
  localparam C_LINK = C_REQID + `KMR_REQID_W;
  localparam C_TAG = C_LINK + `KMR_LINK_W;
  localparam COMMON_W = C_TAG + `KMR_TAG_W;

  wire [ENTRIES*COMMON_W-1:0] common;
  wire [ENTRIES*(COMMON_W+`KMR_CORE_ST_W+2)-1:0] common_fill;
  wire [ENTRIES*(COMMON_W+2)-1:0] common_out;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_common
      assign common[entry*COMMON_W+:COMMON_W] = {
        src_tag[entry*`KMR_TAG_W+:`KMR_TAG_W],
        link[entry*`KMR_LINK_W+:`KMR_LINK_W],
        reqid[entry*`KMR_REQID_W+:`KMR_REQID_W],
        core[entry*`KMR_CORE_W+:`KMR_CORE_W],
        cluster[entry*`KMR_CLUSTER_W+:`KMR_CLUSTER_W],
        line[entry*LINE_W+:LINE_W]
      };
      assign common_fill[entry*(COMMON_W+`KMR_CORE_ST_W+2)+:COMMON_W+`KMR_CORE_ST_W+2] = {
        fill_beat[entry],
        fill_err[entry] | fill_contained[entry],
        fill_state[entry*`KMR_CORE_ST_W+:`KMR_CORE_ST_W],
        common[entry*COMMON_W+:COMMON_W]
      };
      assign common_out[entry*(COMMON_W+2)+:COMMON_W+2] = {
        ldat_beat[entry], mwb_ready[entry], common[entry*COMMON_W+:COMMON_W]
      };
    end
  endgenerate

  kmr_ltt_decision #(
      .ENTRIES(ENTRIES)
  ) u_decision (
      .socket_id(socket_id),
      .s_contain(s_contain),
      .s_lost_homes(s_lost_homes),
      .s_rec_valid(s_rec_valid),
      .s_rec_kind(s_rec_kind),
      .s_rec_index(s_rec_index),
      .s_rec_line(s_rec_line),
      .s_rec_cam_hit(s_rec_cam_hit),
      .s_rec_hit(s_rec_hit),
      .s_rec_hit_way(s_rec_hit_way),
      .s_rec_presence(s_rec_presence),
      .s_rec_state(s_rec_state),
      .s_rec_victim_valid(s_rec_victim_valid),
      .s_rec_victim_free(s_rec_victim_free),
      .s_rec_victim_way(s_rec_victim_way),
      .s_rec_victim_line(s_rec_victim_line),
      .s_rec_victim_presence(s_rec_victim_presence),
      .s_rec_victim_state(s_rec_victim_state),
      .s_rec_bcast_valid(s_rec_bcast_valid),
      .s_rec_uncorrectable(s_rec_uncorrectable),
      .s_valid(valid),
      .s_phase(phase),
      .s_first(first),
      .s_stale(stale),
      .s_line(line),
      .s_set(set),
      .s_cluster(cluster),
      .s_core(core),
      .s_op(op),
      .s_lop(lop),
      .s_wbq_hit(wbq_hit),
      .s_bcast_done(bcast_done),
      .s_blocking(blocking),
      .s_lendable(lendable),
      .s_waiting(waiting),
      .s_older(older),
      .s_kept(kept),
      .s_kept_dirty(kept_dirty),
      .s_kept_owned(kept_owned),
      .s_read_behind(read_behind),
      .s_hand(hand),
      .s_hand_write(hand_write),
      .s_hand_fields(hand_fields),
      .s_busy_ways(busy_decide),
      .s_evict_free(free_evict_valid),
      .m_line_match(line_match),
      .m_keeper_match(keeper_match),
      .m_keeper_index(keeper_index),
      .m_write_valid(m_dec_write_valid),
      .m_write_way(m_dec_write_way),
      .m_write_mask(m_dec_write_mask),
      .m_write_value(m_dec_write_value),
      .m_hold_valid(m_dec_hold_valid),
      .m_alloc_valid(evict_alloc_valid),
      .m_alloc_cluster(evict_alloc_cluster),
      .m_alloc_line(evict_alloc_line),
      .m_alloc_targets(evict_alloc_targets),
      .m_alloc_owned(evict_alloc_owned),
      .m_alloc_walk(evict_alloc_walk),
      .m_alloc_hold(evict_alloc_hold),
      .m_alloc_way(evict_alloc_way),
      .m_walk_taken(m_dec_walk_taken),
      .m_decide(decide),
      .m_first(rec_first),
      .m_successor(decide_successor),
      .m_snoop_decide(snoop_decide),
      .m_snoop_slot(snoop_slot),
      .m_set_wake(set_wake),
      .m_rec_set(rec_set),
      .m_phase(d_phase),
      .m_waitsnp_index(d_waitsnp_index),
      .m_ahead(d_ahead),
      .m_hold(d_hold),
      .m_way(d_way),
      .m_presence(d_presence),
      .m_busy(d_busy),
      .m_snoop(d_snoop),
      .m_spec_cluster(d_spec_cluster),
      .m_spec_core(d_spec_core),
      .m_spec_op(d_spec_op),
      .m_fwd_after(d_fwd_after),
      .m_escalated(d_escalated),
      .m_fill_need(d_fill_need),
      .m_data_need(d_data_need),
      .m_fill_state(d_fill_state),
      .m_rsp_pend(d_rsp_pend),
      .m_rsp_after_wait(d_rsp_after_wait),
      .m_rsp_op(d_rsp_op),
      .m_rsp_state(d_rsp_state),
      .m_ack_wait(d_ack_wait),
      .m_done_pend(d_done_pend),
      .m_wb_wait(d_wb_wait),
      .m_present(d_present),
      .m_evict_pend(d_evict_pend),
      .m_answer_now(d_answer_now),
      .m_answer_after(d_answer_after),
      .m_answer_state(d_answer_state),
      .m_answer_hit(d_answer_hit),
      .m_wbsnp_pend(d_wbsnp_pend),
      .m_park_evict(d_park_evict),
      .m_lend_valid(d_lend_valid),
      .m_lend_index(d_lend_index),
      .m_bcast(d_bcast),
      .m_bcast_alone(d_bcast_alone),
      .m_bcast_clusters(d_bcast_clusters),
      .m_owned(d_owned),
      .m_fill_err(d_fill_err),
      .m_rsp_err(d_rsp_err),
      .m_holders_any(d_holders_any),
      .m_borrow(d_borrow),
      .m_kept_take(d_kept_take),
      .m_pass(d_pass),
      .m_read_chain(d_read_chain)
  );

  assign m_dec_hold_way = d_way;
  assign m_dec_evict_valid = evict_alloc_valid;
  assign m_dec_evict_cluster = evict_alloc_cluster;
  assign m_dec_evict_index = free_evict_index;
  assign m_lend_valid = decide & d_lend_valid;
  assign m_lend_index = d_lend_index;

  // RSP up events and snoop filter writes
  wire [INDEX_W-1:0] rsp_index;
  wire answer_event;
  wire compack_event;
  wire wbhdr_event;
  wire [`KMR_CLUSTER_W-1:0] event_rsp_cluster;
  wire [`KMR_CRSPU_W-1:0] event_rsp_msg;
  wire [ENTRIES-1:0] free_pend;
  wire [ENTRIES-1:0] free_sent;
  wire upd_valid;
  wire forge_rsp_valid;
  wire forge_rsp_ready;
  wire [`KMR_CLUSTER_W-1:0] forge_rsp_cluster;
  wire [`KMR_CRSPU_W-1:0] forge_rsp_msg;

  kmr_ltt_rsp #(
      .ENTRIES (ENTRIES),
      .COMMON_W(COMMON_W)
  ) u_rsp (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .s_contain(s_contain),
      .s_new_valid(s_new_valid),
      .s_new_index(s_new_index),
      .s_new_cluster(s_new_cluster),
      .s_new_reqid(s_new_msg[`KMR_CREQ_REQID]),
      .s_map_cluster(s_map_cluster),
      .s_map_reqid(s_map_reqid),
      .m_map_index(m_map_index),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_ready(s_rsp_ready),
      .s_rsp_cluster(s_rsp_cluster),
      .s_rsp_msg(s_rsp_msg),
      .m_rsp_error(m_rsp_error),
      .s_forge_valid(forge_rsp_valid),
      .s_forge_ready(forge_rsp_ready),
      .s_forge_cluster(forge_rsp_cluster),
      .s_forge_msg(forge_rsp_msg),
      .s_valid(valid),
      .s_set(set),
      .s_cluster(cluster),
      .s_way(way),
      .s_presence(presence),
      .s_busy(busy),
      .s_lop(lop),
      .s_escalated(escalated),
      .s_grant_err(grant_err),
      .s_grant_state(grant_state),
      .s_fill_err(fill_err),
      .s_present(present),
      .s_bcast(bcast),
      .s_common(common),
      .s_free_pend(free_pend),
      .m_index(rsp_index),
      .m_answer(answer_event),
      .m_compack(compack_event),
      .m_wbhdr(wbhdr_event),
      .m_event_cluster(event_rsp_cluster),
      .m_event_msg(event_rsp_msg),
      .m_free_sent(free_sent),
      .m_upd_valid(upd_valid),
      .s_upd_space(s_upd_space),
      .m_upd_owner(m_upd_owner),
      .m_upd_cluster(m_upd_cluster),
      .m_upd_set(m_upd_set),
      .m_upd_way(m_upd_way),
      .m_upd_mask(m_upd_mask),
      .m_upd_value(m_upd_value)
  );

  assign m_upd_valid = upd_valid;

  // Dirty data of a line in an answer or WbData gives up the clean kept line of that line at once,
  // because a request that takes dirty data in its own broadcast round decides again with its
  // dirty flag clear, and its end would not give the line up.
  wire [ENTRIES-1:0] rsp_hot;
  wire [LINE_W-1:0] rsp_line;
  reg dirty_seen_reg;
  reg [LINE_W-1:0] dirty_line_reg;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_rsp_hot
      assign rsp_hot[entry] = rsp_index == entry;
    end
  endgenerate

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (LINE_W)
  ) u_rsp_line (
      .s_one_hot(rsp_hot),
      .s_vector (line),
      .m_value  (rsp_line)
  );

  always @(posedge clk) begin
    if (rst) begin
      dirty_seen_reg <= 1'b0;
    end else begin
      dirty_seen_reg <= answer_event & event_rsp_msg[`KMR_CRSPU_DIRTY]
          | wbhdr_event & ~event_rsp_msg[`KMR_CRSPU_CANCEL];
    end
    dirty_line_reg <= rsp_line;
  end

  // free entries and repeated lookups
  wire [INDEX_W-1:0] retry_index;

  kmr_ltt_issue #(
      .ENTRIES (ENTRIES),
      .COMMON_W(COMMON_W)
  ) u_issue (
      .clk(clk),
      .rst(rst),
      .s_valid(valid),
      .s_retry(retry),
      .s_in_cam(in_cam),
      .s_common(common),
      .m_free_request_valid(m_free_request_valid),
      .m_free_request_index(m_free_request_index),
      .m_free_snoop_valid(m_free_snoop_valid),
      .m_free_snoop_index(m_free_snoop_index),
      .m_free_evict_valid(free_evict_valid),
      .m_free_evict_index(free_evict_index),
      .m_retry_valid(m_retry_valid),
      .m_retry_index(retry_index),
      .m_retry_line(m_retry_line),
      .m_retry_cluster(m_retry_cluster),
      .m_retry_insert(m_retry_insert),
      .s_retry_taken(s_retry_taken)
  );

  assign m_retry_index = retry_index;

  // end of operations and busy ways
  wire end_any;
  wire [ENTRIES-1:0] end_grant;
  wire [INDEX_W-1:0] end_index;
  wire [LINE_W-1:0] end_line;
  wire snoop_end;
  wire set_free;
  wire evict_end;
  wire end_parked;
  wire end_successor;
  wire end_renew;
  // kept lines that a request may still fill from
  always @* begin : b_kept_used
    integer scan_user;
    kept_used = {ENTRIES{1'b0}};
    for (scan_user = 0; scan_user < ENTRIES; scan_user = scan_user + 1) begin
      if (source_valid[scan_user]) begin
        kept_used[source[scan_user*INDEX_W+:INDEX_W]] = 1'b1;
      end
    end
  end

  wire end_keep;
  wire [ENTRIES-1:0] peek_taken;
  wire [INDEX_W-1:0] hand_pred;
  wire hand_pred_acked;
  wire [HAND_W-1:0] hand_owed;

  kmr_ltt_end #(
      .ENTRIES (ENTRIES),
      .COMMON_W(COMMON_W)
  ) u_end (
      .clk(clk),
      .rst(rst),
      .s_end_ready(end_ready & ~s_upd_pending),
      .s_phase(phase),
      .s_successor(successor),
      .s_renew(renew),
      .s_keep(keep),
      .s_handable(handable),
      .s_escalated(escalated),
      .s_grant_state(grant_state),
      .s_common(common),
      .s_set(set),
      .s_hold(hold),
      .s_way(way),
      .s_upd_valid(upd_valid),
      .s_upd_index(rsp_index),
      .s_acked_valid(compack_event),
      .s_acked_index(rsp_index),
      .m_end_valid(end_any),
      .m_end_grant(end_grant),
      .m_end_index(end_index),
      .m_end_line(end_line),
      .m_snoop_end(snoop_end),
      .m_set_free(set_free),
      .m_evict_end(evict_end),
      .m_end_parked(end_parked),
      .m_end_successor(end_successor),
      .m_end_renew(end_renew),
      .m_end_keep(end_keep),
      .m_peek_valid(m_peek_valid),
      .m_peek_index(m_peek_index),
      .m_peek_taken(peek_taken),
      .m_hand_pred(hand_pred),
      .m_hand_acked(hand_pred_acked),
      .m_hand_fields(hand_owed),
      .s_busy_query_valid(s_busy_query_valid),
      .s_busy_query_set(s_busy_query_set),
      .m_busy_ways(m_busy_ways),
      .m_busy_decide(busy_decide)
  );

  assign m_remove_valid = end_any;
  assign m_remove_index = end_index;

  // Requests queued behind each request. The nearest request ahead of a chained entry is its
  // predecessor or, behind a home snoop, the one that the snoop found ahead of itself.
  localparam LEAD_W = 1 + REQUEST_W;

  wire [ENTRIES*LEAD_W-1:0] ahead_lead;
  wire [REQUESTS*LEAD_W-1:0] request_lead;
  wire [ENTRIES-1:0] pred_hot;
  wire rec_lead_found;
  wire [REQUEST_W-1:0] rec_lead;
  wire rec_lead_valid;
  wire leave_found;
  wire [REQUEST_W-1:0] leave_lead;
  wire [REQUESTS-1:0] queued_unique;
  wire [REQUESTS-1:0] request_match;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_lead
      localparam integer SELF = entry % REQUESTS;

      assign ahead_lead[entry*LEAD_W+:LEAD_W] = (entry < REQUESTS) ? {1'b1, SELF[REQUEST_W-1:0]}
          : (entry < FIRST_EVICT) ? {lead_valid[entry], lead[entry*REQUEST_W+:REQUEST_W]}
          : {LEAD_W{1'b0}};
      assign pred_hot[entry] = s_rec_cam_pred == entry;
    end
    for (entry = 0; entry < REQUESTS; entry = entry + 1) begin : g_request_lead
      assign request_lead[entry*LEAD_W+:LEAD_W] = {
        lead_valid[entry], lead[entry*REQUEST_W+:REQUEST_W]
      };
    end
  endgenerate

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (LEAD_W)
  ) u_lead_select (
      .s_one_hot(pred_hot),
      .s_vector (ahead_lead),
      .m_value  ({rec_lead_found, rec_lead})
  );

  // a lead that has ended since the lookup read the chain no longer counts
  assign request_match  = line_match[REQUESTS-1:0];
  assign rec_lead_valid = rec_lead_found & request_match[rec_lead];

  kmr_ltt_select #(
      .ENTRIES(REQUESTS),
      .WIDTH  (LEAD_W)
  ) u_leave_select (
      .s_one_hot(end_grant[REQUESTS-1:0]),
      .s_vector (request_lead),
      .m_value  ({leave_found, leave_lead})
  );

  kmr_ltt_unique u_unique (
      .clk(clk),
      .rst(rst),
      .s_read_unique(unique_read[REQUESTS-1:0]),
      .s_ended(end_grant[REQUESTS-1:0] & {REQUESTS{end_any}}),
      .s_chain_valid(decide_successor & rec_lead_valid),
      .s_chain_lead(rec_lead),
      .s_leave_valid(end_any & leave_found),
      .s_leave_lead(leave_lead),
      .s_esc_taken(m_esc_valid & m_esc_ready),
      .s_esc_index(m_esc_index[REQUEST_W-1:0]),
      .m_unique(queued_unique),
      .m_upgrade_valid(m_upgrade_valid),
      .m_upgrade_index(m_upgrade_index),
      .m_upgrade_unique(m_upgrade_unique)
  );

  // snoops, completions and done of each port
  localparam SPEC_W = `KMR_CSNP_OP_W + `KMR_CORE_W + `KMR_CLUSTER_W;
  localparam RSP_W = `KMR_CRSPD_OP_W + 1 + `KMR_CORE_ST_W;

  wire [CLUSTERS-1:0] snp_load;
  wire [CLUSTERS*INDEX_W-1:0] snp_index;
  wire [CLUSTERS*`KMR_CORE_W-1:0] snp_core;
  wire [CLUSTERS-1:0] rsp_load;
  wire [CLUSTERS*INDEX_W-1:0] rsp_index_pick;
  wire [CLUSTERS-1:0] done_any;
  wire [CLUSTERS*INDEX_W-1:0] done_index;
  wire [ENTRIES*SPEC_W-1:0] spec;
  wire [ENTRIES*RSP_W-1:0] rsp_fields;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_port_fields
      assign spec[entry*SPEC_W+:SPEC_W] = {
        spec_op[entry*`KMR_CSNP_OP_W+:`KMR_CSNP_OP_W],
        spec_core[entry*`KMR_CORE_W+:`KMR_CORE_W],
        spec_cluster[entry*`KMR_CLUSTER_W+:`KMR_CLUSTER_W]
      };
      assign rsp_fields[entry*RSP_W+:RSP_W] = {
        rsp_op[entry*`KMR_CRSPD_OP_W+:`KMR_CRSPD_OP_W],
        rsp_err[entry],
        rsp_state[entry*`KMR_CORE_ST_W+:`KMR_CORE_ST_W]
      };
    end
  endgenerate

  genvar port;
  generate
    for (port = 0; port < CLUSTERS; port = port + 1) begin : g_port
      wire [ENTRIES*CORES-1:0] port_snoop;
      wire [ENTRIES-1:0] rsp_request;
      wire [ENTRIES-1:0] done_request;
      genvar candidate;

      for (candidate = 0; candidate < ENTRIES; candidate = candidate + 1) begin : g_candidate
        wire in_port;

        assign in_port = cluster[candidate*`KMR_CLUSTER_W+:`KMR_CLUSTER_W] == port;
        assign port_snoop[candidate*CORES+:CORES] = snoop[candidate*HOLDERS+port*CORES+:CORES];
        assign rsp_request[candidate] = rsp_pend[candidate] & in_port;
        assign done_request[candidate] = done_pend[candidate] & in_port;
      end

      kmr_ltt_port #(
          .ENTRIES(ENTRIES)
      ) u_port (
          .clk(clk),
          .rst(rst),
          .slice_id(slice_id),
          .s_port(port),
          .s_snoop(port_snoop),
          .s_spec(spec),
          .s_common(common),
          .s_rsp_request(rsp_request),
          .s_rsp_fields(rsp_fields),
          .s_done_request(done_request),
          .s_contain(s_contain[port*CORES+:CORES]),
          .m_snp_valid(m_cl_snp_valid[port]),
          .m_snp_ready(m_cl_snp_ready[port]),
          .m_snp_msg(m_cl_snp_msg[port*`KMR_CSNP_W+:`KMR_CSNP_W]),
          .m_snp_sent(snp_load[port]),
          .m_snp_index(snp_index[port*INDEX_W+:INDEX_W]),
          .m_snp_core(snp_core[port*`KMR_CORE_W+:`KMR_CORE_W]),
          .m_rsp_valid(m_cl_rsp_valid[port]),
          .m_rsp_ready(m_cl_rsp_ready[port]),
          .m_rsp_msg(m_cl_rsp_msg[port*`KMR_CRSPD_W+:`KMR_CRSPD_W]),
          .m_rsp_sent(rsp_load[port]),
          .m_rsp_index(rsp_index_pick[port*INDEX_W+:INDEX_W]),
          .m_done_valid(m_cl_done_valid[port]),
          .m_done_reqid(m_cl_done_reqid[port*`KMR_REQID_W+:`KMR_REQID_W]),
          .m_done_sent(done_any[port]),
          .m_done_index(done_index[port*INDEX_W+:INDEX_W])
      );
    end
  endgenerate

  // single streams toward the remote side and the link
  wire esc_load;
  wire [INDEX_W-1:0] esc_pick;
  wire ack_load;
  wire [INDEX_W-1:0] ack_pick;
  wire [INDEX_W-1:0] ack_index;
  wire evict_load;
  wire [INDEX_W-1:0] evict_pick;
  wire [INDEX_W-1:0] evict_index;
  wire wbsnp_load;
  wire [INDEX_W-1:0] wbsnp_pick;
  wire lrsp_load;
  wire [INDEX_W-1:0] lrsp_pick;

  kmr_ltt_streams #(
      .ENTRIES(ENTRIES)
  ) u_streams (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .s_esc_pend(esc_pend),
      .s_unique(queued_unique),
      .s_ack_pend(ack_pend),
      .s_evict_pend(evict_pend),
      .s_wbsnp_pend(wbsnp_pend),
      .s_lrsp_pend(lrsp_pend),
      .s_line(line),
      .s_link(link),
      .s_src_tag(src_tag),
      .s_wbq_index(wbq_index),
      .s_answer_hit(answer_hit),
      .s_answer_state(answer_state),
      .m_esc_sent(esc_load),
      .m_esc_pick(esc_pick),
      .m_ack_sent(ack_load),
      .m_ack_pick(ack_pick),
      .m_ack_entry(ack_index),
      .m_evict_sent(evict_load),
      .m_evict_pick(evict_pick),
      .m_evict_entry(evict_index),
      .m_wbsnp_sent(wbsnp_load),
      .m_wbsnp_pick(wbsnp_pick),
      .m_lrsp_sent(lrsp_load),
      .m_lrsp_pick(lrsp_pick),
      .m_esc_valid(m_esc_valid),
      .m_esc_ready(m_esc_ready),
      .m_esc_index(m_esc_index),
      .m_esc_line(m_esc_line),
      .m_esc_unique(m_esc_unique),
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
      .m_ln_rsp_valid(m_ln_rsp_valid),
      .m_ln_rsp_ready(m_ln_rsp_ready),
      .m_ln_rsp_link(m_ln_rsp_link),
      .m_ln_rsp_msg(m_ln_rsp_msg)
  );


  // line buffer reads of fills, SnpRespData and writebacks
  wire fill_any;
  wire [INDEX_W-1:0] fill_pick;
  wire out_take;
  wire out_is_wb;
  wire [INDEX_W-1:0] out_index;

  kmr_ltt_read #(
      .ENTRIES (ENTRIES),
      .COMMON_W(COMMON_W)
  ) u_read (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .s_fill_ready(fill_ready),
      .s_fill_space(s_fill_space),
      .s_common_fill(common_fill),
      .s_ldat_ready(ldat_ready),
      .s_ldat_space(s_ldat_space),
      .s_mwb_ready(mwb_ready),
      .s_mwb_beat(mwb_beat),
      .s_wb_space(s_wb_space),
      .s_mwb_hold(line_match & {ENTRIES{decide}}),
      .s_fill_borrow(borrow),
      .s_fill_source(source),
      .s_common_out(common_out),
      .s_lend_valid(snoop_decide),
      .s_lend_slot(snoop_slot),
      .s_lend_taken(d_lend_valid),
      .s_lend_index(d_lend_index),
      .m_fill_read_valid(m_fill_read_valid),
      .m_fill_read_index(m_fill_read_index),
      .m_fill_read_beat(m_fill_read_beat),
      .m_fill_read_cluster(m_fill_read_cluster),
      .m_fill_read_header(m_fill_read_header),
      .m_out_read_valid(m_out_read_valid),
      .m_out_read_index(m_out_read_index),
      .m_out_read_beat(m_out_read_beat),
      .m_out_read_wb(m_out_read_wb),
      .m_out_read_link(m_out_read_link),
      .m_out_read_header(m_out_read_header),
      .m_out_read_line(m_out_read_line),
      .m_fill_sent(fill_any),
      .m_fill_pick(fill_pick),
      .m_out_sent(out_take),
      .m_out_is_wb(out_is_wb),
      .m_out_index(out_index)
  );

  // core timeout, containment and messages made up for contained cores
  kmr_ltt_contain #(
      .ENTRIES (ENTRIES),
      .COMMON_W(COMMON_W),
      .WAIT_W  (WAIT_W)
  ) u_contain (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .cfg_timeout_core(cfg_timeout_core),
      .m_tick(tick),
      .m_wait_limit(wait_limit),
      .s_forge(forge),
      .s_forge_fields(forge_fields),
      .s_common(common),
      .s_timeout(timeout_pending),
      .s_timeout_holder(timeout_holder),
      .s_contain_request(contain_request),
      .m_timeout_taken(timeout_taken),
      .s_lost(lost_pending),
      .m_lost_taken(lost_taken),
      .m_rsp_valid(forge_rsp_valid),
      .m_rsp_ready(forge_rsp_ready),
      .m_rsp_cluster(forge_rsp_cluster),
      .m_rsp_msg(forge_rsp_msg),
      .m_dat_valid(m_forge_dat_valid),
      .m_dat_ready(s_forge_dat_ready),
      .m_dat_index(m_forge_dat_index),
      .m_dat_beat(m_forge_dat_beat),
      .m_contain_core(m_contain_core),
      .m_timeout_valid(m_timeout_valid),
      .m_timeout_ready(m_timeout_ready),
      .m_timeout_cluster(m_timeout_cluster),
      .m_timeout_core(m_timeout_core),
      .m_timeout_line(m_timeout_line),
      .m_lost_valid(m_lost_valid),
      .m_lost_ready(m_lost_ready),
      .m_lost_line(m_lost_line)
  );

  // entries
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [CLUSTERS-1:0] sent;
      wire is_new;
      wire is_snoop_alloc;
      genvar sent_port;

      for (sent_port = 0; sent_port < CLUSTERS; sent_port = sent_port + 1) begin : g_sent
        assign sent[sent_port] = snp_load[sent_port]
            & (snp_index[sent_port*INDEX_W+:INDEX_W] == entry);
      end

      wire is_evict_alloc;

      assign is_new = s_new_valid & (s_new_index == entry);
      assign is_snoop_alloc = s_snoop_valid & (s_snoop_index == entry);
      assign is_evict_alloc = evict_alloc_valid & (free_evict_index == entry);

      kmr_ltt_entry #(
          .SNOOP  ((entry >= REQUESTS) && (entry < FIRST_EVICT)),
          .EVICT  (entry >= FIRST_EVICT),
          .ENTRIES(ENTRIES),
          .WAIT_W (WAIT_W)
      ) u_entry (
          .clk(clk),
          .rst(rst),
          .s_alloc((entry >= FIRST_EVICT) ? is_evict_alloc : is_new | is_snoop_alloc),
          .s_alloc_line((entry >= FIRST_EVICT) ? evict_alloc_line
              : is_new ? s_new_msg[`KMR_CREQ_LINE] : s_snoop_msg[`KMR_LMSG_LINE]),
          .s_alloc_cluster((entry >= FIRST_EVICT) ? evict_alloc_cluster : s_new_cluster),
          .s_alloc_core(s_new_msg[`KMR_CREQ_CORE]),
          .s_alloc_reqid(s_new_msg[`KMR_CREQ_REQID]),
          .s_alloc_op(s_new_msg[`KMR_CREQ_OP]),
          .s_alloc_link(s_snoop_link),
          .s_alloc_src_tag(s_snoop_msg[`KMR_LMSG_SRC_TAG]),
          .s_alloc_lop(s_snoop_msg[`KMR_LMSG_OP]),
          .s_alloc_targets(evict_alloc_targets),
          .s_issue(s_retry_taken & (retry_index == entry)),
          .s_wake(s_wake_valid & (s_wake_index == entry)),
          .s_successor(decide_successor & (s_rec_cam_pred == entry)),
          .s_lead_set((entry < REQUESTS) ? decide_successor & (s_rec_index == entry)
              : (entry < FIRST_EVICT) & snoop_decide & rec_first & s_rec_cam_hit
              & (s_rec_index == entry)),
          .s_lead_valid(rec_lead_valid),
          .s_lead(rec_lead),
          .s_snoop_end_valid(snoop_end),
          .s_snoop_end_index(end_index[SNOOP_W-1:0]),
          .s_set_free_valid(set_free),
          .s_set_free_set(`KMR_SF_SET_OF(end_line)),
          .s_set_wake_valid(set_wake),
          .s_set_wake_set(rec_set),
          .s_waiting(waiting[REQUESTS-1:0]),
          .s_blocking(blocking),
          .s_ended(end_grant & {ENTRIES{end_any}}),
          .s_line_end_valid(end_any),
          .s_line_end_line(end_line),
          .s_set_write_valid(upd_valid & s_upd_space),
          .s_set_write_set(m_upd_set),
          .s_evict_end_valid(evict_end),
          .s_hand(s_hand_valid & (s_hand_index == entry)),
          .s_hand_pred(hand_pred),
          .s_hand_acked(hand_pred_acked),
          .s_hand_cluster(hand_owed[0+:`KMR_CLUSTER_W]),
          .s_hand_core(hand_owed[`KMR_CLUSTER_W+:`KMR_CORE_W]),
          .s_hand_way(hand_owed[`KMR_CLUSTER_W+`KMR_CORE_W+:WAY_W]),
          .s_hand_escalated(hand_owed[HAND_W-2]),
          .s_hand_owned(hand_owed[HAND_W-1]),
          .s_peek_taken(peek_taken[entry]),
          .s_end_valid(end_any),
          .s_end_index(end_index),
          .s_end_keep(end_keep),
          .s_acked_valid(compack_event),
          .s_acked_index(rsp_index),
          .s_line_end_parked(end_parked),
          .s_line_end_successor(end_successor),
          .s_line_end_renew(end_renew),
          .s_keeper_release((snoop_decide & (d_phase == PHASE_ACTIVE) | decide & d_kept_take)
              & keeper_match[entry]),
          .s_kept_used(kept_used[entry]),
          .s_read_chained(decide & d_read_chain & line_match[entry]),
          .s_dirty_seen(dirty_seen_reg & (dirty_line_reg == line[entry*LINE_W+:LINE_W])),
          .s_lend(decide & d_lend_valid & (d_lend_index == entry)),
          .s_snoop_waits(snoop_decide & d_ahead[entry] & ~d_lend_valid),
          .s_lend_snoop(snoop_slot),
          .s_wb_left(s_wb_left & (s_wb_left_index == entry)),
          .s_wb_left_beat(s_wb_left_beat),
          .s_stream_held(m_evict_valid & (evict_index == entry) | m_ack_valid & (ack_index == entry)),
          .s_decide(decide & (s_rec_index == entry)),
          .d_phase(d_phase),
          .d_waitsnp_index(d_waitsnp_index),
          .d_ahead(d_ahead),
          .d_hold(d_hold),
          .d_hit(s_rec_hit),
          .d_way(d_way),
          .d_presence(d_presence),
          .d_busy(d_busy),
          .d_snoop(d_snoop),
          .d_spec_cluster(d_spec_cluster),
          .d_spec_core(d_spec_core),
          .d_spec_op(d_spec_op),
          .d_fwd_after(d_fwd_after),
          .d_escalated(d_escalated),
          .d_fill_need(d_fill_need),
          .d_data_need(d_data_need),
          .d_fill_state(d_fill_state),
          .d_rsp_pend(d_rsp_pend),
          .d_rsp_after_wait(d_rsp_after_wait),
          .d_rsp_op(d_rsp_op),
          .d_rsp_state(d_rsp_state),
          .d_ack_wait(d_ack_wait),
          .d_done_pend(d_done_pend),
          .d_wb_wait(d_wb_wait),
          .d_present(d_present),
          .d_evict_pend(d_evict_pend),
          .d_answer_now(d_answer_now),
          .d_answer_after(d_answer_after),
          .d_answer_state(d_answer_state),
          .d_answer_hit(d_answer_hit),
          .d_wbsnp_pend(d_wbsnp_pend),
          .d_park_evict(d_park_evict),
          .d_lend_valid(d_lend_valid),
          .d_bcast(d_bcast),
          .d_bcast_alone(d_bcast_alone),
          .d_bcast_clusters(d_bcast_clusters),
          .d_owned(d_owned),
          .d_fill_err(d_fill_err),
          .d_rsp_err(d_rsp_err),
          .d_holders_any(d_holders_any),
          .d_keeper_valid(|keeper_match),
          .d_keeper_index(keeper_index),
          .d_borrow(d_borrow),
          .d_pass(d_pass),
          .s_alloc_owned(evict_alloc_owned),
          .s_alloc_walk(evict_alloc_walk),
          .s_alloc_hold(evict_alloc_hold),
          .s_alloc_way(evict_alloc_way),
          .s_free_sent(free_sent[entry]),
          .s_lost_taken(lost_taken[entry]),
          .s_contain(s_contain),
          .s_tick(tick),
          .s_wait_limit(wait_limit),
          .s_timeout_taken(timeout_taken[entry]),
          .s_answer_forged(forge_rsp_valid),
          .s_wbq_valid(s_wbq_valid & (s_wbq_entry == entry)),
          .s_wbq_hit(s_wbq_hit),
          .s_wbq_index(s_wbq_index),
          .s_answer(answer_event & (rsp_index == entry)),
          .s_answer_cluster(event_rsp_cluster),
          .s_answer_core(event_rsp_msg[`KMR_CRSPU_CORE]),
          .s_answer_op(event_rsp_msg[`KMR_CRSPU_OP]),
          .s_answer_state(event_rsp_msg[`KMR_CRSPU_STATE]),
          .s_answer_dirty(event_rsp_msg[`KMR_CRSPU_DIRTY]),
          .s_answer_hit(event_rsp_msg[`KMR_CRSPU_HIT]),
          .s_answer_evicting(event_rsp_msg[`KMR_CRSPU_EVICTING]),
          .s_compack(compack_event & (rsp_index == entry)),
          .s_wbhdr(wbhdr_event & (rsp_index == entry)),
          .s_wbhdr_cancel(event_rsp_msg[`KMR_CRSPU_CANCEL]),
          .s_beat(s_beat_valid & (s_beat_index == entry)),
          .s_beat_index(s_beat_number),
          .s_grant(s_grant_valid & ({1'b0, s_grant_index} == entry)),
          .s_grant_beat(s_grant_beat),
          .s_grant_state(s_grant_state),
          .s_grant_err(s_grant_err),
          .s_snp_sent(sent),
          .s_snp_sent_core(snp_core),
          .s_rsp_sent(|(rsp_load & {
            rsp_index_pick[3*INDEX_W+:INDEX_W] == entry,
            rsp_index_pick[2*INDEX_W+:INDEX_W] == entry,
            rsp_index_pick[1*INDEX_W+:INDEX_W] == entry,
            rsp_index_pick[0*INDEX_W+:INDEX_W] == entry
          })),
          .s_fill_sent(fill_any & (fill_pick == entry)),
          .s_mwb_sent(out_take & out_is_wb & (out_index == entry)),
          .s_ldat_sent(out_take & ~out_is_wb & (out_index == entry)),
          .s_lrsp_sent(lrsp_load & (lrsp_pick == entry)),
          .s_esc_sent(esc_load & (esc_pick == entry)),
          .s_ack_sent(ack_load & (ack_pick == entry)),
          .s_evict_sent(evict_load & (evict_pick == entry)),
          .s_wbsnp_sent(wbsnp_load & (wbsnp_pick == entry)),
          .s_done_sent(|(done_any & {
            done_index[3*INDEX_W+:INDEX_W] == entry,
            done_index[2*INDEX_W+:INDEX_W] == entry,
            done_index[1*INDEX_W+:INDEX_W] == entry,
            done_index[0*INDEX_W+:INDEX_W] == entry
          })),
          .s_end(end_any & end_grant[entry]),
          .m_valid(valid[entry]),
          .m_phase(phase[entry*3+:3]),
          .m_first(first[entry]),
          .m_stale(stale[entry]),
          .m_woken(woken[entry]),
          .m_line(line[entry*LINE_W+:LINE_W]),
          .m_set(set[entry*SET_W+:SET_W]),
          .m_cluster(cluster[entry*`KMR_CLUSTER_W+:`KMR_CLUSTER_W]),
          .m_core(core[entry*`KMR_CORE_W+:`KMR_CORE_W]),
          .m_reqid(reqid[entry*`KMR_REQID_W+:`KMR_REQID_W]),
          .m_op(op[entry*`KMR_CREQ_OP_W+:`KMR_CREQ_OP_W]),
          .m_link(link[entry*`KMR_LINK_W+:`KMR_LINK_W]),
          .m_src_tag(src_tag[entry*`KMR_TAG_W+:`KMR_TAG_W]),
          .m_lop(lop[entry*`KMR_LOP_W+:`KMR_LOP_W]),
          .m_wbq_hit(wbq_hit[entry]),
          .m_wbq_index(wbq_index[entry*WB_W+:WB_W]),
          .m_hold(hold[entry*CLUSTERS+:CLUSTERS]),
          .m_way(way[entry*CLUSTERS*WAY_W+:CLUSTERS*WAY_W]),
          .m_presence(presence[entry*HOLDERS+:HOLDERS]),
          .m_busy(busy[entry*CLUSTERS+:CLUSTERS]),
          .m_snoop(snoop[entry*HOLDERS+:HOLDERS]),
          .m_spec_cluster(spec_cluster[entry*`KMR_CLUSTER_W+:`KMR_CLUSTER_W]),
          .m_spec_core(spec_core[entry*`KMR_CORE_W+:`KMR_CORE_W]),
          .m_spec_op(spec_op[entry*`KMR_CSNP_OP_W+:`KMR_CSNP_OP_W]),
          .m_blocking(blocking[entry]),
          .m_end_ready(end_ready[entry]),
          .m_retry(retry[entry]),
          .m_rsp_pend(rsp_pend[entry]),
          .m_rsp_op(rsp_op[entry*`KMR_CRSPD_OP_W+:`KMR_CRSPD_OP_W]),
          .m_rsp_state(rsp_state[entry*`KMR_CORE_ST_W+:`KMR_CORE_ST_W]),
          .m_fill_ready(fill_ready[entry]),
          .m_fill_beat(fill_beat[entry]),
          .m_fill_state(fill_state[entry*`KMR_CORE_ST_W+:`KMR_CORE_ST_W]),
          .m_fill_err(fill_err[entry]),
          .m_fill_contained(fill_contained[entry]),
          .m_escalated(escalated[entry]),
          .m_esc_pend(esc_pend[entry]),
          .m_unique(unique_read[entry]),
          .m_grant_state(grant_state[entry*2+:2]),
          .m_grant_err(grant_err[entry]),
          .m_ack_pend(ack_pend[entry]),
          .m_evict_pend(evict_pend[entry]),
          .m_done_pend(done_pend[entry]),
          .m_mwb_ready(mwb_ready[entry]),
          .m_mwb_beat(mwb_beat[entry]),
          .m_present(present[entry]),
          .m_lrsp_pend(lrsp_pend[entry]),
          .m_ldat_ready(ldat_ready[entry]),
          .m_ldat_beat(ldat_beat[entry]),
          .m_answer_state(answer_state[entry*2+:2]),
          .m_answer_hit(answer_hit[entry]),
          .m_wbsnp_pend(wbsnp_pend[entry]),
          .m_lendable(lendable[entry]),
          .m_wb_drop(m_wb_drop[entry]),
          .m_bcast(bcast[entry]),
          .m_bcast_done(bcast_done[entry*CLUSTERS+:CLUSTERS]),
          .m_in_cam(in_cam[entry]),
          .m_rsp_err(rsp_err[entry]),
          .m_contain(contain_request[entry*HOLDERS+:HOLDERS]),
          .m_timeout(timeout_pending[entry]),
          .m_timeout_holder(timeout_holder[entry*HOLDER_W+:HOLDER_W]),
          .m_forge(forge[entry]),
          .m_forge_kind(forge_fields[entry*FORGE_W+:2]),
          .m_forge_holder(forge_fields[entry*FORGE_W+2+:HOLDER_W]),
          .m_forge_data(forge_fields[entry*FORGE_W+2+HOLDER_W]),
          .m_forge_beat(forge_fields[entry*FORGE_W+3+HOLDER_W]),
          .m_forge_hit(forge_fields[entry*FORGE_W+4+HOLDER_W]),
          .m_beat_drop(m_beat_drop[entry]),
          .m_free_pend(free_pend[entry]),
          .m_lost(lost_pending[entry]),
          .m_waiting(waiting[entry]),
          .m_older(older[entry*REQUESTS+:REQUESTS]),
          .m_renew(renew[entry]),
          .m_kept(kept[entry]),
          .m_kept_dirty(kept_dirty[entry]),
          .m_kept_owned(kept_owned[entry]),
          .m_successor(successor[entry]),
          .m_read_behind(read_behind[entry]),
          .m_borrow(borrow[entry]),
          .m_source(source[entry*INDEX_W+:INDEX_W]),
          .m_source_valid(source_valid[entry]),
          .m_keep(keep[entry]),
          .m_handable(handable[entry]),
          .m_hand(hand[entry]),
          .m_hand_write(hand_write[entry]),
          .m_hand_fields(hand_fields[entry*HAND_W+:HAND_W]),
          .m_lead_valid(lead_valid[entry]),
          .m_lead(lead[entry*REQUEST_W+:REQUEST_W])
      );
    end
  endgenerate

  wire unused_fields;
  assign unused_fields = ^{
    woken,
    s_snoop_msg[63:60],
    s_snoop_msg[47:40],
    event_rsp_msg[`KMR_CRSPU_ID],
    unique_read[ENTRIES-1:REQUESTS],
    lead_valid[ENTRIES-1:FIRST_EVICT],
    lead[ENTRIES*REQUEST_W-1:FIRST_EVICT*REQUEST_W]
  };

endmodule
