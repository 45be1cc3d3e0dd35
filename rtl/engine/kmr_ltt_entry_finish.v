`include "kmr_defs.vh"

module kmr_ltt_entry_finish #(
    parameter SNOOP = 0,
    parameter EVICT = 0
) (
    input clk,
    input rst,

    // allocation and decision
    input s_alloc,
    input s_alloc_evict,
    input s_alloc_walk,
    input s_decide,
    input s_start,
    input s_park,
    input d_escalated,
    input d_fill_need,
    input d_fill_err,
    input d_rsp_pend,
    input d_rsp_after_wait,
    input d_ack_wait,
    input d_done_pend,
    input d_wb_wait,
    input d_evict_pend,
    input d_answer_now,
    input d_answer_after,
    input [1:0] d_answer_state,
    input d_answer_hit,
    input d_wbsnp_pend,
    input d_lend_valid,
    input d_bcast,
    input d_bcast_alone,
    input [`KMR_CLUSTERS-1:0] d_bcast_clusters,
    input d_holders_any,

    // state of the entry and of its snoop round
    input s_active,
    input s_core_wb,
    input s_check_pend,
    input s_successor,
    input s_pass,
    input s_source_valid,
    input s_borrow,
    input s_requester_contained,
    input s_quiet,
    input s_snoops_done,
    input s_fwd_after,
    input s_missed,
    input s_target_failed,
    input s_sole_evicted,
    input s_data_expected,
    input [1:0] s_data_beats,
    input s_dirty,
    input s_escalated,
    input s_grant_in,
    input s_grant_err,
    input s_data_need,

    // events
    input s_answer,
    input [`KMR_CRSPU_OP_W-1:0] s_answer_op,
    input s_answer_hit,
    input s_answer_forged,
    input s_compack,
    input s_wbhdr,
    input s_wbhdr_cancel,
    input s_beats_forge,
    input s_wb_forge,

    // a home snoop takes the entry's dirty line, and the entry's writeback beats have left
    input s_snoop_waits,
    input s_lend,
    input s_waited_end,
    input s_wb_left,
    input s_wb_left_beat,

    // sends
    input s_esc_sent,
    input s_rsp_sent,
    input s_fill_sent,
    input s_mwb_sent,
    input s_ldat_sent,
    input s_lrsp_sent,
    input s_ack_sent,
    input s_evict_sent,
    input s_wbsnp_sent,
    input s_done_sent,
    input s_free_sent,
    input s_lost_taken,

    // state
    output m_idle,
    output m_keep,
    output m_local_only,
    output m_bcast_over,
    output m_esc_pend,
    output m_fill_need,
    output m_fill_ready,
    output m_fill_beat,
    output m_fill_err,
    output m_fill_contained,
    output m_rsp_pend,
    output m_rsp_after_wait,
    output m_ack_wait,
    output m_ack_pend,
    output m_done_pend,
    output m_wb_wait,
    output m_wb_header,
    output m_mwb_ready,
    output m_mwb_beat,
    output m_evict_pend,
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
    output m_free_pend,
    output m_lost
);

  localparam CLUSTERS = `KMR_CLUSTERS;

  reg esc_pend_reg;
  reg esc_pend_next;
  reg fill_need_reg;
  reg fill_need_next;
  reg [1:0] fill_sent_reg;
  reg [1:0] fill_sent_next;
  reg fill_err_reg;
  reg fill_err_next;
  reg fill_contained_reg;
  reg fill_contained_next;
  reg rsp_pend_reg;
  reg rsp_pend_next;
  reg rsp_after_wait_reg;
  reg rsp_after_wait_next;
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
  reg answer_hit_next;
  reg wbsnp_pend_reg;
  reg wbsnp_pend_next;
  reg lent_reg;
  reg lent_next;
  reg kept_reg;
  reg kept_next;
  reg pass_reg;
  reg pass_next;
  reg bcast_reg;
  reg bcast_next;
  reg bcast_flushed_reg;
  reg bcast_flushed_next;
  reg [CLUSTERS-1:0] bcast_done_reg;
  reg [CLUSTERS-1:0] bcast_done_next;
  reg bcast_alone_reg;
  reg flush_reg;
  reg flush_next;
  reg forged_dirty_reg;
  reg forged_dirty_next;
  reg forged_lost_reg;
  reg forged_lost_next;
  reg walk_reg;
  reg walk_flushed_reg;
  reg walk_flushed_next;
  reg free_pend_reg;
  reg free_pend_next;
  reg lost_reg;
  reg lost_next;

  wire mwb_draining;
  wire data_in;

  // a writeback is not over until the writeback buffer has its line, where a snoop's search finds it
  assign mwb_draining = |mwb_sent_reg & ~wb_left_reg[1];
  assign data_in = ~s_data_need | fill_err_reg | &s_data_beats | s_borrow;

  always @* begin
    esc_pend_next = esc_pend_reg & ~s_esc_sent;
    fill_need_next = fill_need_reg;
    fill_sent_next = fill_sent_reg;
    fill_err_next = fill_err_reg;
    fill_contained_next = fill_contained_reg | s_requester_contained & ~fill_sent_reg[0];
    rsp_pend_next = rsp_pend_reg & ~s_rsp_sent;
    rsp_after_wait_next = rsp_after_wait_reg;
    ack_wait_next = ack_wait_reg;
    ack_pend_next = ack_pend_reg & ~s_ack_sent;
    done_pend_next = done_pend_reg & ~s_done_sent;
    wb_wait_next = wb_wait_reg;
    wb_header_next = wb_header_reg;
    wb_cancel_next = wb_cancel_reg;
    mwb_pend_next = mwb_pend_reg;
    mwb_sent_next = mwb_sent_reg;
    wb_left_next = wb_left_reg;
    drop_next = drop_reg;
    evict_pend_next = evict_pend_reg & ~s_evict_sent;
    answer_after_next = answer_after_reg;
    lrsp_pend_next = lrsp_pend_reg & ~s_lrsp_sent;
    ldat_pend_next = ldat_pend_reg;
    ldat_sent_next = ldat_sent_reg;
    answer_state_next = answer_state_reg;
    answer_hit_next = answer_hit_reg;
    wbsnp_pend_next = wbsnp_pend_reg & ~s_wbsnp_sent;
    lent_next = lent_reg;
    kept_next = kept_reg;
    pass_next = pass_reg;
    bcast_next = bcast_reg;
    bcast_flushed_next = bcast_flushed_reg;
    bcast_done_next = bcast_done_reg;
    flush_next = flush_reg;
    forged_dirty_next = forged_dirty_reg;
    forged_lost_next = forged_lost_reg;
    walk_flushed_next = walk_flushed_reg;
    free_pend_next = free_pend_reg & ~s_free_sent;
    lost_next = lost_reg & ~s_lost_taken;

    // snoop answers and completions
    if (s_answer & bcast_reg & s_answer_hit) begin
      answer_hit_next = 1'b1;
    end
    if (s_target_failed) begin
      fill_err_next  = 1'b1;
      fill_need_next = 1'b1;
    end
    if (s_sole_evicted & ~bcast_reg) begin
      answer_state_next = `KMR_LST_I;
      answer_hit_next   = 1'b0;
    end
    // The poisoned line of a contained owner goes home from a read, which itself fails, and an
    // eviction drops it if its own lookup finds other holders.
    if (s_answer & s_answer_forged & (s_answer_op == `KMR_OP_SNP_RESP_DATA)) begin
      flush_next = (SNOOP == 0) & (EVICT == 0);
      forged_dirty_next = 1'b1;
      forged_lost_next = 1'b1;
      lost_next = EVICT == 0;
    end
    if (s_wbhdr & s_answer_forged & ~s_wbhdr_cancel) begin
      lost_next = 1'b1;
      forged_lost_next = 1'b1;
    end
    // beats made up behind a header that the core sent itself poison the line as well
    if ((s_beats_forge | s_wb_forge & wb_header_reg & ~wb_cancel_reg) & ~forged_lost_reg & ~walk_reg)
    begin
      lost_next = 1'b1;
      forged_lost_next = 1'b1;
    end
    if (flush_reg & &s_data_beats) begin
      flush_next = 1'b0;
      mwb_pend_next = 1'b1;
    end
    if (s_compack) begin
      ack_wait_next  = 1'b0;
      ack_pend_next  = s_escalated;
      done_pend_next = 1'b1;
    end
    if (s_wbhdr) begin
      wb_header_next = 1'b1;
      wb_cancel_next = s_wbhdr_cancel;
    end

    // completion after the invalidations
    if (rsp_after_wait_reg & s_snoops_done) begin
      rsp_after_wait_next = 1'b0;
      rsp_pend_next = 1'b1;
    end

    // A read whose target missed repeats its lookup once every answer is in, and finds the holders
    // left or escalates. Dirty data that an invalidation brought meanwhile fills the read instead.
    if (s_missed & s_quiet) begin
      if (s_data_expected | s_source_valid) begin
        fill_need_next = 1'b1;
      end else begin
        fill_need_next = 1'b0;
        ack_wait_next  = 1'b0;
      end
    end

    // fill beats
    if (s_fill_sent) begin
      fill_sent_next[fill_sent_reg[0]] = 1'b1;
      if (fill_sent_reg[0]) begin
        fill_need_next = 1'b0;
      end
    end

    // Core writeback data. The dirty line of this home's line stays in the socket when a request
    // is chained behind the WriteBack, which then keeps it for that request instead of sending it
    // home.
    if (wb_wait_reg & wb_header_reg & (wb_cancel_reg | &s_data_beats)) begin
      wb_wait_next = 1'b0;
      pass_next = ~wb_cancel_reg & s_pass & s_successor & ~forged_lost_reg & ~lost_reg;
      mwb_pend_next = ~wb_cancel_reg & ~pass_next;
      done_pend_next = 1'b1;
    end
    if (s_mwb_sent) begin
      mwb_sent_next[mwb_sent_reg[0]] = 1'b1;
      if (mwb_sent_reg[0]) begin
        mwb_pend_next = 1'b0;
      end
    end

    // A home snoop that waits for the eviction or core WriteBack keeps the dirty line in the
    // buffer, so that the snoop takes it instead of the writeback buffer.
    if (((EVICT != 0) | s_core_wb & s_active) & s_snoop_waits) begin
      kept_next = 1'b1;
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
    end
    if (s_waited_end) begin
      lent_next = 1'b0;
      kept_next = 1'b0;
    end

    // A request's broadcast snoop sends dirty data home as a WriteBack, or an Evict when a core
    // had the line and no cluster tracks it, and then the request repeats its lookup.
    if ((SNOOP == 0) & (EVICT == 0) & bcast_reg & s_quiet & ~bcast_flushed_reg) begin
      bcast_flushed_next = 1'b1;
      mwb_pend_next = s_dirty;
      evict_pend_next = ~s_dirty & answer_hit_reg & bcast_alone_reg;
    end
    if ((SNOOP == 0) & (EVICT == 0) & bcast_reg & bcast_flushed_reg & ~mwb_pend_reg
        & ~evict_pend_reg & ~mwb_draining) begin
      bcast_next = 1'b0;
    end

    // home snoop answer once the cluster snoops are done
    if (answer_after_reg & s_quiet) begin
      answer_after_next = 1'b0;
      if (s_dirty) begin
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

    // decision of an eviction
    if (s_decide & (EVICT != 0)) begin
      mwb_pend_next = s_dirty & ~(forged_dirty_reg & d_holders_any);
      evict_pend_next = ~s_dirty & d_evict_pend;
      lost_next = lost_next | forged_dirty_reg & ~d_holders_any;
    end

    // A link-down walk drops the line of a lost home. Dirty data is reported lost, and the way is
    // freed by one write once every holder has answered.
    if ((EVICT != 0) & walk_reg & s_quiet & ~walk_flushed_reg) begin
      walk_flushed_next = 1'b1;
      free_pend_next = 1'b1;
      lost_next = s_dirty;
    end

    // decision of a request or home snoop
    if (s_start) begin
      esc_pend_next = d_escalated;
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
      pass_next = 1'b0;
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

    // A parked request gives up its place in the chain of its line, and the operations that pass it
    // meanwhile can give the line to cores of a cluster that it has already snooped whole.
    if (s_park) begin
      bcast_done_next = {CLUSTERS{1'b0}};
    end

    // allocation
    if (s_alloc) begin
      lent_next = 1'b0;
      kept_next = 1'b0;
      pass_next = 1'b0;
      bcast_next = 1'b0;
      bcast_done_next = {CLUSTERS{1'b0}};
    end

    // an eviction starts active with its back-invalidation
    if (s_alloc_evict) begin
      lent_next = 1'b0;
      kept_next = 1'b0;
      esc_pend_next = 1'b0;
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
      walk_flushed_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      esc_pend_reg <= 1'b0;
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
      lent_reg <= 1'b0;
      kept_reg <= 1'b0;
      pass_reg <= 1'b0;
      bcast_reg <= 1'b0;
      bcast_flushed_reg <= 1'b0;
      bcast_done_reg <= {CLUSTERS{1'b0}};
      flush_reg <= 1'b0;
      forged_dirty_reg <= 1'b0;
      forged_lost_reg <= 1'b0;
      fill_contained_reg <= 1'b0;
      walk_reg <= 1'b0;
      walk_flushed_reg <= 1'b0;
      free_pend_reg <= 1'b0;
      lost_reg <= 1'b0;
    end else begin
      esc_pend_reg <= esc_pend_next;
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
      lent_reg <= lent_next;
      kept_reg <= kept_next;
      pass_reg <= pass_next;
      bcast_reg <= bcast_next;
      bcast_flushed_reg <= bcast_flushed_next;
      bcast_done_reg <= bcast_done_next;
      flush_reg <= flush_next;
      forged_dirty_reg <= forged_dirty_next;
      forged_lost_reg <= forged_lost_next;
      fill_contained_reg <= fill_contained_next;
      walk_reg <= s_alloc_evict ? s_alloc_walk : walk_reg;
      walk_flushed_reg <= walk_flushed_next;
      free_pend_reg <= free_pend_next;
      lost_reg <= lost_next;
    end

    fill_err_reg <= fill_err_next;
    wb_cancel_reg <= wb_cancel_next;
    answer_state_reg <= answer_state_next;
    answer_hit_reg <= answer_hit_next;
    if (s_alloc_evict) begin
      bcast_alone_reg <= 1'b0;
    end
    if (s_start) begin
      bcast_alone_reg <= d_bcast_alone;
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
  assign m_local_only = SNOOP ? 1'b0 : EVICT ? s_check_pend | ~s_quiet | handing
      : s_core_wb ? ~lendable : ~s_escalated | ~s_quiet | s_fwd_after | s_grant_in;
  assign m_lendable = ((EVICT != 0) | s_core_wb) & s_active & ~s_check_pend & lendable & ~lent_reg;

  // A read whose buffer holds the clean line that it filled keeps the line for the request chained
  // behind it, because its requester may send Evict before that request's hand-off arrives.
  assign m_keep = (SNOOP == 0) & (EVICT == 0) & (s_core_wb ? pass_reg : s_successor & ~s_borrow
      & ~fill_contained_reg & (s_escalated ? s_grant_in & ~s_grant_err
      : s_data_need & &s_data_beats & ~s_dirty & ~fill_err_reg));

  assign m_idle = ~esc_pend_reg & ~fill_need_reg & ~rsp_pend_reg & ~rsp_after_wait_reg
      & ~ack_wait_reg & ~ack_pend_reg & ~done_pend_reg & ~wb_wait_reg & ~mwb_pend_reg
      & ~evict_pend_reg & ~answer_after_reg & ~lrsp_pend_reg & ~ldat_pend_reg & ~wbsnp_pend_reg
      & ~lent_reg & ~mwb_draining & ~flush_reg & ~(walk_reg & ~walk_flushed_reg) & ~free_pend_reg
      & ~lost_reg & ~((SNOOP == 0) & (EVICT == 0) & bcast_reg);
  assign m_bcast_over = (SNOOP == 0) & (EVICT == 0) & bcast_reg & bcast_flushed_reg & ~mwb_pend_reg
      & ~evict_pend_reg & ~mwb_draining;
  assign m_esc_pend = esc_pend_reg;
  assign m_fill_need = fill_need_reg;
  assign m_fill_ready = fill_need_reg & s_quiet & ~s_fwd_after
      & (s_escalated ? s_grant_in : data_in);
  assign m_fill_beat = fill_sent_reg[0];
  assign m_fill_err = s_escalated ? s_grant_err : fill_err_reg;
  assign m_fill_contained = fill_contained_reg | s_requester_contained & ~fill_sent_reg[0];
  assign m_rsp_pend = rsp_pend_reg;
  assign m_rsp_after_wait = rsp_after_wait_reg;
  assign m_ack_wait = ack_wait_reg;
  assign m_ack_pend = ack_pend_reg;
  assign m_done_pend = done_pend_reg;
  assign m_wb_wait = wb_wait_reg;
  assign m_wb_header = wb_header_reg;
  assign m_mwb_ready = mwb_pend_reg & ~kept_reg;
  assign m_mwb_beat = mwb_sent_reg[0];
  assign m_evict_pend = evict_pend_reg;
  assign m_lrsp_pend = lrsp_pend_reg;
  assign m_ldat_ready = ldat_pend_reg;
  assign m_ldat_beat = ldat_sent_reg[0];
  assign m_answer_state = answer_state_reg;
  assign m_answer_hit = answer_hit_reg;
  assign m_wbsnp_pend = wbsnp_pend_reg;
  assign m_wb_drop = drop_reg;
  assign m_bcast = bcast_reg;
  assign m_bcast_done = bcast_done_reg;
  assign m_free_pend = free_pend_reg;
  assign m_lost = lost_reg;

endmodule
