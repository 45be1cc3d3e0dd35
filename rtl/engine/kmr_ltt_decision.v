`include "kmr_defs.vh"

module kmr_ltt_decision #(
    parameter ENTRIES = `KMR_LTT_ENTRIES
) (
    input [`KMR_SOCKET_W-1:0] socket_id,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain,
    input [`KMR_SOCKETS-1:0] s_lost_homes,

    // lookup record
    input s_rec_valid,
    input [1:0] s_rec_kind,
    input [$clog2(ENTRIES)-1:0] s_rec_index,
    input [`KMR_LINE_W-1:0] s_rec_line,
    input s_rec_cam_hit,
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

    // entries
    input [ENTRIES-1:0] s_valid,
    input [ENTRIES*3-1:0] s_phase,
    input [ENTRIES-1:0] s_first,
    input [ENTRIES-1:0] s_stale,
    input [ENTRIES*`KMR_LINE_W-1:0] s_line,
    input [ENTRIES*`KMR_SF_SET_W-1:0] s_set,
    input [ENTRIES*`KMR_CLUSTER_W-1:0] s_cluster,
    input [ENTRIES*`KMR_CORE_W-1:0] s_core,
    input [ENTRIES*`KMR_CREQ_OP_W-1:0] s_op,
    input [ENTRIES*`KMR_LOP_W-1:0] s_lop,
    input [ENTRIES-1:0] s_wbq_hit,
    input [ENTRIES*`KMR_CLUSTERS-1:0] s_bcast_done,
    input [ENTRIES-1:0] s_blocking,
    input [ENTRIES-1:0] s_lendable,
    input [ENTRIES-1:0] s_waiting,
    input [ENTRIES*`KMR_LTT_REQ_ENTRIES-1:0] s_older,
    input [ENTRIES-1:0] s_kept,
    input [ENTRIES-1:0] s_kept_dirty,
    input [ENTRIES-1:0] s_kept_owned,
    input [ENTRIES-1:0] s_read_behind,
    input [ENTRIES-1:0] s_hand,
    input [ENTRIES-1:0] s_hand_write,
    input [ENTRIES*(`KMR_CLUSTER_W+`KMR_CORE_W+`KMR_SF_WAY_W+2)-1:0] s_hand_fields,
    input [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] s_busy_ways,
    input s_evict_free,

    // entries of the record's line
    output [ENTRIES-1:0] m_line_match,
    output [ENTRIES-1:0] m_keeper_match,
    output [$clog2(ENTRIES)-1:0] m_keeper_index,

    // snoop filter writes of the decision
    output [`KMR_CLUSTERS-1:0] m_write_valid,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_write_way,
    output [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] m_write_mask,
    output [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] m_write_value,
    output [`KMR_CLUSTERS-1:0] m_hold_valid,

    // eviction entry of a victim or of a link-down walk record
    output m_alloc_valid,
    output [`KMR_CLUSTER_W-1:0] m_alloc_cluster,
    output [`KMR_LINE_W-1:0] m_alloc_line,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_alloc_targets,
    output m_alloc_owned,
    output m_alloc_walk,
    output [`KMR_CLUSTERS-1:0] m_alloc_hold,
    output [`KMR_SF_WAY_W-1:0] m_alloc_way,
    output [`KMR_CLUSTERS-1:0] m_walk_taken,

    // decision of the record's entry
    output m_decide,
    output m_first,
    output m_successor,
    output m_snoop_decide,
    output [$clog2(`KMR_LTT_SNP_ENTRIES)-1:0] m_snoop_slot,
    output m_set_wake,
    output [`KMR_SF_SET_W-1:0] m_rec_set,
    output [2:0] m_phase,
    output [$clog2(`KMR_LTT_SNP_ENTRIES)-1:0] m_waitsnp_index,
    output [ENTRIES-1:0] m_ahead,
    output [`KMR_CLUSTERS-1:0] m_hold,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_way,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_presence,
    output [`KMR_CLUSTERS-1:0] m_busy,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_snoop,
    output [`KMR_CLUSTER_W-1:0] m_spec_cluster,
    output [`KMR_CORE_W-1:0] m_spec_core,
    output [`KMR_CSNP_OP_W-1:0] m_spec_op,
    output m_fwd_after,
    output m_escalated,
    output m_fill_need,
    output m_data_need,
    output [`KMR_CORE_ST_W-1:0] m_fill_state,
    output m_rsp_pend,
    output m_rsp_after_wait,
    output [`KMR_CRSPD_OP_W-1:0] m_rsp_op,
    output [`KMR_CORE_ST_W-1:0] m_rsp_state,
    output m_ack_wait,
    output m_done_pend,
    output m_wb_wait,
    output m_present,
    output m_evict_pend,
    output m_answer_now,
    output m_answer_after,
    output [1:0] m_answer_state,
    output m_answer_hit,
    output m_wbsnp_pend,
    output m_park_evict,
    output m_lend_valid,
    output [$clog2(ENTRIES)-1:0] m_lend_index,
    output m_bcast,
    output m_bcast_alone,
    output [`KMR_CLUSTERS-1:0] m_bcast_clusters,
    output m_owned,
    output m_fill_err,
    output m_rsp_err,
    output m_holders_any,
    output m_borrow,
    output m_kept_take,
    output m_pass,
    output m_read_chain
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam SNOOPS = `KMR_LTT_SNP_ENTRIES;
  localparam SNOOP_W = $clog2(SNOOPS);
  localparam FIRST_EVICT = REQUESTS + SNOOPS;
  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam LINE_W = `KMR_LINE_W;
  localparam SET_W = `KMR_SF_SET_W;
  localparam DEC_W = 2 + `KMR_CLUSTER_W + `KMR_CORE_W + `KMR_CREQ_OP_W + `KMR_LOP_W + 1 + CLUSTERS;
  localparam HAND_W = `KMR_CLUSTER_W + `KMR_CORE_W + WAY_W + 2;

  localparam [1:0] KIND_WALK = 2'd3;
  localparam [2:0] PHASE_PARKED = 3'd5;
  localparam [2:0] PHASE_ACTIVE = 3'd7;

  wire [ENTRIES-1:0] line_equal;
  wire [ENTRIES-1:0] line_match;
  wire [ENTRIES-1:0] keeper_match;
  reg [INDEX_W-1:0] keeper_index;
  wire decide;
  wire [2:0] d_phase;
  wire [CLUSTERS*WAY_W-1:0] d_way;
  wire d_evict_valid;
  wire [`KMR_CLUSTER_W-1:0] d_evict_cluster;
  wire [LINE_W-1:0] d_evict_line;
  wire [HOLDERS-1:0] d_evict_targets;
  wire d_evict_owned;
  wire d_lend_valid;
  wire [INDEX_W-1:0] d_lend_index;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_match
      assign line_equal[entry] = s_valid[entry] & (s_line[entry*LINE_W+:LINE_W] == s_rec_line);
    end
  endgenerate

  // A kept line is invisible to the decision except as the source of a missed hand-off. A line
  // has at most one kept copy.
  assign line_match   = line_equal & ~s_kept;
  assign keeper_match = line_equal & s_kept;

  always @* begin : b_keeper
    integer scan_keeper;

    keeper_index = {INDEX_W{1'b0}};
    for (scan_keeper = 0; scan_keeper < REQUESTS; scan_keeper = scan_keeper + 1) begin
      if (keeper_match[scan_keeper]) begin
        keeper_index = keeper_index | scan_keeper[INDEX_W-1:0];
      end
    end
  end

  wire keeper_dirty;
  wire keeper_owned;

  assign keeper_dirty   = |(keeper_match & s_kept_dirty);
  assign keeper_owned   = |(keeper_match & s_kept_owned);

  assign m_line_match   = line_match;
  assign m_keeper_match = keeper_match;
  assign m_keeper_index = keeper_index;

  // Fields of the record's entry are read through a one-hot select, because an index-driven read
  // of the wide entry vectors becomes a shifter that synthesis tries to share.
  wire [ENTRIES*DEC_W-1:0] decide_fields;
  wire [ENTRIES-1:0] rec_hot;
  wire [DEC_W-1:0] rec_fields;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_fields
      assign decide_fields[entry*DEC_W+:DEC_W] = {
        s_bcast_done[entry*CLUSTERS+:CLUSTERS],
        s_wbq_hit[entry],
        s_lop[entry*`KMR_LOP_W+:`KMR_LOP_W],
        s_op[entry*`KMR_CREQ_OP_W+:`KMR_CREQ_OP_W],
        s_core[entry*`KMR_CORE_W+:`KMR_CORE_W],
        s_cluster[entry*`KMR_CLUSTER_W+:`KMR_CLUSTER_W],
        s_stale[entry],
        s_first[entry]
      };
      assign rec_hot[entry] = s_rec_index == entry;
    end
  endgenerate

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (DEC_W)
  ) u_rec_select (
      .s_one_hot(rec_hot),
      .s_vector (decide_fields),
      .m_value  (rec_fields)
  );

  // the CompAck write owed ahead of a request that looked up early
  wire [ENTRIES*(HAND_W+2)-1:0] hand_vector;
  wire rec_hand;
  wire rec_hand_write;
  wire [HAND_W-1:0] rec_hand_fields;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_hand
      assign hand_vector[entry*(HAND_W+2)+:HAND_W+2] = {
        s_hand_write[entry], s_hand[entry], s_hand_fields[entry*HAND_W+:HAND_W]
      };
    end
  endgenerate

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (HAND_W + 2)
  ) u_hand_select (
      .s_one_hot(rec_hot),
      .s_vector (hand_vector),
      .m_value  ({rec_hand_write, rec_hand, rec_hand_fields})
  );

  // requests waiting for a way of the record's set in the record's cluster, and the record's age
  wire [REQUESTS-1:0] wait_same;
  wire [REQUESTS-1:0] rec_older;
  wire rec_waiting;
  wire [SET_W-1:0] rec_set;
  wire d_park_room;

  assign rec_set = `KMR_SF_SET_OF(s_rec_line);
  assign rec_waiting = |(s_waiting[REQUESTS-1:0] & rec_hot[REQUESTS-1:0]);

  generate
    for (entry = 0; entry < REQUESTS; entry = entry + 1) begin : g_wait_same
      assign wait_same[entry] = s_waiting[entry] & (s_set[entry*SET_W+:SET_W] == rec_set)
          & (s_cluster[entry*`KMR_CLUSTER_W+:`KMR_CLUSTER_W] == rec_fields[2+:`KMR_CLUSTER_W]);
    end
  endgenerate

  kmr_ltt_select #(
      .ENTRIES(REQUESTS),
      .WIDTH  (REQUESTS)
  ) u_older_select (
      .s_one_hot(rec_hot[REQUESTS-1:0]),
      .s_vector (s_older[REQUESTS*REQUESTS-1:0]),
      .m_value  (rec_older)
  );

  // home snoops that have started
  wire [SNOOPS-1:0] snoop_running;

  generate
    for (entry = 0; entry < SNOOPS; entry = entry + 1) begin : g_snoop_running
      assign snoop_running[entry] = s_phase[(REQUESTS+entry)*3+:3] == PHASE_ACTIVE;
    end
  endgenerate

  kmr_engine_decide #(
      .ENTRIES (ENTRIES),
      .REQUESTS(REQUESTS)
  ) u_decide (
      .socket_id(socket_id),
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
      .s_rec_bcast_valid(s_rec_bcast_valid),
      .s_rec_uncorrectable(s_rec_uncorrectable),
      .s_rec_victim_state(s_rec_victim_state),
      .s_contain(s_contain),
      .s_lost_homes(s_lost_homes),
      .s_first(rec_fields[0]),
      .s_stale(rec_fields[1]),
      .s_cluster(rec_fields[2+:`KMR_CLUSTER_W]),
      .s_core(rec_fields[2+`KMR_CLUSTER_W+:`KMR_CORE_W]),
      .s_op(rec_fields[2+`KMR_CLUSTER_W+`KMR_CORE_W+:`KMR_CREQ_OP_W]),
      .s_lop(rec_fields[2+`KMR_CLUSTER_W+`KMR_CORE_W+`KMR_CREQ_OP_W+:`KMR_LOP_W]),
      .s_wbq_hit(rec_fields[DEC_W-CLUSTERS-1]),
      .s_bcast_done(rec_fields[DEC_W-CLUSTERS+:CLUSTERS]),
      .s_line_match(line_match),
      .s_blocking(s_blocking),
      .s_busy_ways(s_busy_ways),
      .s_evict_free(s_evict_free),
      .s_lendable(s_lendable),
      .s_keeper_valid(|keeper_match),
      .s_keeper_dirty(keeper_dirty),
      .s_keeper_owned(keeper_owned),
      .s_keeper_index(keeper_index),
      .s_read_behind(|(s_read_behind & rec_hot)),
      .s_wait_same(wait_same),
      .s_waiting(rec_waiting),
      .s_older(rec_older),
      .s_snoop_running(snoop_running),
      .s_hand(rec_hand),
      .s_hand_write(rec_hand_write),
      .s_hand_cluster(rec_hand_fields[0+:`KMR_CLUSTER_W]),
      .s_hand_core(rec_hand_fields[`KMR_CLUSTER_W+:`KMR_CORE_W]),
      .s_hand_way(rec_hand_fields[`KMR_CLUSTER_W+`KMR_CORE_W+:WAY_W]),
      .s_hand_escalated(rec_hand_fields[HAND_W-2]),
      .s_hand_owned(rec_hand_fields[HAND_W-1]),
      .m_write_valid(m_write_valid),
      .m_write_way(m_write_way),
      .m_write_mask(m_write_mask),
      .m_write_value(m_write_value),
      .m_hold_valid(m_hold_valid),
      .m_evict_valid(d_evict_valid),
      .m_evict_owned(d_evict_owned),
      .m_evict_cluster(d_evict_cluster),
      .m_evict_line(d_evict_line),
      .m_evict_targets(d_evict_targets),
      .m_park_evict(m_park_evict),
      .m_lend_valid(d_lend_valid),
      .m_bcast(m_bcast),
      .m_bcast_alone(m_bcast_alone),
      .m_bcast_clusters(m_bcast_clusters),
      .m_lend_index(d_lend_index),
      .m_decide(decide),
      .m_successor(m_successor),
      .m_phase(d_phase),
      .m_waitsnp_index(m_waitsnp_index),
      .m_ahead(m_ahead),
      .m_hold(m_hold),
      .m_way(d_way),
      .m_presence(m_presence),
      .m_busy(m_busy),
      .m_snoop(m_snoop),
      .m_spec_cluster(m_spec_cluster),
      .m_spec_core(m_spec_core),
      .m_spec_op(m_spec_op),
      .m_fwd_after(m_fwd_after),
      .m_escalated(m_escalated),
      .m_fill_need(m_fill_need),
      .m_data_need(m_data_need),
      .m_fill_state(m_fill_state),
      .m_rsp_pend(m_rsp_pend),
      .m_rsp_after_wait(m_rsp_after_wait),
      .m_rsp_op(m_rsp_op),
      .m_rsp_state(m_rsp_state),
      .m_ack_wait(m_ack_wait),
      .m_done_pend(m_done_pend),
      .m_wb_wait(m_wb_wait),
      .m_present(m_present),
      .m_evict_pend(m_evict_pend),
      .m_answer_now(m_answer_now),
      .m_answer_after(m_answer_after),
      .m_answer_state(m_answer_state),
      .m_answer_hit(m_answer_hit),
      .m_wbsnp_pend(m_wbsnp_pend),
      .m_owned(m_owned),
      .m_fill_err(m_fill_err),
      .m_rsp_err(m_rsp_err),
      .m_holders_any(m_holders_any),
      .m_park_room(d_park_room),
      .m_borrow(m_borrow),
      .m_kept_take(m_kept_take),
      .m_pass(m_pass),
      .m_read_chain(m_read_chain)
  );


  assign m_decide = decide;
  assign m_first = rec_fields[0];
  assign m_phase = d_phase;
  assign m_way = d_way;
  assign m_lend_valid = d_lend_valid;
  assign m_lend_index = d_lend_index;
  assign m_rec_set = rec_set;

  // parked requests of the set look up again when a waiting request leaves, or when a younger one
  // parked behind them although the set had room
  assign m_set_wake = decide & (rec_waiting & (d_phase != PHASE_PARKED) | d_park_room);

  // A link-down walk record offers a lost way in some clusters. The lowest one is taken into an
  // eviction entry when one is free, and the others are offered again by the walk's revisit.
  wire walk_record;
  wire [CLUSTERS-1:0] walk_lowest;
  wire walk_take;
  wire [`KMR_CLUSTER_W-1:0] walk_cluster;
  wire [LINE_W-1:0] walk_line;
  wire [CORES-1:0] walk_presence;
  wire [`KMR_SF_ST_W-1:0] walk_state;
  wire [WAY_W-1:0] walk_way;
  wire [HOLDERS-1:0] walk_targets;

  assign walk_record = s_rec_valid & (s_rec_kind == KIND_WALK);
  assign walk_lowest = s_rec_victim_valid & ~(s_rec_victim_valid - 1'b1);
  assign walk_take = walk_record & |s_rec_victim_valid & s_evict_free;
  assign walk_cluster = {walk_lowest[3] | walk_lowest[2], walk_lowest[3] | walk_lowest[1]};

  kmr_ltt_select #(
      .ENTRIES(CLUSTERS),
      .WIDTH  (LINE_W + CORES + `KMR_SF_ST_W + WAY_W)
  ) u_walk_select (
      .s_one_hot(walk_lowest),
      .s_vector({
        s_rec_victim_line[3*LINE_W+:LINE_W],
        s_rec_victim_presence[3*CORES+:CORES],
        s_rec_victim_state[3*`KMR_SF_ST_W+:`KMR_SF_ST_W],
        s_rec_victim_way[3*WAY_W+:WAY_W],
        s_rec_victim_line[2*LINE_W+:LINE_W],
        s_rec_victim_presence[2*CORES+:CORES],
        s_rec_victim_state[2*`KMR_SF_ST_W+:`KMR_SF_ST_W],
        s_rec_victim_way[2*WAY_W+:WAY_W],
        s_rec_victim_line[1*LINE_W+:LINE_W],
        s_rec_victim_presence[1*CORES+:CORES],
        s_rec_victim_state[1*`KMR_SF_ST_W+:`KMR_SF_ST_W],
        s_rec_victim_way[1*WAY_W+:WAY_W],
        s_rec_victim_line[0+:LINE_W],
        s_rec_victim_presence[0+:CORES],
        s_rec_victim_state[0+:`KMR_SF_ST_W],
        s_rec_victim_way[0+:WAY_W]
      }),
      .m_value({walk_line, walk_presence, walk_state, walk_way})
  );

  generate
    for (entry = 0; entry < HOLDERS; entry = entry + 1) begin : g_walk_targets
      assign walk_targets[entry] = walk_lowest[entry/CORES] & walk_presence[entry%CORES];
    end
  endgenerate

  assign m_alloc_valid = d_evict_valid | walk_take;
  assign m_alloc_cluster = walk_record ? walk_cluster : d_evict_cluster;
  assign m_alloc_line = walk_record ? walk_line : d_evict_line;
  assign m_alloc_targets = walk_record ? walk_targets : d_evict_targets;
  assign m_alloc_owned = walk_record ? walk_state == `KMR_SF_ST_O : d_evict_owned;
  assign m_alloc_walk = walk_record;
  assign m_alloc_hold = walk_lowest & {CLUSTERS{walk_record}};
  assign m_alloc_way = walk_way;
  assign m_walk_taken = walk_lowest & {CLUSTERS{walk_take}};

  assign m_snoop_decide = decide & (s_rec_index >= REQUESTS) & (s_rec_index < FIRST_EVICT);
  assign m_snoop_slot = s_rec_index[SNOOP_W-1:0];

  wire unused_entries;
  assign unused_entries = ^{
    s_phase[ENTRIES*3-1:FIRST_EVICT*3],
    s_phase[REQUESTS*3-1:0],
    s_set[ENTRIES*SET_W-1:REQUESTS*SET_W],
    s_waiting[ENTRIES-1:REQUESTS],
    s_older[ENTRIES*REQUESTS-1:REQUESTS*REQUESTS]
  };

endmodule
