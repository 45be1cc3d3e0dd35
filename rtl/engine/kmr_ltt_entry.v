`include "kmr_defs.vh"

module kmr_ltt_entry #(
    parameter SNOOP   = 0,
    parameter EVICT   = 0,
    parameter ENTRIES = `KMR_LTT_ENTRIES,
    parameter WAIT_W  = 17
) (
    input clk,
    input rst,

    // allocation and lookup issue
    input s_alloc,
    input [`KMR_LINE_W-1:0] s_alloc_line,
    input [`KMR_CLUSTER_W-1:0] s_alloc_cluster,
    input [`KMR_CORE_W-1:0] s_alloc_core,
    input [`KMR_REQID_W-1:0] s_alloc_reqid,
    input [`KMR_CREQ_OP_W-1:0] s_alloc_op,
    input [`KMR_LINK_W-1:0] s_alloc_link,
    input [`KMR_TAG_W-1:0] s_alloc_src_tag,
    input [`KMR_LOP_W-1:0] s_alloc_lop,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_alloc_targets,
    input s_issue,

    // wake sources
    input s_wake,
    input s_successor,
    input s_lead_set,
    input s_lead_valid,
    input [$clog2(`KMR_LTT_REQ_ENTRIES)-1:0] s_lead,
    input s_snoop_end_valid,
    input [$clog2(`KMR_LTT_SNP_ENTRIES)-1:0] s_snoop_end_index,
    input s_set_free_valid,
    input [`KMR_SF_SET_W-1:0] s_set_free_set,
    input s_set_wake_valid,
    input [`KMR_SF_SET_W-1:0] s_set_wake_set,
    input [`KMR_LTT_REQ_ENTRIES-1:0] s_waiting,
    input [ENTRIES-1:0] s_blocking,
    input [ENTRIES-1:0] s_ended,
    input s_line_end_valid,
    input [`KMR_LINE_W-1:0] s_line_end_line,
    input s_set_write_valid,
    input [`KMR_SF_SET_W-1:0] s_set_write_set,
    input s_evict_end_valid,

    // early wake by the operation ahead, which owes only its CompAck, and the ending operation
    input s_hand,
    input [$clog2(ENTRIES)-1:0] s_hand_pred,
    input s_hand_acked,
    input [`KMR_CLUSTER_W-1:0] s_hand_cluster,
    input [`KMR_CORE_W-1:0] s_hand_core,
    input [`KMR_SF_WAY_W-1:0] s_hand_way,
    input s_hand_escalated,
    input s_hand_owned,
    input s_peek_taken,
    input s_end_valid,
    input [$clog2(ENTRIES)-1:0] s_end_index,
    input s_end_keep,
    input s_acked_valid,
    input [$clog2(ENTRIES)-1:0] s_acked_index,

    // the ending operation of a line, and a home snoop that takes a kept line
    input s_line_end_parked,
    input s_line_end_successor,
    input s_line_end_renew,
    input s_keeper_release,
    input s_kept_used,
    input s_read_chained,
    input s_dirty_seen,

    // a home snoop takes the entry's dirty line, and the entry's writeback, Evict and CompAck
    // have left
    input s_lend,
    input s_snoop_waits,
    input [$clog2(`KMR_LTT_SNP_ENTRIES)-1:0] s_lend_snoop,
    input s_wb_left,
    input s_wb_left_beat,
    input s_stream_held,

    // decision
    input s_decide,
    input [2:0] d_phase,
    input [$clog2(`KMR_LTT_SNP_ENTRIES)-1:0] d_waitsnp_index,
    input [ENTRIES-1:0] d_ahead,
    input [`KMR_CLUSTERS-1:0] d_hold,
    input [`KMR_CLUSTERS-1:0] d_hit,
    input [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] d_way,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] d_presence,
    input [`KMR_CLUSTERS-1:0] d_busy,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] d_snoop,
    input [`KMR_CLUSTER_W-1:0] d_spec_cluster,
    input [`KMR_CORE_W-1:0] d_spec_core,
    input [`KMR_CSNP_OP_W-1:0] d_spec_op,
    input d_fwd_after,
    input d_escalated,
    input d_fill_need,
    input d_data_need,
    input [`KMR_CORE_ST_W-1:0] d_fill_state,
    input d_rsp_pend,
    input d_rsp_after_wait,
    input [`KMR_CRSPD_OP_W-1:0] d_rsp_op,
    input [`KMR_CORE_ST_W-1:0] d_rsp_state,
    input d_ack_wait,
    input d_done_pend,
    input d_wb_wait,
    input d_present,
    input d_evict_pend,
    input d_answer_now,
    input d_answer_after,
    input [1:0] d_answer_state,
    input d_answer_hit,
    input d_wbsnp_pend,
    input d_park_evict,
    input d_lend_valid,
    input d_bcast,
    input d_bcast_alone,
    input [`KMR_CLUSTERS-1:0] d_bcast_clusters,
    input d_owned,
    input d_fill_err,
    input d_rsp_err,
    input d_holders_any,
    input d_keeper_valid,
    input [$clog2(ENTRIES)-1:0] d_keeper_index,
    input d_borrow,
    input d_pass,
    input s_alloc_owned,
    input s_alloc_walk,
    input [`KMR_CLUSTERS-1:0] s_alloc_hold,
    input [`KMR_SF_WAY_W-1:0] s_alloc_way,
    input s_free_sent,
    input s_lost_taken,

    // contained cores and the core timeout
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain,
    input s_tick,
    input [WAIT_W-1:0] s_wait_limit,
    input s_timeout_taken,
    input s_answer_forged,

    // writeback buffer search result of a snoop
    input s_wbq_valid,
    input s_wbq_hit,
    input [$clog2(`KMR_WB_ENTRIES)-1:0] s_wbq_index,

    // events
    input s_answer,
    input [`KMR_CLUSTER_W-1:0] s_answer_cluster,
    input [`KMR_CORE_W-1:0] s_answer_core,
    input [`KMR_CRSPU_OP_W-1:0] s_answer_op,
    input [`KMR_CORE_ST_W-1:0] s_answer_state,
    input s_answer_dirty,
    input s_answer_hit,
    input s_answer_evicting,
    input s_compack,
    input s_wbhdr,
    input s_wbhdr_cancel,
    input s_beat,
    input s_beat_index,
    input s_grant,
    input s_grant_beat,
    input [1:0] s_grant_state,
    input s_grant_err,

    // sends
    input [`KMR_CLUSTERS-1:0] s_snp_sent,
    input [`KMR_CLUSTERS*`KMR_CORE_W-1:0] s_snp_sent_core,
    input s_rsp_sent,
    input s_fill_sent,
    input s_mwb_sent,
    input s_ldat_sent,
    input s_lrsp_sent,
    input s_esc_sent,
    input s_ack_sent,
    input s_evict_sent,
    input s_wbsnp_sent,
    input s_done_sent,
    input s_end,

    // state
    output m_valid,
    output [2:0] m_phase,
    output m_first,
    output m_stale,
    output m_woken,
    output [`KMR_LINE_W-1:0] m_line,
    output [`KMR_SF_SET_W-1:0] m_set,
    output [`KMR_CLUSTER_W-1:0] m_cluster,
    output [`KMR_CORE_W-1:0] m_core,
    output [`KMR_REQID_W-1:0] m_reqid,
    output [`KMR_CREQ_OP_W-1:0] m_op,
    output [`KMR_LINK_W-1:0] m_link,
    output [`KMR_TAG_W-1:0] m_src_tag,
    output [`KMR_LOP_W-1:0] m_lop,
    output m_wbq_hit,
    output [$clog2(`KMR_WB_ENTRIES)-1:0] m_wbq_index,
    output [`KMR_CLUSTERS-1:0] m_hold,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_way,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_presence,
    output [`KMR_CLUSTERS-1:0] m_busy,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_snoop,
    output [`KMR_CLUSTER_W-1:0] m_spec_cluster,
    output [`KMR_CORE_W-1:0] m_spec_core,
    output [`KMR_CSNP_OP_W-1:0] m_spec_op,
    output m_blocking,
    output m_end_ready,
    output m_retry,
    output m_rsp_pend,
    output [`KMR_CRSPD_OP_W-1:0] m_rsp_op,
    output [`KMR_CORE_ST_W-1:0] m_rsp_state,
    output m_fill_ready,
    output m_fill_beat,
    output [`KMR_CORE_ST_W-1:0] m_fill_state,
    output m_fill_err,
    output m_fill_contained,
    output m_escalated,
    output m_esc_pend,
    output m_unique,
    output [1:0] m_grant_state,
    output m_grant_err,
    output m_ack_pend,
    output m_evict_pend,
    output m_done_pend,
    output m_mwb_ready,
    output m_mwb_beat,
    output m_present,
    output m_lrsp_pend,
    output m_ldat_ready,
    output m_ldat_beat,
    output [1:0] m_answer_state,
    output m_answer_hit,
    output m_wbsnp_pend,
    output m_lendable,
    output m_wb_drop,
    output m_bcast,
    output [`KMR_CLUSTERS-1:0] m_bcast_done,
    output m_in_cam,
    output m_rsp_err,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_contain,
    output m_timeout,
    output [`KMR_CLUSTER_W+`KMR_CORE_W-1:0] m_timeout_holder,
    output m_forge,
    output [1:0] m_forge_kind,
    output [`KMR_CLUSTER_W+`KMR_CORE_W-1:0] m_forge_holder,
    output m_forge_data,
    output m_forge_beat,
    output m_forge_hit,
    output m_beat_drop,
    output m_free_pend,
    output m_lost,
    output m_waiting,
    output [`KMR_LTT_REQ_ENTRIES-1:0] m_older,
    output m_renew,
    output m_kept,
    output m_kept_dirty,
    output m_kept_owned,
    output m_successor,
    output m_read_behind,
    output m_borrow,
    output [$clog2(ENTRIES)-1:0] m_source,
    output m_source_valid,
    output m_keep,
    output m_handable,
    output m_hand,
    output m_hand_write,
    output [`KMR_CLUSTER_W+`KMR_CORE_W+`KMR_SF_WAY_W+1:0] m_hand_fields,
    output m_lead_valid,
    output [$clog2(`KMR_LTT_REQ_ENTRIES)-1:0] m_lead
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam HOLDER_W = `KMR_CLUSTER_W + `KMR_CORE_W;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam SNOOP_W = $clog2(`KMR_LTT_SNP_ENTRIES);
  localparam REQUEST_W = $clog2(`KMR_LTT_REQ_ENTRIES);

  localparam [2:0] PHASE_FREE = 3'd0;
  localparam [2:0] PHASE_LOOKUP = 3'd1;
  localparam [2:0] PHASE_RETRY = 3'd2;
  localparam [2:0] PHASE_CHAINED = 3'd3;
  localparam [2:0] PHASE_WAIT_SNOOP = 3'd4;
  localparam [2:0] PHASE_PARKED = 3'd5;
  localparam [2:0] PHASE_SNOOP_WAIT = 3'd6;
  localparam [2:0] PHASE_ACTIVE = 3'd7;

  reg [2:0] phase_reg;
  reg [2:0] phase_next;
  reg first_reg;
  reg first_next;
  reg woken_reg;
  reg woken_next;
  reg successor_reg;
  reg successor_next;
  reg stale_reg;
  reg stale_next;
  reg [SNOOP_W-1:0] waitsnp_index_reg;
  reg [SNOOP_W-1:0] waitsnp_index_next;
  reg [ENTRIES-1:0] ahead_reg;
  reg [ENTRIES-1:0] ahead_next;

  reg [`KMR_LINE_W-1:0] line_reg;
  reg [`KMR_CLUSTER_W-1:0] cluster_reg;
  reg [`KMR_CORE_W-1:0] core_reg;
  reg [`KMR_REQID_W-1:0] reqid_reg;
  reg [`KMR_CREQ_OP_W-1:0] op_reg;
  reg [`KMR_LINK_W-1:0] link_reg;
  reg [`KMR_TAG_W-1:0] src_tag_reg;
  reg [`KMR_LOP_W-1:0] lop_reg;
  reg wbq_hit_reg;
  reg [$clog2(`KMR_WB_ENTRIES)-1:0] wbq_index_reg;

  reg [CLUSTERS-1:0] hold_reg;
  reg [CLUSTERS-1:0] hold_next;
  reg kept_line_reg;
  reg kept_line_next;
  reg kept_dirty_reg;
  reg kept_owned_reg;
  reg pass_reg;
  reg read_behind_reg;
  reg release_pend_reg;
  reg release_pend_next;
  reg source_valid_reg;
  reg source_valid_next;
  reg [$clog2(ENTRIES)-1:0] source_reg;
  reg borrow_reg;
  reg borrow_next;
  reg park_evict_reg;
  reg park_evict_next;
  reg check_pend_reg;
  reg check_pend_next;
  reg in_cam_reg;
  reg in_cam_next;
  reg waiting_reg;
  reg lead_valid_reg;
  reg lead_valid_next;
  reg [REQUEST_W-1:0] lead_reg;
  reg [REQUEST_W-1:0] lead_next;
  wire [`KMR_LTT_REQ_ENTRIES-1:0] ended_request;

  assign ended_request = s_ended[`KMR_LTT_REQ_ENTRIES-1:0];
  reg [`KMR_LTT_REQ_ENTRIES-1:0] older_reg;
  reg hand_reg;
  reg hand_next;
  reg hand_look_reg;
  reg hand_write_reg;
  reg hand_acked_reg;
  reg handed_reg;
  reg [$clog2(ENTRIES)-1:0] hand_pred_reg;
  reg [`KMR_CLUSTER_W-1:0] hand_cluster_reg;
  reg [`KMR_CORE_W-1:0] hand_core_reg;
  reg [WAY_W-1:0] hand_way_reg;
  reg hand_escalated_reg;
  reg hand_owned_reg;
  reg [CLUSTERS-1:0] hand_shared_reg;

  wire evict_alloc;
  wire core_wb;
  wire active;
  wire start;
  wire park;
  wire requester_contained;

  assign evict_alloc = (EVICT != 0) & s_alloc;
  assign core_wb = (SNOOP == 0) & (EVICT == 0) & (op_reg == `KMR_OP_WRITE_BACK);
  assign active = phase_reg == PHASE_ACTIVE;
  assign start = s_decide & (EVICT == 0) & (d_phase == PHASE_ACTIVE);
  assign park = s_decide & (EVICT == 0) & (d_phase == PHASE_PARKED);

  // snoop round
  wire [HOLDERS-1:0] snoop;
  wire quiet;
  wire snoops_done;
  wire [HOLDERS-1:0] wait_vector;
  wire [HOLDERS-1:0] round_presence;
  wire fwd_after;
  wire missed;
  wire target_failed;
  wire sole_evicted;
  wire data_expected;
  wire [1:0] data_beats;
  wire dirty;
  wire [HOLDER_W-1:0] data_holder;
  wire grant_in;
  wire data_need;
  wire [`KMR_CORE_ST_W-1:0] fill_state;
  wire owned;
  wire missed_hold;

  // A read decided early whose target answers as evicting before the read ahead has ended waits
  // for that end instead of looking up again, because the line that the read ahead keeps will
  // fill it and a repeated lookup would find no holder and escalate.
  assign missed_hold = hand_reg & ~source_valid_reg & ~data_expected;

  kmr_ltt_entry_round #(
      .SNOOP(SNOOP)
  ) u_round (
      .clk(clk),
      .rst(rst),
      .s_start(start),
      .s_alloc_evict(evict_alloc),
      .s_alloc_targets(s_alloc_targets),
      .s_alloc_owned(s_alloc_owned),
      .s_alloc_way(s_alloc_way),
      .d_way(d_way),
      .d_presence(d_presence),
      .d_busy(d_busy),
      .d_snoop(d_snoop),
      .d_spec_cluster(d_spec_cluster),
      .d_spec_core(d_spec_core),
      .d_spec_op(d_spec_op),
      .d_fwd_after(d_fwd_after),
      .d_escalated(d_escalated),
      .d_data_need(d_data_need),
      .d_fill_state(d_fill_state),
      .d_rsp_op(d_rsp_op),
      .d_rsp_state(d_rsp_state),
      .d_present(d_present),
      .d_owned(d_owned),
      .d_rsp_err(d_rsp_err),
      .s_snp_sent(s_snp_sent),
      .s_snp_sent_core(s_snp_sent_core),
      .s_contain(s_contain),
      .s_answer(s_answer),
      .s_answer_cluster(s_answer_cluster),
      .s_answer_core(s_answer_core),
      .s_answer_op(s_answer_op),
      .s_answer_state(s_answer_state),
      .s_answer_dirty(s_answer_dirty),
      .s_answer_hit(s_answer_hit),
      .s_answer_evicting(s_answer_evicting),
      .s_answer_forged(s_answer_forged),
      .s_beat(s_beat),
      .s_beat_index(s_beat_index),
      .s_grant(s_grant),
      .s_grant_beat(s_grant_beat),
      .s_grant_state(s_grant_state),
      .s_grant_err(s_grant_err),
      .s_missed_hold(missed_hold),
      .m_way(m_way),
      .m_presence(m_presence),
      .m_round_presence(round_presence),
      .m_busy(m_busy),
      .m_snoop(snoop),
      .m_wait(wait_vector),
      .m_spec_cluster(m_spec_cluster),
      .m_spec_core(m_spec_core),
      .m_spec_op(m_spec_op),
      .m_fwd_after(fwd_after),
      .m_missed(missed),
      .m_quiet(quiet),
      .m_snoops_done(snoops_done),
      .m_target_failed(target_failed),
      .m_sole_evicted(sole_evicted),
      .m_data_expected(data_expected),
      .m_data_beats(data_beats),
      .m_dirty(dirty),
      .m_data_holder(data_holder),
      .m_escalated(m_escalated),
      .m_grant_in(grant_in),
      .m_grant_state(m_grant_state),
      .m_grant_err(m_grant_err),
      .m_data_need(data_need),
      .m_fill_state(fill_state),
      .m_rsp_op(m_rsp_op),
      .m_rsp_state(m_rsp_state),
      .m_present(m_present),
      .m_owned(owned),
      .m_rsp_err(m_rsp_err)
  );

  // completion, writeback and home snoop answer
  wire finish_idle;
  wire keep;
  wire local_only;
  wire bcast_over;
  wire fill_need;
  wire rsp_after_wait;
  wire ack_wait;
  wire wb_wait;
  wire wb_header;
  wire beats_forge;
  wire wb_forge;
  wire esc_pend;
  wire fill_ready;
  wire rsp_pend;
  wire forge;

  kmr_ltt_entry_finish #(
      .SNOOP(SNOOP),
      .EVICT(EVICT)
  ) u_finish (
      .clk(clk),
      .rst(rst),
      .s_alloc(s_alloc),
      .s_alloc_evict(evict_alloc),
      .s_alloc_walk(s_alloc_walk),
      .s_decide(s_decide),
      .s_start(start),
      .s_park(park),
      .d_escalated(d_escalated),
      .d_fill_need(d_fill_need),
      .d_fill_err(d_fill_err),
      .d_rsp_pend(d_rsp_pend),
      .d_rsp_after_wait(d_rsp_after_wait),
      .d_ack_wait(d_ack_wait),
      .d_done_pend(d_done_pend),
      .d_wb_wait(d_wb_wait),
      .d_evict_pend(d_evict_pend),
      .d_answer_now(d_answer_now),
      .d_answer_after(d_answer_after),
      .d_answer_state(d_answer_state),
      .d_answer_hit(d_answer_hit),
      .d_wbsnp_pend(d_wbsnp_pend),
      .d_lend_valid(d_lend_valid),
      .d_bcast(d_bcast),
      .d_bcast_alone(d_bcast_alone),
      .d_bcast_clusters(d_bcast_clusters),
      .d_holders_any(d_holders_any),
      .s_active(active),
      .s_core_wb(core_wb),
      .s_check_pend(check_pend_reg),
      .s_successor(successor_reg),
      .s_pass(pass_reg),
      .s_source_valid(source_valid_reg),
      .s_borrow(borrow_reg),
      .s_requester_contained(requester_contained),
      .s_quiet(quiet),
      .s_snoops_done(snoops_done),
      .s_fwd_after(fwd_after),
      .s_missed(missed & ~missed_hold),
      .s_target_failed(target_failed),
      .s_sole_evicted(sole_evicted),
      .s_data_expected(data_expected),
      .s_data_beats(data_beats),
      .s_dirty(dirty),
      .s_escalated(m_escalated),
      .s_grant_in(grant_in),
      .s_grant_err(m_grant_err),
      .s_data_need(data_need),
      .s_answer(s_answer),
      .s_answer_op(s_answer_op),
      .s_answer_hit(s_answer_hit),
      .s_answer_forged(s_answer_forged),
      .s_compack(s_compack),
      .s_wbhdr(s_wbhdr),
      .s_wbhdr_cancel(s_wbhdr_cancel),
      .s_beats_forge(beats_forge),
      .s_wb_forge(wb_forge),
      .s_snoop_waits(s_snoop_waits),
      .s_lend(s_lend),
      .s_waited_end(s_snoop_end_valid & (s_snoop_end_index == waitsnp_index_reg)),
      .s_wb_left(s_wb_left),
      .s_wb_left_beat(s_wb_left_beat),
      .s_esc_sent(s_esc_sent),
      .s_rsp_sent(s_rsp_sent),
      .s_fill_sent(s_fill_sent),
      .s_mwb_sent(s_mwb_sent),
      .s_ldat_sent(s_ldat_sent),
      .s_lrsp_sent(s_lrsp_sent),
      .s_ack_sent(s_ack_sent),
      .s_evict_sent(s_evict_sent),
      .s_wbsnp_sent(s_wbsnp_sent),
      .s_done_sent(s_done_sent),
      .s_free_sent(s_free_sent),
      .s_lost_taken(s_lost_taken),
      .m_idle(finish_idle),
      .m_keep(keep),
      .m_local_only(local_only),
      .m_bcast_over(bcast_over),
      .m_esc_pend(esc_pend),
      .m_fill_need(fill_need),
      .m_fill_ready(fill_ready),
      .m_fill_beat(m_fill_beat),
      .m_fill_err(m_fill_err),
      .m_fill_contained(m_fill_contained),
      .m_rsp_pend(rsp_pend),
      .m_rsp_after_wait(rsp_after_wait),
      .m_ack_wait(ack_wait),
      .m_ack_pend(m_ack_pend),
      .m_done_pend(m_done_pend),
      .m_wb_wait(wb_wait),
      .m_wb_header(wb_header),
      .m_mwb_ready(m_mwb_ready),
      .m_mwb_beat(m_mwb_beat),
      .m_evict_pend(m_evict_pend),
      .m_lrsp_pend(m_lrsp_pend),
      .m_ldat_ready(m_ldat_ready),
      .m_ldat_beat(m_ldat_beat),
      .m_answer_state(m_answer_state),
      .m_answer_hit(m_answer_hit),
      .m_wbsnp_pend(m_wbsnp_pend),
      .m_lendable(m_lendable),
      .m_wb_drop(m_wb_drop),
      .m_bcast(m_bcast),
      .m_bcast_done(m_bcast_done),
      .m_free_pend(m_free_pend),
      .m_lost(m_lost)
  );

  // core timeout and containment
  kmr_ltt_entry_timeout #(
      .REQUEST((SNOOP == 0) && (EVICT == 0)),
      .WAIT_W (WAIT_W)
  ) u_timeout (
      .clk(clk),
      .rst(rst),
      .s_requester({cluster_reg, core_reg}),
      .s_snoop(snoop),
      .s_wait(wait_vector),
      .s_data_expected(data_expected),
      .s_data_beats(data_beats),
      .s_data_holder(data_holder),
      .s_fwd_after(fwd_after),
      .s_missed(missed),
      .s_fill_need(fill_need),
      .s_rsp_pend(rsp_pend),
      .s_rsp_after_wait(rsp_after_wait),
      .s_ack_wait(ack_wait),
      .s_wb_wait(wb_wait),
      .s_wb_header(wb_header),
      .s_round_presence(round_presence),
      .s_owned(owned),
      .s_present(m_present),
      .s_answer(s_answer),
      .s_beat(s_beat),
      .s_compack(s_compack),
      .s_wbhdr(s_wbhdr),
      .s_contain(s_contain),
      .s_tick(s_tick),
      .s_wait_limit(s_wait_limit),
      .s_timeout_taken(s_timeout_taken),
      .m_requester_contained(requester_contained),
      .m_contain(m_contain),
      .m_timeout(m_timeout),
      .m_timeout_holder(m_timeout_holder),
      .m_beats_forge(beats_forge),
      .m_wb_forge(wb_forge),
      .m_forge(forge),
      .m_forge_kind(m_forge_kind),
      .m_forge_holder(m_forge_holder),
      .m_forge_data(m_forge_data),
      .m_beat_drop(m_beat_drop)
  );

  // early wake of a chained read, and the end of the operation that woke it
  wire read_op;
  wire hand_accept;
  wire hand_release;
  wire hand_acked;
  wire hand_acked_early;
  wire hand_active;
  wire hand_escalating;
  wire gated;
  wire held;

  assign read_op = (op_reg == `KMR_OP_READ_SHARED) | (op_reg == `KMR_OP_READ_UNIQUE);
  assign hand_accept = s_hand & (SNOOP == 0) & (EVICT == 0) & read_op
      & (phase_reg == PHASE_CHAINED) & ~woken_reg & ~s_wake & ~requester_contained
      & ~(s_end_valid & (s_end_index == s_hand_pred));
  assign hand_release = hand_reg & s_end_valid & (s_end_index == hand_pred_reg);
  assign hand_acked = hand_acked_reg | hand_reg & s_acked_valid & (s_acked_index == hand_pred_reg);
  assign hand_acked_early = s_hand_acked | s_acked_valid & (s_acked_index == s_hand_pred);
  assign hand_active = s_decide ? d_phase == PHASE_ACTIVE : active;
  assign hand_escalating = s_decide ? d_escalated : m_escalated;
  assign gated = hand_reg & active;
  // Messages to the cores wait only for the CompAck that the operation ahead owes, because its
  // snoop filter write is queued ahead of every answer that they bring.
  assign held = gated & ~hand_acked_reg;

  always @(posedge clk) begin
    if (rst) begin
      hand_reg <= 1'b0;
      hand_look_reg <= 1'b0;
      hand_write_reg <= 1'b0;
      hand_acked_reg <= 1'b0;
      handed_reg <= 1'b0;
    end else begin
      hand_reg <= hand_next;
      // A lookup taken once the CompAck ahead has arrived reads its write from the array, and the
      // answers to this request's own snoops may have changed that way since, so only a lookup
      // taken before the CompAck applies the write.
      if (s_alloc) begin
        hand_look_reg  <= 1'b0;
        hand_write_reg <= 1'b0;
      end else if (s_issue) begin
        hand_look_reg  <= hand_reg & ~hand_release;
        hand_write_reg <= hand_reg & ~hand_release & ~hand_acked;
      end
      // the CompAck ahead may have been taken in the cycle of the wake or the one before
      hand_acked_reg <= hand_accept ? hand_acked_early : ~s_alloc & hand_acked;
      handed_reg <= (handed_reg | s_peek_taken) & ~s_alloc;
    end
    if (hand_accept) begin
      hand_pred_reg <= s_hand_pred;
      hand_cluster_reg <= s_hand_cluster;
      hand_core_reg <= s_hand_core;
      hand_way_reg <= s_hand_way;
      hand_escalated_reg <= s_hand_escalated;
      hand_owned_reg <= s_hand_owned;
    end
    if (s_decide & (EVICT == 0)) begin
      hand_shared_reg <= d_hit & {CLUSTERS{hand_look_reg}};
    end
  end

  // A way of the set freed while the lookup is in flight wakes the request as soon as it parks,
  // because the wake of the parked requests has already passed it. The wake of its own decision
  // does not count.
  reg  freed_reg;
  reg  evict_freed_reg;
  wire freed;

  assign freed = s_set_free_valid & (s_set_free_set == m_set)
      | s_set_wake_valid & (s_set_wake_set == m_set) & ~s_decide;

  always @(posedge clk) begin
    if (rst | s_alloc | s_issue) begin
      freed_reg <= 1'b0;
      evict_freed_reg <= 1'b0;
    end else if (phase_reg == PHASE_LOOKUP) begin
      freed_reg <= freed_reg | freed;
      evict_freed_reg <= evict_freed_reg | s_evict_end_valid;
    end
  end

  // A request is waiting from its first park until it decides anything else, and it keeps the
  // requests that were waiting before it as older, so its age survives a repeated park.
  always @(posedge clk) begin
    if (rst | s_alloc) begin
      waiting_reg <= 1'b0;
    end else if (s_decide & (SNOOP == 0) & (EVICT == 0)) begin
      waiting_reg <= d_phase == PHASE_PARKED;
    end
    if (s_decide & (d_phase == PHASE_PARKED) & ~waiting_reg) begin
      older_reg <= s_waiting;
    end else begin
      older_reg <= older_reg & s_waiting;
    end
  end

  always @* begin
    phase_next = phase_reg;
    first_next = first_reg;
    woken_next = woken_reg;
    successor_next = successor_reg;
    stale_next = stale_reg;
    waitsnp_index_next = waitsnp_index_reg;
    ahead_next = ahead_reg & ~s_ended;
    hold_next = hold_reg;
    kept_line_next = kept_line_reg;
    release_pend_next = release_pend_reg;
    source_valid_next = source_valid_reg;
    borrow_next = borrow_reg;
    park_evict_next = park_evict_reg;
    check_pend_next = check_pend_reg;
    in_cam_next = in_cam_reg;
    lead_valid_next = lead_valid_reg;
    lead_next = lead_reg;

    // waiting phases
    if (s_wake) begin
      woken_next = 1'b1;
    end
    // A read chained behind an operation that owes only its CompAck looks up at once. It decides
    // with that CompAck's write applied and holds its messages until the CompAck has arrived.
    hand_next = hand_reg;
    if (hand_accept) begin
      hand_next = 1'b1;
    end
    if (hand_release) begin
      hand_next = 1'b0;
    end
    if (s_successor) begin
      successor_next = 1'b1;
    end
    // An operation of the line that ends under a home snoop's lookup, a home snoop of the line that
    // ends under a request's lookup, or an answer that writes the set under a home snoop's lookup
    // may have changed entries that the lookup read before the write.
    if ((phase_reg == PHASE_LOOKUP) & s_line_end_valid & (s_line_end_line == line_reg)
        & ((SNOOP != 0) | s_snoop_end_valid)) begin
      stale_next = 1'b1;
    end
    if ((SNOOP != 0) & (phase_reg == PHASE_LOOKUP) & s_set_write_valid
        & (s_set_write_set == m_set)) begin
      stale_next = 1'b1;
    end
    case (phase_reg)
      PHASE_RETRY: begin
        if (s_issue) begin
          phase_next = PHASE_LOOKUP;
          stale_next = 1'b0;
        end
        // a request that left the cam while parked enters it again at the tail of its line
        if (s_issue & ~in_cam_reg) begin
          in_cam_next = 1'b1;
          first_next = 1'b1;
          woken_next = 1'b0;
          successor_next = 1'b0;
        end
      end
      PHASE_CHAINED: begin
        if (s_wake | woken_reg | requester_contained | hand_accept) begin
          phase_next = PHASE_RETRY;
        end
      end
      PHASE_WAIT_SNOOP: begin
        if (s_snoop_end_valid & (s_snoop_end_index == waitsnp_index_reg)
            | requester_contained) begin
          phase_next = PHASE_RETRY;
        end
      end
      PHASE_PARKED: begin
        if (s_set_free_valid & (s_set_free_set == m_set) | park_evict_reg & s_evict_end_valid
            | s_set_wake_valid & (s_set_wake_set == m_set) | requester_contained | freed_reg
            | park_evict_reg & evict_freed_reg) begin
          phase_next = PHASE_RETRY;
        end
      end
      PHASE_SNOOP_WAIT: begin
        if (~|(ahead_reg & s_blocking)) begin
          phase_next = PHASE_RETRY;
        end
      end
      default: begin
      end
    endcase

    // A read whose target missed repeats its lookup once every answer is in, unless dirty data
    // or a kept line can fill it.
    if (missed & quiet & ~data_expected & ~missed_hold) begin
      if (source_valid_reg) begin
        borrow_next = 1'b1;
      end else begin
        phase_next = PHASE_RETRY;
        hold_next  = {CLUSTERS{1'b0}};
      end
    end

    // eviction: its own lookup once the back-invalidation is answered
    if ((EVICT != 0) & active & check_pend_reg & quiet) begin
      phase_next = PHASE_RETRY;
    end

    // the home snoop that waits for the entry's line, or that takes it
    if (((EVICT != 0) | core_wb & active) & s_snoop_waits) begin
      waitsnp_index_next = s_lend_snoop;
    end
    if (s_lend) begin
      waitsnp_index_next = s_lend_snoop;
    end

    // a request repeats its lookup once its broadcast snoop has sent the line home
    if (bcast_over) begin
      phase_next = PHASE_RETRY;
    end

    // decision
    if (s_decide & (EVICT != 0)) begin
      phase_next = PHASE_ACTIVE;
      check_pend_next = 1'b0;
    end
    if (s_decide & (EVICT == 0)) begin
      phase_next = d_phase;
      first_next = 1'b0;
      source_valid_next = (d_phase == PHASE_ACTIVE) & d_keeper_valid & ~d_escalated;
      borrow_next = (d_phase == PHASE_ACTIVE) & d_borrow;
      waitsnp_index_next = d_waitsnp_index;
      ahead_next = d_ahead;
      park_evict_next = d_park_evict;
      if (d_phase == PHASE_CHAINED & (woken_reg | s_wake)) begin
        phase_next = PHASE_RETRY;
      end
      // A home snoop that ends in the cycle of the decision still shows on the line, and its end
      // would otherwise pass the entry before it waits, so the entry looks up again at once.
      if ((d_phase == PHASE_WAIT_SNOOP) & s_snoop_end_valid
          & (s_snoop_end_index == d_waitsnp_index)) begin
        phase_next = PHASE_RETRY;
      end
      if (d_phase == PHASE_ACTIVE) begin
        hold_next = d_hold;
      end
    end

    // The kept line that a read decided early may use is the one that the operation ahead leaves.
    if (hand_release & hand_active) begin
      if (s_end_keep) begin
        source_valid_next = ~hand_escalating;
      end else if (s_line_end_renew) begin
        source_valid_next = 1'b0;
      end
    end

    // The nearest request ahead in the chain is taken from the predecessor at the first decision,
    // and forgotten when that request or the entry itself leaves the chain.
    if (s_lead_set) begin
      lead_valid_next = s_lead_valid;
      lead_next = s_lead;
    end
    if (ended_request[lead_next] | s_end) begin
      lead_valid_next = 1'b0;
    end

    // lookup issue and allocation
    if (s_alloc) begin
      lead_valid_next = 1'b0;
      phase_next = PHASE_LOOKUP;
      stale_next = 1'b0;
      first_next = 1'b1;
      woken_next = 1'b0;
      successor_next = 1'b0;
      kept_line_next = 1'b0;
      release_pend_next = 1'b0;
      source_valid_next = 1'b0;
      borrow_next = 1'b0;
      hand_next = 1'b0;
      hold_next = {CLUSTERS{1'b0}};
      in_cam_next = 1'b1;
    end

    // an eviction starts active with its back-invalidation
    if (evict_alloc) begin
      phase_next = PHASE_ACTIVE;
      check_pend_next = ~s_alloc_walk;
      hold_next = s_alloc_hold;
    end

    // A parked request gives up its cam entry, so that its line can be chosen as a victim and
    // two sets full of each other's parked lines cannot wait for ever.
    if (s_end & (phase_reg == PHASE_PARKED)) begin
      in_cam_next = 1'b0;
    end else if (s_end & keep) begin
      kept_line_next = 1'b1;
      hold_next = {CLUSTERS{1'b0}};
      in_cam_next = 1'b0;
    end else if (s_end) begin
      phase_next  = PHASE_FREE;
      hold_next   = {CLUSTERS{1'b0}};
      in_cam_next = 1'b0;
    end

    // A kept line is given up when its line's chain runs dry, when a newer line is kept, when
    // dirty data of the line has passed or when a home snoop may take the line. The entry is
    // freed a cycle later and only once no request records a fill from it, because a read whose
    // target answers as evicting still reads its buffer. A dirty kept line is the socket's only
    // copy, so it is given up only to the read that takes it or to the home snoop that it is lent
    // to, and it stays until that snoop has read it.
    if (kept_line_reg & (s_keeper_release | ~kept_dirty_reg & (s_dirty_seen | s_line_end_valid
        & (s_line_end_line == line_reg) & ~s_line_end_parked
        & (~s_line_end_successor | s_line_end_renew)))) begin
      release_pend_next = 1'b1;
    end
    if (kept_line_reg & release_pend_reg & ~s_kept_used & finish_idle) begin
      kept_line_next = 1'b0;
      release_pend_next = 1'b0;
      phase_next = PHASE_FREE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_FREE;
      first_reg <= 1'b0;
      woken_reg <= 1'b0;
      successor_reg <= 1'b0;
      stale_reg <= 1'b0;
      hold_reg <= {CLUSTERS{1'b0}};
      kept_line_reg <= 1'b0;
      kept_dirty_reg <= 1'b0;
      kept_owned_reg <= 1'b0;
      pass_reg <= 1'b0;
      read_behind_reg <= 1'b0;
      release_pend_reg <= 1'b0;
      source_valid_reg <= 1'b0;
      borrow_reg <= 1'b0;
      wbq_hit_reg <= 1'b0;
      park_evict_reg <= 1'b0;
      check_pend_reg <= 1'b0;
      in_cam_reg <= 1'b0;
      lead_valid_reg <= 1'b0;
    end else begin
      phase_reg <= phase_next;
      first_reg <= first_next;
      woken_reg <= woken_next;
      successor_reg <= successor_next;
      stale_reg <= stale_next;
      hold_reg <= hold_next;
      kept_line_reg <= kept_line_next;
      release_pend_reg <= release_pend_next;
      if (s_decide & (EVICT == 0)) begin
        pass_reg <= d_pass;
      end
      // a read chained behind the entry
      read_behind_reg <= ~s_alloc & (read_behind_reg | s_read_chained);
      if (s_end & keep) begin
        kept_dirty_reg <= core_wb;
        kept_owned_reg <= m_escalated ? m_grant_state == `KMR_LST_O : owned;
      end
      source_valid_reg <= source_valid_next;
      borrow_reg <= borrow_next;
      park_evict_reg <= park_evict_next;
      check_pend_reg <= check_pend_next;
      in_cam_reg <= in_cam_next;
      lead_valid_reg <= lead_valid_next;
      if (s_alloc) begin
        wbq_hit_reg <= 1'b0;
      end else if (s_wbq_valid) begin
        wbq_hit_reg <= s_wbq_hit;
      end
    end

    waitsnp_index_reg <= waitsnp_index_next;
    ahead_reg <= ahead_next;
    lead_reg <= lead_next;
    if (s_wbq_valid) begin
      wbq_index_reg <= s_wbq_index;
    end
    if (s_alloc) begin
      line_reg <= s_alloc_line;
      cluster_reg <= s_alloc_cluster;
      core_reg <= s_alloc_core;
      reqid_reg <= s_alloc_reqid;
      op_reg <= s_alloc_op;
      link_reg <= s_alloc_link;
      src_tag_reg <= s_alloc_src_tag;
      lop_reg <= s_alloc_lop;
    end
    if (s_decide & (EVICT == 0)) begin
      source_reg <= d_keeper_index;
    end
    if (hand_release & s_end_keep) begin
      source_reg <= s_end_index;
    end
  end

  assign m_valid = phase_reg != PHASE_FREE;
  assign m_phase = phase_reg;
  assign m_first = first_reg;
  assign m_stale = (EVICT == 0) & stale_reg;
  assign m_woken = woken_reg;
  assign m_line = line_reg;
  assign m_set = `KMR_SF_SET_OF(line_reg);
  assign m_cluster = cluster_reg;
  assign m_core = core_reg;
  assign m_reqid = reqid_reg;
  assign m_op = op_reg;
  assign m_link = link_reg;
  assign m_src_tag = src_tag_reg;
  assign m_lop = lop_reg;
  assign m_wbq_hit = wbq_hit_reg;
  assign m_wbq_index = wbq_index_reg;
  assign m_hold = gated ? hold_reg & ~hand_shared_reg : hold_reg;
  assign m_snoop = snoop & {HOLDERS{~held}};
  assign m_rsp_pend = rsp_pend & ~held;
  assign m_fill_ready = fill_ready & ~held;
  assign m_esc_pend = esc_pend & ~gated;
  assign m_forge = forge & ~held;
  assign m_retry = phase_reg == PHASE_RETRY;
  assign m_blocking = (phase_reg == PHASE_LOOKUP) | (phase_reg == PHASE_RETRY)
      | (phase_reg == PHASE_CHAINED) & (s_wake | woken_reg)
      | active & local_only & ~kept_line_reg;
  assign m_end_ready = (SNOOP == 0) & (EVICT == 0) & (phase_reg == PHASE_PARKED) & in_cam_reg
      | active & ~gated & ~kept_line_reg & quiet & ~fwd_after & ~(m_escalated & ~grant_in) & ~check_pend_reg
      & ~missed & ~s_stream_held & ~m_timeout & finish_idle;
  assign m_fill_state = m_escalated ? (m_grant_state == `KMR_LST_O ? `KMR_CORE_E : `KMR_CORE_S)
      : dirty ? `KMR_CORE_M : fill_state;
  assign m_unique = op_reg == `KMR_OP_READ_UNIQUE;
  assign m_in_cam = in_cam_reg;
  assign m_forge_beat = data_beats[0];
  assign m_forge_hit = ~m_bcast;
  assign m_waiting = waiting_reg;
  assign m_older = older_reg;
  // a kept line of the same line is stale once dirty data has passed through the socket
  assign m_renew = keep | (SNOOP == 0) & (dirty | (EVICT == 0) & core_wb);
  assign m_kept = kept_line_reg & ~release_pend_reg;
  assign m_kept_dirty = kept_dirty_reg;
  assign m_kept_owned = kept_owned_reg;
  assign m_successor = successor_reg;
  assign m_read_behind = read_behind_reg;
  assign m_borrow = borrow_reg;
  assign m_source = source_reg;
  assign m_source_valid = (SNOOP == 0) & (EVICT == 0) & source_valid_reg & ~kept_line_reg
      & (phase_reg != PHASE_FREE);
  assign m_keep = keep;

  // A read that has all it needs for its completion, and then owes only its requester's CompAck,
  // lets its successor look up early.
  assign m_handable = (SNOOP == 0) & (EVICT == 0) & read_op & active & ~kept_line_reg
      & successor_reg & ~handed_reg & ~hand_reg & quiet & ack_wait & ~fwd_after & ~esc_pend
      & (m_escalated ? grant_in : ~data_need | &data_beats | borrow_reg) & ~m_fill_err
      & ~m_fill_contained & ~requester_contained & ~rsp_pend & ~rsp_after_wait & ~missed
      & ~m_bcast & ~m_lost & ~m_timeout & ~m_mwb_ready & ~m_evict_pend;
  assign m_hand = hand_look_reg;
  assign m_hand_write = hand_write_reg;
  assign m_hand_fields = {
    hand_owned_reg, hand_escalated_reg, hand_way_reg, hand_core_reg, hand_cluster_reg
  };

  assign m_lead_valid = lead_valid_reg;
  assign m_lead = lead_reg;

endmodule
