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

    // the ending operation of a line, and a home snoop that takes a kept line
    input s_line_end_parked,
    input s_line_end_successor,
    input s_line_end_renew,
    input s_keeper_release,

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
    output m_successor,
    output m_borrow,
    output [$clog2(ENTRIES)-1:0] m_source
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam HOLDER_W = `KMR_CLUSTER_W + `KMR_CORE_W;
  localparam SNOOP_W = $clog2(`KMR_LTT_SNP_ENTRIES);

  localparam [1:0] FORGE_ANSWER = 2'd0;
  localparam [1:0] FORGE_COMPACK = 2'd1;
  localparam [1:0] FORGE_WBHDR = 2'd2;
  localparam [1:0] FORGE_BEAT = 2'd3;

  // Decodes are written as compares, because Yosys share takes shifts by a signal as candidates
  // and cannot finish on the flattened table.
  function [HOLDERS-1:0] holder_decode;
    input [HOLDER_W-1:0] index;
    integer position;
    begin
      holder_decode = {HOLDERS{1'b0}};
      for (position = 0; position < HOLDERS; position = position + 1) begin
        holder_decode[position] = index == position[HOLDER_W-1:0];
      end
    end
  endfunction

  function [HOLDER_W-1:0] lowest_holder;
    input [HOLDERS-1:0] vector;
    integer position;
    begin
      lowest_holder = {HOLDER_W{1'b0}};
      for (position = HOLDERS - 1; position >= 0; position = position - 1) begin
        if (vector[position]) begin
          lowest_holder = position[HOLDER_W-1:0];
        end
      end
    end
  endfunction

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
  reg [CLUSTERS*WAY_W-1:0] way_reg;
  reg [HOLDERS-1:0] presence_reg;
  reg [HOLDERS-1:0] presence_next;
  reg [HOLDERS-1:0] round_presence_reg;
  reg [CLUSTERS-1:0] busy_reg;
  reg [HOLDERS-1:0] snoop_reg;
  reg [HOLDERS-1:0] snoop_next;
  reg [HOLDERS-1:0] wait_reg;
  reg [HOLDERS-1:0] wait_next;
  reg [`KMR_CLUSTER_W-1:0] spec_cluster_reg;
  reg [`KMR_CORE_W-1:0] spec_core_reg;
  reg [`KMR_CSNP_OP_W-1:0] spec_op_reg;
  reg fwd_after_reg;
  reg fwd_after_next;
  reg missed_reg;
  reg missed_next;
  reg kept_line_reg;
  reg kept_line_next;
  reg source_valid_reg;
  reg source_valid_next;
  reg [$clog2(ENTRIES)-1:0] source_reg;
  reg borrow_reg;
  reg borrow_next;

  reg escalated_reg;
  reg esc_pend_reg;
  reg esc_pend_next;
  reg [1:0] grant_beats_reg;
  reg [1:0] grant_beats_next;
  reg [1:0] grant_state_reg;
  reg [1:0] grant_state_next;
  reg grant_err_reg;
  reg grant_err_next;
  reg [1:0] data_beats_reg;
  reg [1:0] data_beats_next;
  reg data_expected_reg;
  reg data_expected_next;
  reg dirty_reg;
  reg dirty_next;
  reg data_need_reg;
  reg fill_need_reg;
  reg fill_need_next;
  reg [1:0] fill_sent_reg;
  reg [1:0] fill_sent_next;
  reg [`KMR_CORE_ST_W-1:0] fill_state_reg;
  reg fill_err_reg;
  reg fill_err_next;
  reg rsp_pend_reg;
  reg rsp_pend_next;
  reg rsp_after_wait_reg;
  reg rsp_after_wait_next;
  reg [`KMR_CRSPD_OP_W-1:0] rsp_op_reg;
  reg [`KMR_CORE_ST_W-1:0] rsp_state_reg;
  reg ack_wait_reg;
  reg ack_wait_next;
  reg ack_pend_reg;
  reg ack_pend_next;
  reg done_pend_reg;
  reg done_pend_next;
  reg wb_wait_reg;
  reg wb_wait_next;
  reg wb_header_reg;
  reg wb_header_next;
  reg wb_cancel_reg;
  reg wb_cancel_next;
  reg present_reg;
  reg mwb_pend_reg;
  reg mwb_pend_next;
  reg [1:0] mwb_sent_reg;
  reg [1:0] mwb_sent_next;
  reg [1:0] wb_left_reg;
  reg [1:0] wb_left_next;
  reg drop_reg;
  reg drop_next;
  reg evict_pend_reg;
  reg evict_pend_next;
  reg answer_after_reg;
  reg answer_after_next;
  reg lrsp_pend_reg;
  reg lrsp_pend_next;
  reg ldat_pend_reg;
  reg ldat_pend_next;
  reg [1:0] ldat_sent_reg;
  reg [1:0] ldat_sent_next;
  reg [1:0] answer_state_reg;
  reg [1:0] answer_state_next;
  reg answer_hit_reg;
  reg wbsnp_pend_reg;
  reg wbsnp_pend_next;
  reg park_evict_reg;
  reg park_evict_next;
  reg check_pend_reg;
  reg check_pend_next;
  reg lent_reg;
  reg lent_next;
  reg kept_reg;
  reg kept_next;
  reg bcast_reg;
  reg bcast_next;
  reg bcast_flushed_reg;
  reg bcast_flushed_next;
  reg [CLUSTERS-1:0] bcast_done_reg;
  reg [CLUSTERS-1:0] bcast_done_next;
  reg bcast_alone_reg;
  reg in_cam_reg;
  reg in_cam_next;
  reg answer_hit_next;
  reg evict_alloc;
  reg owned_reg;
  reg rsp_err_reg;
  reg flush_reg;
  reg flush_next;
  reg forged_dirty_reg;
  reg forged_dirty_next;
  reg forged_lost_reg;
  reg forged_lost_next;
  reg fill_contained_reg;
  reg fill_contained_next;
  reg [HOLDER_W-1:0] data_holder_reg;
  reg [HOLDER_W-1:0] data_holder_next;
  reg waiting_reg;
  reg [`KMR_LTT_REQ_ENTRIES-1:0] older_reg;
  reg walk_reg;
  reg walk_flushed_reg;
  reg walk_flushed_next;
  reg free_pend_reg;
  reg free_pend_next;
  reg lost_reg;
  reg lost_next;
  reg [WAIT_W-1:0] wait_count_reg;
  reg expired_reg;
  reg timeout_reg;
  reg [HOLDER_W-1:0] timeout_holder_reg;

  wire quiet;
  wire [HOLDERS-1:0] answer_bit;
  wire [HOLDERS-1:0] spec_bit;
  wire [HOLDERS-1:0] sent_bits;
  wire data_in;
  wire grant_in;
  wire local_only;
  wire mwb_draining;
  wire core_wb;

  // a writeback is not over until the writeback buffer has its line, where a snoop's search finds it
  assign mwb_draining = |mwb_sent_reg & ~wb_left_reg[1];
  assign core_wb = (SNOOP == 0) & (EVICT == 0) & (op_reg == `KMR_OP_WRITE_BACK);

  assign answer_bit = holder_decode({s_answer_cluster, s_answer_core});
  assign spec_bit = holder_decode({spec_cluster_reg, spec_core_reg});

  genvar holder;
  generate
    for (holder = 0; holder < HOLDERS; holder = holder + 1) begin : g_sent
      localparam integer CLUSTER = holder / CORES;
      localparam integer CORE = holder % CORES;

      assign sent_bits[holder] = s_snp_sent[CLUSTER]
          & (s_snp_sent_core[CLUSTER*`KMR_CORE_W+:`KMR_CORE_W] == CORE[`KMR_CORE_W-1:0]);
    end
  endgenerate

  // What the entry waits for from cores: answers of snoops already sent, the beats of a
  // SnpRespData, the requester's CompAck once its completion has left, and its WbData after WbGo.
  wire [HOLDERS-1:0] requester_bit;
  wire [HOLDERS-1:0] data_bit;
  wire [HOLDERS-1:0] answer_owed;
  wire beats_owed;
  wire ack_owed;
  wire wb_owed;
  wire [HOLDERS-1:0] owed;
  wire [HOLDERS-1:0] owed_live;
  wire wait_restart;
  wire expire;
  wire requester_contained;

  assign requester_bit = holder_decode({cluster_reg, core_reg});
  assign data_bit = holder_decode(data_holder_reg);
  assign answer_owed = wait_reg & ~snoop_reg;
  assign beats_owed = data_expected_reg & ~&data_beats_reg;
  assign ack_owed = ack_wait_reg & ~fill_need_reg & ~rsp_pend_reg & ~rsp_after_wait_reg
      & ~fwd_after_reg & ~missed_reg & ~|wait_reg;
  assign wb_owed = wb_wait_reg & ~rsp_pend_reg;
  assign owed = answer_owed | data_bit & {HOLDERS{beats_owed}}
      | requester_bit & {HOLDERS{ack_owed | wb_owed}};
  assign owed_live = owed & ~s_contain;
  assign requester_contained = (SNOOP == 0) & (EVICT == 0) & |(requester_bit & s_contain);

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

  // core timeout, in ticks of 256 cycles, started again by every message of a core for the entry
  assign wait_restart = ~|owed_live | s_answer | s_beat | s_compack | s_wbhdr;
  assign expire = ~wait_restart & ~expired_reg & |s_wait_limit & (wait_count_reg >= s_wait_limit);

  always @(posedge clk) begin
    if (rst | wait_restart) begin
      wait_count_reg <= {WAIT_W{1'b0}};
    end else if (s_tick & ~expired_reg) begin
      wait_count_reg <= wait_count_reg + 1'b1;
    end
    if (rst) begin
      expired_reg <= 1'b0;
      timeout_reg <= 1'b0;
    end else begin
      expired_reg <= (expired_reg | expire) & ~wait_restart;
      timeout_reg <= timeout_reg & ~s_timeout_taken | expire;
    end
    if (expire) begin
      timeout_holder_reg <= lowest_holder(owed_live);
    end
  end

  // Answers for contained cores are made up one message at a time and taken like the core's own:
  // snoop answers first, then missing data beats, the WbData header and the CompAck.
  wire [HOLDERS-1:0] answer_forge;
  wire beats_forge;
  wire wb_forge;
  wire ack_forge;
  wire [HOLDER_W-1:0] answer_holder;
  wire [HOLDERS-1:0] answer_holder_bit;

  assign answer_forge = answer_owed & s_contain;
  assign beats_forge = beats_owed & |(data_bit & s_contain);
  assign wb_forge = wb_owed & requester_contained;
  assign ack_forge = ack_owed & requester_contained;
  assign answer_holder = lowest_holder(answer_forge);
  assign answer_holder_bit = holder_decode(answer_holder);

  // every snoop sent and answered, and any data that an answer announced has landed
  assign quiet = ~|snoop_reg & ~|wait_reg & (~data_expected_reg | &data_beats_reg);
  assign data_in = ~data_need_reg | fill_err_reg | &data_beats_reg | borrow_reg;
  assign grant_in = &grant_beats_reg;

  // A read whose buffer holds the clean line that it filled keeps the line for the request chained
  // behind it, because its requester may send Evict before that request's hand-off arrives.
  wire keep;

  assign keep = (SNOOP == 0) & (EVICT == 0) & successor_reg & ~borrow_reg & ~fill_contained_reg
      & (escalated_reg ? grant_in & ~grant_err_reg
      : data_need_reg & &data_beats_reg & ~dirty_reg & ~fill_err_reg);

  always @* begin
    phase_next = phase_reg;
    first_next = first_reg;
    woken_next = woken_reg;
    successor_next = successor_reg;
    stale_next = stale_reg;
    waitsnp_index_next = waitsnp_index_reg;
    ahead_next = ahead_reg & ~s_ended;
    hold_next = hold_reg;
    presence_next = presence_reg;
    snoop_next = snoop_reg & ~sent_bits;
    wait_next = wait_reg;
    fwd_after_next = fwd_after_reg;
    missed_next = missed_reg;
    kept_line_next = kept_line_reg;
    source_valid_next = source_valid_reg;
    borrow_next = borrow_reg;
    esc_pend_next = esc_pend_reg & ~s_esc_sent;
    grant_beats_next = grant_beats_reg;
    grant_state_next = grant_state_reg;
    grant_err_next = grant_err_reg;
    data_beats_next = data_beats_reg;
    data_expected_next = data_expected_reg;
    dirty_next = dirty_reg;
    fill_need_next = fill_need_reg;
    fill_sent_next = fill_sent_reg;
    fill_err_next = fill_err_reg;
    rsp_pend_next = rsp_pend_reg & ~s_rsp_sent;
    rsp_after_wait_next = rsp_after_wait_reg;
    ack_wait_next = ack_wait_reg;
    ack_pend_next = ack_pend_reg & ~s_ack_sent;
    done_pend_next = done_pend_reg & ~s_done_sent;
    wb_wait_next = wb_wait_reg;
    wb_header_next = wb_header_reg;
    wb_cancel_next = wb_cancel_reg;
    mwb_pend_next = mwb_pend_reg;
    wb_left_next = wb_left_reg;
    drop_next = drop_reg;
    mwb_sent_next = mwb_sent_reg;
    evict_pend_next = evict_pend_reg & ~s_evict_sent;
    answer_after_next = answer_after_reg;
    lrsp_pend_next = lrsp_pend_reg & ~s_lrsp_sent;
    ldat_pend_next = ldat_pend_reg;
    ldat_sent_next = ldat_sent_reg;
    answer_state_next = answer_state_reg;
    wbsnp_pend_next = wbsnp_pend_reg & ~s_wbsnp_sent;
    park_evict_next = park_evict_reg;
    check_pend_next = check_pend_reg;
    lent_next = lent_reg;
    kept_next = kept_reg;
    bcast_next = bcast_reg;
    bcast_flushed_next = bcast_flushed_reg;
    bcast_done_next = bcast_done_reg;
    answer_hit_next = answer_hit_reg;
    evict_alloc = (EVICT != 0) & s_alloc;
    in_cam_next = in_cam_reg;
    flush_next = flush_reg;
    forged_dirty_next = forged_dirty_reg;
    forged_lost_next = forged_lost_reg;
    fill_contained_next = fill_contained_reg | requester_contained & ~fill_sent_reg[0];
    data_holder_next = data_holder_reg;
    walk_flushed_next = walk_flushed_reg;
    free_pend_next = free_pend_reg & ~s_free_sent;
    lost_next = lost_reg & ~s_lost_taken;

    // waiting phases
    if (s_wake) begin
      woken_next = 1'b1;
    end
    if (s_successor) begin
      successor_next = 1'b1;
    end
    // An operation of the line that ends, or an answer that writes the set, under a home snoop's
    // lookup may have changed entries that the lookup read before the write.
    if ((phase_reg == PHASE_LOOKUP) & s_line_end_valid & (s_line_end_line == line_reg)) begin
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
        if (s_wake | woken_reg | requester_contained) begin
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
            | s_set_wake_valid & (s_set_wake_set == m_set) | requester_contained) begin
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

    // snoop answers, completions and data
    if (s_answer) begin
      wait_next = wait_next & ~answer_bit;
      if (s_answer_state == `KMR_CORE_I) begin
        presence_next = presence_next & ~answer_bit;
      end
      if (bcast_reg & s_answer_hit) begin
        answer_hit_next = 1'b1;
      end
      if (s_answer_op == `KMR_OP_SNP_RESP_DATA) begin
        data_expected_next = 1'b1;
        dirty_next = dirty_reg | s_answer_dirty;
        data_holder_next = {s_answer_cluster, s_answer_core};
      end
      // A data or forwarding target that answers without data leaves the read without its line.
      // When the target had sent Evict, the read is served as if it had never held the line.
      if ((SNOOP == 0) & (answer_bit == spec_bit) & (spec_op_reg != `KMR_OP_SNP_INV)
          & ((s_answer_op == `KMR_OP_SNP_RESP) | s_answer_forged)) begin
        if (~s_answer_forged & ~s_answer_hit & s_answer_evicting) begin
          missed_next = 1'b1;
        end else begin
          fill_err_next  = 1'b1;
          fill_need_next = 1'b1;
        end
      end
      // the only holder of a home snoop's SnpShared had sent Evict, so the socket keeps nothing
      if ((SNOOP != 0) & (answer_bit == spec_bit) & (spec_op_reg == `KMR_OP_SNP_SHARED)
          & ~bcast_reg & (s_answer_op == `KMR_OP_SNP_RESP) & ~s_answer_forged & ~s_answer_hit
          & s_answer_evicting) begin
        answer_state_next = `KMR_LST_I;
        answer_hit_next   = 1'b0;
      end
      // The poisoned line of a contained owner goes home from a read, which itself fails, and an
      // eviction drops it if its own lookup finds other holders.
      if (s_answer_forged & (s_answer_op == `KMR_OP_SNP_RESP_DATA)) begin
        flush_next = (SNOOP == 0) & (EVICT == 0);
        forged_dirty_next = 1'b1;
        forged_lost_next = 1'b1;
        lost_next = EVICT == 0;
      end
    end
    if (s_wbhdr & s_answer_forged & ~s_wbhdr_cancel) begin
      lost_next = 1'b1;
      forged_lost_next = 1'b1;
    end
    // beats made up behind a header that the core sent itself poison the line as well
    if ((beats_forge | wb_forge & wb_header_reg & ~wb_cancel_reg) & ~forged_lost_reg & ~walk_reg)
    begin
      lost_next = 1'b1;
      forged_lost_next = 1'b1;
    end
    if (flush_reg & &data_beats_reg) begin
      flush_next = 1'b0;
      mwb_pend_next = 1'b1;
    end
    if (s_beat) begin
      data_beats_next[s_beat_index] = 1'b1;
    end
    if (s_grant) begin
      grant_beats_next[s_grant_beat] = 1'b1;
      grant_state_next = s_grant_state;
      grant_err_next = s_grant_err;
    end
    if (s_compack) begin
      ack_wait_next  = 1'b0;
      ack_pend_next  = escalated_reg;
      done_pend_next = 1'b1;
    end
    if (s_wbhdr) begin
      wb_header_next = 1'b1;
      wb_cancel_next = s_wbhdr_cancel;
    end

    // second phase after the invalidations
    if (fwd_after_reg & ~|snoop_reg & ~|wait_reg) begin
      fwd_after_next = 1'b0;
      snoop_next = snoop_next | spec_bit;
      wait_next = wait_next | spec_bit;
    end
    if (rsp_after_wait_reg & ~|snoop_reg & ~|wait_reg) begin
      rsp_after_wait_next = 1'b0;
      rsp_pend_next = 1'b1;
    end

    // A read whose target missed repeats its lookup once every answer is in, and finds the holders
    // left or escalates. Dirty data that an invalidation brought meanwhile fills the read instead.
    if (missed_reg & quiet) begin
      missed_next = 1'b0;
      if (data_expected_reg) begin
        fill_need_next = 1'b1;
      end else if (source_valid_reg) begin
        borrow_next = 1'b1;
        fill_need_next = 1'b1;
      end else begin
        phase_next = PHASE_RETRY;
        hold_next = {CLUSTERS{1'b0}};
        fill_need_next = 1'b0;
        ack_wait_next = 1'b0;
      end
    end

    // fill beats
    if (s_fill_sent) begin
      fill_sent_next[fill_sent_reg[0]] = 1'b1;
      if (fill_sent_reg[0]) begin
        fill_need_next = 1'b0;
      end
    end

    // core writeback data
    if (wb_wait_reg & wb_header_reg & (wb_cancel_reg | &data_beats_reg)) begin
      wb_wait_next   = 1'b0;
      mwb_pend_next  = ~wb_cancel_reg;
      done_pend_next = 1'b1;
    end
    if (s_mwb_sent) begin
      mwb_sent_next[mwb_sent_reg[0]] = 1'b1;
      if (mwb_sent_reg[0]) begin
        mwb_pend_next = 1'b0;
      end
    end

    // eviction: its own lookup once the back-invalidation is answered, then the writeback or Evict
    if ((EVICT != 0) & (phase_reg == PHASE_ACTIVE) & check_pend_reg & quiet) begin
      phase_next = PHASE_RETRY;
    end
    // A home snoop that waits for the eviction or core WriteBack keeps the dirty line in the
    // buffer, so that the snoop takes it instead of the writeback buffer.
    if (((EVICT != 0) | core_wb & (phase_reg == PHASE_ACTIVE)) & s_snoop_waits) begin
      kept_next = 1'b1;
      waitsnp_index_next = s_lend_snoop;
    end
    if (s_wb_left) begin
      wb_left_next[s_wb_left_beat] = 1'b1;
    end
    // a line lent on its way to the writeback buffer is dropped there
    if (s_lend) begin
      mwb_pend_next = 1'b0;
      drop_next = &mwb_sent_reg;
      lent_next = 1'b1;
      kept_next = 1'b0;
      waitsnp_index_next = s_lend_snoop;
    end
    if (s_snoop_end_valid & (s_snoop_end_index == waitsnp_index_reg)) begin
      lent_next = 1'b0;
      kept_next = 1'b0;
    end

    // A request's broadcast snoop sends dirty data home as a WriteBack, or an Evict when a core
    // had the line and no cluster tracks it, and then the request repeats its lookup.
    if ((SNOOP == 0) & (EVICT == 0) & bcast_reg & quiet & ~bcast_flushed_reg) begin
      bcast_flushed_next = 1'b1;
      mwb_pend_next = dirty_reg;
      evict_pend_next = ~dirty_reg & answer_hit_reg & bcast_alone_reg;
    end
    if ((SNOOP == 0) & (EVICT == 0) & bcast_reg & bcast_flushed_reg & ~mwb_pend_reg
        & ~evict_pend_reg & ~mwb_draining) begin
      bcast_next = 1'b0;
      phase_next = PHASE_RETRY;
    end

    // home snoop answer once the cluster snoops are done
    if (answer_after_reg & quiet) begin
      answer_after_next = 1'b0;
      if (dirty_reg) begin
        ldat_pend_next = 1'b1;
        answer_state_next = `KMR_LST_I;
      end else begin
        lrsp_pend_next = 1'b1;
      end
    end
    if (s_ldat_sent) begin
      ldat_sent_next[ldat_sent_reg[0]] = 1'b1;
      if (ldat_sent_reg[0]) begin
        ldat_pend_next = 1'b0;
      end
    end

    // decision
    if (s_decide & (EVICT != 0)) begin
      phase_next = PHASE_ACTIVE;
      check_pend_next = 1'b0;
      mwb_pend_next = dirty_reg & ~(forged_dirty_reg & d_holders_any);
      evict_pend_next = ~dirty_reg & d_evict_pend;
      lost_next = lost_next | forged_dirty_reg & ~d_holders_any;
    end

    // A link-down walk drops the line of a lost home. Dirty data is reported lost, and the way is
    // freed by one write once every holder has answered.
    if ((EVICT != 0) & walk_reg & quiet & ~walk_flushed_reg) begin
      walk_flushed_next = 1'b1;
      free_pend_next = 1'b1;
      lost_next = dirty_reg;
    end
    if (s_decide & (EVICT == 0)) begin
      phase_next = d_phase;
      first_next = 1'b0;
      source_valid_next = (d_phase == PHASE_ACTIVE) & d_keeper_valid & ~d_escalated;
      borrow_next = 1'b0;
      waitsnp_index_next = d_waitsnp_index;
      ahead_next = d_ahead;
      park_evict_next = d_park_evict;
      if (d_phase == PHASE_CHAINED & (woken_reg | s_wake)) begin
        phase_next = PHASE_RETRY;
      end
      if (d_phase == PHASE_ACTIVE) begin
        hold_next = d_hold;
        presence_next = d_presence;
        snoop_next = d_snoop;
        wait_next = d_snoop;
        fwd_after_next = d_fwd_after;
        missed_next = 1'b0;
        esc_pend_next = d_escalated;
        grant_beats_next = 2'b00;
        data_beats_next = 2'b00;
        data_expected_next = 1'b0;
        dirty_next = 1'b0;
        fill_need_next = d_fill_need;
        fill_sent_next = 2'b00;
        fill_err_next = d_fill_err;
        fill_contained_next = 1'b0;
        forged_lost_next = 1'b0;
        flush_next = 1'b0;
        forged_dirty_next = 1'b0;
        rsp_pend_next = d_rsp_pend;
        rsp_after_wait_next = d_rsp_after_wait;
        ack_wait_next = d_ack_wait;
        ack_pend_next = 1'b0;
        done_pend_next = d_done_pend;
        wb_wait_next = d_wb_wait;
        wb_header_next = 1'b0;
        wb_cancel_next = 1'b0;
        mwb_pend_next = 1'b0;
        mwb_sent_next = 2'b00;
        wb_left_next = 2'b00;
        drop_next = 1'b0;
        evict_pend_next = d_evict_pend;
        answer_after_next = d_answer_after;
        lrsp_pend_next = d_answer_now;
        ldat_pend_next = 1'b0;
        ldat_sent_next = 2'b00;
        answer_state_next = d_answer_state;
        wbsnp_pend_next = d_wbsnp_pend;
        if (d_lend_valid) begin
          ldat_pend_next = 1'b1;
          answer_state_next = `KMR_LST_I;
        end
        bcast_next = d_bcast;
        bcast_done_next = bcast_done_reg | d_bcast_clusters & {CLUSTERS{d_bcast}};
        bcast_flushed_next = 1'b0;
        answer_hit_next = d_answer_hit;
      end
    end

    // lookup issue and allocation
    if (s_alloc) begin
      phase_next = PHASE_LOOKUP;
      stale_next = 1'b0;
      lent_next = 1'b0;
      kept_next = 1'b0;
      first_next = 1'b1;
      woken_next = 1'b0;
      successor_next = 1'b0;
      kept_line_next = 1'b0;
      source_valid_next = 1'b0;
      borrow_next = 1'b0;
      hold_next = {CLUSTERS{1'b0}};
      bcast_next = 1'b0;
      bcast_done_next = {CLUSTERS{1'b0}};
      in_cam_next = 1'b1;
    end

    // an eviction starts active with its back-invalidation
    if (evict_alloc) begin
      phase_next = PHASE_ACTIVE;
      presence_next = s_alloc_targets;
      snoop_next = s_alloc_targets;
      wait_next = s_alloc_targets;
      lent_next = 1'b0;
      kept_next = 1'b0;
      fwd_after_next = 1'b0;
      missed_next = 1'b0;
      esc_pend_next = 1'b0;
      grant_beats_next = 2'b00;
      data_beats_next = 2'b00;
      data_expected_next = 1'b0;
      dirty_next = 1'b0;
      fill_need_next = 1'b0;
      fill_sent_next = 2'b00;
      fill_err_next = 1'b0;
      rsp_pend_next = 1'b0;
      rsp_after_wait_next = 1'b0;
      ack_wait_next = 1'b0;
      ack_pend_next = 1'b0;
      done_pend_next = 1'b0;
      wb_wait_next = 1'b0;
      mwb_pend_next = 1'b0;
      mwb_sent_next = 2'b00;
      wb_left_next = 2'b00;
      drop_next = 1'b0;
      evict_pend_next = 1'b0;
      answer_after_next = 1'b0;
      lrsp_pend_next = 1'b0;
      ldat_pend_next = 1'b0;
      wbsnp_pend_next = 1'b0;
      flush_next = 1'b0;
      forged_dirty_next = 1'b0;
      forged_lost_next = 1'b0;
      check_pend_next = ~s_alloc_walk;
      hold_next = s_alloc_hold;
      walk_flushed_next = 1'b0;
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
    // dirty data of the line has passed or when a home snoop may take the line.
    if (kept_line_reg & (s_keeper_release | s_line_end_valid & (s_line_end_line == line_reg)
        & ~s_line_end_parked & (~s_line_end_successor | s_line_end_renew))) begin
      kept_line_next = 1'b0;
      phase_next = PHASE_FREE;
    end

    // a contained core is sent no more snoops
    snoop_next = snoop_next & ~s_contain;
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_FREE;
      first_reg <= 1'b0;
      woken_reg <= 1'b0;
      successor_reg <= 1'b0;
      stale_reg <= 1'b0;
      hold_reg <= {CLUSTERS{1'b0}};
      snoop_reg <= {HOLDERS{1'b0}};
      wait_reg <= {HOLDERS{1'b0}};
      fwd_after_reg <= 1'b0;
      missed_reg <= 1'b0;
      kept_line_reg <= 1'b0;
      source_valid_reg <= 1'b0;
      borrow_reg <= 1'b0;
      esc_pend_reg <= 1'b0;
      grant_beats_reg <= 2'b00;
      data_beats_reg <= 2'b00;
      data_expected_reg <= 1'b0;
      fill_need_reg <= 1'b0;
      fill_sent_reg <= 2'b00;
      rsp_pend_reg <= 1'b0;
      rsp_after_wait_reg <= 1'b0;
      ack_wait_reg <= 1'b0;
      ack_pend_reg <= 1'b0;
      done_pend_reg <= 1'b0;
      wb_wait_reg <= 1'b0;
      wb_header_reg <= 1'b0;
      mwb_pend_reg <= 1'b0;
      mwb_sent_reg <= 2'b00;
      wb_left_reg <= 2'b00;
      drop_reg <= 1'b0;
      evict_pend_reg <= 1'b0;
      answer_after_reg <= 1'b0;
      lrsp_pend_reg <= 1'b0;
      ldat_pend_reg <= 1'b0;
      ldat_sent_reg <= 2'b00;
      wbsnp_pend_reg <= 1'b0;
      wbq_hit_reg <= 1'b0;
      park_evict_reg <= 1'b0;
      check_pend_reg <= 1'b0;
      lent_reg <= 1'b0;
      kept_reg <= 1'b0;
      bcast_reg <= 1'b0;
      bcast_flushed_reg <= 1'b0;
      bcast_done_reg <= {CLUSTERS{1'b0}};
      in_cam_reg <= 1'b0;
      flush_reg <= 1'b0;
      forged_dirty_reg <= 1'b0;
      forged_lost_reg <= 1'b0;
      fill_contained_reg <= 1'b0;
      walk_reg <= 1'b0;
      walk_flushed_reg <= 1'b0;
      free_pend_reg <= 1'b0;
      lost_reg <= 1'b0;
    end else begin
      phase_reg <= phase_next;
      first_reg <= first_next;
      woken_reg <= woken_next;
      successor_reg <= successor_next;
      stale_reg <= stale_next;
      hold_reg <= hold_next;
      snoop_reg <= snoop_next;
      wait_reg <= wait_next;
      fwd_after_reg <= fwd_after_next;
      missed_reg <= missed_next;
      kept_line_reg <= kept_line_next;
      source_valid_reg <= source_valid_next;
      borrow_reg <= borrow_next;
      esc_pend_reg <= esc_pend_next;
      grant_beats_reg <= grant_beats_next;
      data_beats_reg <= data_beats_next;
      data_expected_reg <= data_expected_next;
      fill_need_reg <= fill_need_next;
      fill_sent_reg <= fill_sent_next;
      rsp_pend_reg <= rsp_pend_next;
      rsp_after_wait_reg <= rsp_after_wait_next;
      ack_wait_reg <= ack_wait_next;
      ack_pend_reg <= ack_pend_next;
      done_pend_reg <= done_pend_next;
      wb_wait_reg <= wb_wait_next;
      wb_header_reg <= wb_header_next;
      mwb_pend_reg <= mwb_pend_next;
      mwb_sent_reg <= mwb_sent_next;
      wb_left_reg <= wb_left_next;
      drop_reg <= drop_next;
      evict_pend_reg <= evict_pend_next;
      answer_after_reg <= answer_after_next;
      lrsp_pend_reg <= lrsp_pend_next;
      ldat_pend_reg <= ldat_pend_next;
      ldat_sent_reg <= ldat_sent_next;
      wbsnp_pend_reg <= wbsnp_pend_next;
      park_evict_reg <= park_evict_next;
      check_pend_reg <= check_pend_next;
      lent_reg <= lent_next;
      kept_reg <= kept_next;
      bcast_reg <= bcast_next;
      bcast_flushed_reg <= bcast_flushed_next;
      bcast_done_reg <= bcast_done_next;
      in_cam_reg <= in_cam_next;
      flush_reg <= flush_next;
      forged_dirty_reg <= forged_dirty_next;
      forged_lost_reg <= forged_lost_next;
      fill_contained_reg <= fill_contained_next;
      walk_reg <= evict_alloc ? s_alloc_walk : walk_reg;
      walk_flushed_reg <= walk_flushed_next;
      free_pend_reg <= free_pend_next;
      lost_reg <= lost_next;
      if (s_alloc) begin
        wbq_hit_reg <= 1'b0;
      end else if (s_wbq_valid) begin
        wbq_hit_reg <= s_wbq_hit;
      end
    end

    waitsnp_index_reg <= waitsnp_index_next;
    ahead_reg <= ahead_next;
    presence_reg <= presence_next;
    grant_state_reg <= grant_state_next;
    grant_err_reg <= grant_err_next;
    dirty_reg <= dirty_next;
    fill_err_reg <= fill_err_next;
    wb_cancel_reg <= wb_cancel_next;
    answer_state_reg <= answer_state_next;
    answer_hit_reg <= answer_hit_next;
    data_holder_reg <= data_holder_next;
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
    if (evict_alloc) begin
      round_presence_reg <= s_alloc_targets;
      spec_cluster_reg <= {`KMR_CLUSTER_W{1'b0}};
      spec_core_reg <= {`KMR_CORE_W{1'b0}};
      spec_op_reg <= `KMR_OP_SNP_INV;
      escalated_reg <= 1'b0;
      data_need_reg <= 1'b0;
      fill_state_reg <= `KMR_CORE_I;
      rsp_op_reg <= `KMR_OP_COMP;
      rsp_state_reg <= `KMR_CORE_I;
      present_reg <= 1'b0;
      bcast_alone_reg <= 1'b0;
      owned_reg <= s_alloc_owned;
      rsp_err_reg <= 1'b0;
      way_reg <= {CLUSTERS{s_alloc_way}};
    end
    if (s_decide & (EVICT == 0)) begin
      source_reg <= d_keeper_index;
    end
    if (s_decide & (EVICT == 0) & (d_phase == PHASE_ACTIVE)) begin
      round_presence_reg <= d_presence;
      way_reg <= d_way;
      busy_reg <= d_busy;
      spec_cluster_reg <= d_spec_cluster;
      spec_core_reg <= d_spec_core;
      spec_op_reg <= d_spec_op;
      escalated_reg <= d_escalated;
      data_need_reg <= d_data_need;
      fill_state_reg <= d_fill_state;
      rsp_op_reg <= d_rsp_op;
      rsp_state_reg <= d_rsp_state;
      present_reg <= d_present;
      bcast_alone_reg <= d_bcast_alone;
      owned_reg <= d_owned;
      rsp_err_reg <= d_rsp_err;
    end
  end

  // Local-only phases, which a home snoop waits for. An eviction is local-only during its
  // back-invalidation and its own lookup, and again while its beats are read and once beat 0 is
  // offered to the writeback buffer. A core WriteBack is local-only except while its line waits,
  // in the entry's buffer or in the egress, for the writeback buffer. In those windows a home
  // snoop takes the line from the entry.
  wire handing;
  wire lendable;

  assign handing = mwb_sent_reg[0] & ~mwb_sent_reg[1] | wb_left_reg[0] & ~drop_reg;
  assign lendable = mwb_pend_reg & ~|mwb_sent_reg | &mwb_sent_reg & ~wb_left_reg[0] & ~drop_reg;
  assign local_only = SNOOP ? 1'b0 : EVICT ? check_pend_reg | ~quiet | handing
      : core_wb ? ~lendable : ~escalated_reg | ~quiet | fwd_after_reg | grant_in;

  assign m_valid = phase_reg != PHASE_FREE;
  assign m_phase = phase_reg;
  assign m_first = first_reg;
  assign m_stale = (SNOOP != 0) & stale_reg;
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
  assign m_hold = hold_reg;
  assign m_way = way_reg;
  assign m_presence = presence_reg;
  assign m_busy = busy_reg;
  assign m_snoop = snoop_reg;
  assign m_spec_cluster = spec_cluster_reg;
  assign m_spec_core = spec_core_reg;
  assign m_spec_op = spec_op_reg;
  assign m_retry = phase_reg == PHASE_RETRY;
  assign m_blocking = (phase_reg == PHASE_LOOKUP) | (phase_reg == PHASE_RETRY)
      | (phase_reg == PHASE_CHAINED) & (s_wake | woken_reg)
      | (phase_reg == PHASE_ACTIVE) & local_only & ~kept_line_reg;
  assign m_end_ready = (SNOOP == 0) & (EVICT == 0) & (phase_reg == PHASE_PARKED) & in_cam_reg
      | (phase_reg == PHASE_ACTIVE) & ~kept_line_reg & quiet & ~fwd_after_reg & ~esc_pend_reg
      & ~(escalated_reg & ~grant_in) & ~fill_need_reg & ~rsp_pend_reg & ~rsp_after_wait_reg
      & ~ack_wait_reg & ~ack_pend_reg & ~done_pend_reg & ~wb_wait_reg & ~mwb_pend_reg
      & ~evict_pend_reg & ~answer_after_reg & ~lrsp_pend_reg & ~ldat_pend_reg & ~wbsnp_pend_reg
      & ~check_pend_reg & ~lent_reg & ~missed_reg & ~mwb_draining & ~s_stream_held & ~flush_reg
      & ~(walk_reg & ~walk_flushed_reg) & ~free_pend_reg & ~lost_reg & ~timeout_reg
      & ~((SNOOP == 0) & (EVICT == 0) & bcast_reg);
  assign m_rsp_pend = rsp_pend_reg;
  assign m_rsp_op = rsp_op_reg;
  assign m_rsp_state = rsp_state_reg;
  assign m_fill_ready = fill_need_reg & quiet & ~fwd_after_reg
      & (escalated_reg ? grant_in : data_in);
  assign m_fill_beat = fill_sent_reg[0];
  assign m_fill_state = escalated_reg ? (grant_state_reg == `KMR_LST_O ? `KMR_CORE_E : `KMR_CORE_S)
      : dirty_reg ? `KMR_CORE_M : fill_state_reg;
  assign m_fill_err = escalated_reg ? grant_err_reg : fill_err_reg;
  assign m_fill_contained = fill_contained_reg | requester_contained & ~fill_sent_reg[0];
  assign m_escalated = escalated_reg;
  assign m_esc_pend = esc_pend_reg;
  assign m_unique = (op_reg == `KMR_OP_READ_UNIQUE) | successor_reg;
  assign m_grant_state = grant_state_reg;
  assign m_grant_err = grant_err_reg;
  assign m_ack_pend = ack_pend_reg;
  assign m_evict_pend = evict_pend_reg;
  assign m_done_pend = done_pend_reg;
  assign m_mwb_ready = mwb_pend_reg & ~kept_reg;
  assign m_mwb_beat = mwb_sent_reg[0];
  assign m_present = present_reg;
  assign m_lrsp_pend = lrsp_pend_reg;
  assign m_ldat_ready = ldat_pend_reg;
  assign m_ldat_beat = ldat_sent_reg[0];
  assign m_answer_state = answer_state_reg;
  assign m_answer_hit = answer_hit_reg;
  assign m_wbsnp_pend = wbsnp_pend_reg;
  assign m_bcast = bcast_reg;
  assign m_bcast_done = bcast_done_reg;
  assign m_in_cam = in_cam_reg;
  assign m_rsp_err = rsp_err_reg;
  assign m_contain = owed_live & {HOLDERS{expire}};
  assign m_timeout = timeout_reg;
  assign m_timeout_holder = timeout_holder_reg;
  assign m_forge = |answer_forge | beats_forge | wb_forge | ack_forge;
  assign m_forge_kind = |answer_forge ? FORGE_ANSWER : beats_forge | wb_forge & wb_header_reg ?
      FORGE_BEAT : wb_forge ? FORGE_WBHDR : FORGE_COMPACK;
  assign m_forge_holder = |answer_forge ? answer_holder : beats_forge ? data_holder_reg
      : {cluster_reg, core_reg};
  // A contained core counts as the dirty owner only if it was the sole holder when the snoop
  // round began. Holders that answered since may have sent the line to the requester.
  assign m_forge_data = |answer_forge ? owned_reg & (round_presence_reg == answer_holder_bit)
      : present_reg;
  assign m_forge_beat = data_beats_reg[0];
  assign m_forge_hit = ~bcast_reg;
  assign m_free_pend = free_pend_reg;
  assign m_waiting = waiting_reg;
  assign m_older = older_reg;
  assign m_lost = lost_reg;
  assign m_beat_drop = data_expected_reg & |(data_bit & s_contain)
      | (wb_wait_reg | wb_header_reg) & requester_contained;
  assign m_lendable = ((EVICT != 0) | core_wb) & (phase_reg == PHASE_ACTIVE) & ~check_pend_reg
      & lendable & ~lent_reg;
  assign m_wb_drop = drop_reg;
  // a kept line of the same line is stale once dirty data has passed through the socket
  assign m_renew = keep | (SNOOP == 0) & (EVICT == 0) & (dirty_reg | core_wb);
  assign m_kept = kept_line_reg;
  assign m_successor = successor_reg;
  assign m_borrow = borrow_reg;
  assign m_source = source_reg;

endmodule
