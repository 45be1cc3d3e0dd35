`include "kmr_defs.vh"

module kmr_engine_decide #(
    parameter ENTRIES  = `KMR_LTT_ENTRIES,
    parameter REQUESTS = `KMR_LTT_REQ_ENTRIES
) (
    input [`KMR_SOCKET_W-1:0] socket_id,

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
    input [`KMR_CLUSTERS-1:0] s_rec_bcast_valid,
    input [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] s_rec_uncorrectable,
    input [`KMR_CLUSTERS*`KMR_SF_ST_W-1:0] s_rec_victim_state,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain,
    input [`KMR_SOCKETS-1:0] s_lost_homes,

    // entry of the record and the other entries of its line
    input s_first,
    input s_stale,
    input [`KMR_CLUSTER_W-1:0] s_cluster,
    input [`KMR_CORE_W-1:0] s_core,
    input [`KMR_CREQ_OP_W-1:0] s_op,
    input [`KMR_LOP_W-1:0] s_lop,
    input s_wbq_hit,
    input [`KMR_CLUSTERS-1:0] s_bcast_done,
    input [ENTRIES-1:0] s_line_match,
    input [ENTRIES-1:0] s_blocking,
    input [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] s_busy_ways,
    input s_evict_free,
    input [ENTRIES-1:0] s_lendable,
    input s_keeper_valid,
    input s_keeper_dirty,
    input s_keeper_owned,
    input [$clog2(ENTRIES)-1:0] s_keeper_index,
    input s_read_behind,
    input [REQUESTS-1:0] s_wait_same,
    input s_waiting,
    input [REQUESTS-1:0] s_older,
    input [`KMR_LTT_SNP_ENTRIES-1:0] s_snoop_running,

    // the CompAck write still owed by the operation ahead, for a request looked up early
    input s_hand,
    input s_hand_write,
    input [`KMR_CLUSTER_W-1:0] s_hand_cluster,
    input [`KMR_CORE_W-1:0] s_hand_core,
    input [`KMR_SF_WAY_W-1:0] s_hand_way,
    input s_hand_escalated,
    input s_hand_owned,

    // snoop filter writes of the build stage
    output [`KMR_CLUSTERS-1:0] m_write_valid,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_write_way,
    output [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] m_write_mask,
    output [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] m_write_value,
    output [`KMR_CLUSTERS-1:0] m_hold_valid,

    // eviction of the victim, and a home snoop that takes another entry's dirty line
    output m_evict_valid,
    output m_evict_owned,
    output [`KMR_CLUSTER_W-1:0] m_evict_cluster,
    output [`KMR_LINE_W-1:0] m_evict_line,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_evict_targets,
    output m_park_evict,
    output m_lend_valid,
    output m_bcast,
    output m_bcast_alone,
    output [`KMR_CLUSTERS-1:0] m_bcast_clusters,
    output [$clog2(ENTRIES)-1:0] m_lend_index,

    // new entry state
    output m_decide,
    output m_successor,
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
    output m_owned,
    output m_fill_err,
    output m_rsp_err,
    output m_holders_any,
    output m_park_room,
    output m_borrow,
    output m_kept_take,
    output m_pass,
    output m_read_chain
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam DATA_W = `KMR_SF_DATA_W;
  localparam TAG_W = `KMR_SF_TAG_W;
  localparam PRESENCE_PAD_W = DATA_W - TAG_W - `KMR_CORES;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam SNOOPS = `KMR_LTT_SNP_ENTRIES;
  localparam SNOOP_W = $clog2(SNOOPS);

  localparam [1:0] KIND_SCRUB = 2'd2;
  localparam [1:0] KIND_WALK = 2'd3;

  localparam [2:0] PHASE_RETRY = 3'd2;
  localparam [2:0] PHASE_CHAINED = 3'd3;
  localparam [2:0] PHASE_WAIT_SNOOP = 3'd4;
  localparam [2:0] PHASE_PARKED = 3'd5;
  localparam [2:0] PHASE_SNOOP_WAIT = 3'd6;
  localparam [2:0] PHASE_ACTIVE = 3'd7;

  localparam [DATA_W-1:0] MASK_ALL = {DATA_W{1'b1}};
  localparam [DATA_W-1:0] MASK_STATE = {2'b11, {(DATA_W - 2) {1'b0}}};

  function [4:0] encode;
    input [HOLDERS-1:0] one_hot;
    integer bit_index;
    begin
      encode = 5'd0;
      for (bit_index = 0; bit_index < HOLDERS; bit_index = bit_index + 1) begin
        if (one_hot[bit_index]) begin
          encode = encode | bit_index[4:0];
        end
      end
    end
  endfunction

  // An early lookup taken before the CompAck ahead arrived may have read the way of the operation
  // ahead without that CompAck's write, so the write is applied here, which gives the same result
  // whether or not the array already has it. When that way is not found, the request goes back to
  // the chain to wait for the operation's end.
  wire [CLUSTERS-1:0] hand_cluster;
  wire [CLUSTERS-1:0] hand_found;
  wire hand_miss;
  wire [CORES-1:0] hand_core_bit;
  reg [CLUSTERS*CORES-1:0] rec_presence;
  reg [CLUSTERS*`KMR_SF_ST_W-1:0] rec_state;
  integer patch_cluster;

  genvar hand;
  generate
    for (hand = 0; hand < CLUSTERS; hand = hand + 1) begin : g_hand
      assign hand_cluster[hand] = s_hand & (s_hand_cluster == hand);
      assign hand_found[hand] = hand_cluster[hand] & s_rec_hit[hand]
          & (s_rec_hit_way[hand*WAY_W+:WAY_W] == s_hand_way);
    end
  endgenerate

  assign hand_miss = s_hand & ~|hand_found;

  genvar hand_core;
  generate
    for (hand_core = 0; hand_core < CORES; hand_core = hand_core + 1) begin : g_hand_core
      assign hand_core_bit[hand_core] = s_hand_core == hand_core;
    end
  endgenerate

  always @* begin
    rec_presence = s_rec_presence;
    rec_state = s_rec_state;
    for (patch_cluster = 0; patch_cluster < CLUSTERS; patch_cluster = patch_cluster + 1) begin
      if (hand_found[patch_cluster] & s_hand_write) begin
        if (s_hand_escalated) begin
          rec_presence[patch_cluster*CORES+:CORES] = {CORES{1'b0}};
          rec_state[patch_cluster*`KMR_SF_ST_W+:`KMR_SF_ST_W] =
              s_hand_owned ? `KMR_SF_ST_O : `KMR_SF_ST_S;
        end
        rec_presence[patch_cluster*CORES+:CORES] = rec_presence[patch_cluster*CORES+:CORES]
            | hand_core_bit;
      end
    end
  end

  // holders, victim and operations of the line
  wire [HOLDERS-1:0] holders;
  wire socket_owned;
  wire [CLUSTERS-1:0] way_busy;
  wire [HOLDERS-1:0] requester_bit;
  wire [HOLDERS-1:0] others;
  wire [HOLDERS-1:0] others_local;
  wire [HOLDERS-1:0] local_target;
  wire [HOLDERS-1:0] remote_target;
  wire [HOLDERS-1:0] any_target;
  wire [CORES-1:0] own_presence;
  wire requester_holds;
  wire single_holder;
  wire [CLUSTERS-1:0] bcast_clusters;
  wire [CLUSTERS-1:0] bcast_new;
  wire [HOLDERS-1:0] bcast_new_targets;
  wire [HOLDERS-1:0] bcast_targets;
  wire [CLUSTERS-1:0] own_cluster;
  wire own_hit;
  wire allocate_ok;
  wire evict_needed;
  wire [WAY_W-1:0] own_way;
  wire [`KMR_SF_ST_W-1:0] own_state;
  wire [`KMR_LINE_W-1:0] victim_line;
  wire [`KMR_SF_ST_W-1:0] victim_state;
  wire [ENTRIES-1:0] ahead;
  wire blocked;
  wire [ENTRIES-1:0] lend;
  wire [$clog2(ENTRIES)-1:0] lend_index;
  wire snoop_on_line;
  wire [SNOOP_W-1:0] snoop_index;

  kmr_engine_line #(
      .ENTRIES (ENTRIES),
      .REQUESTS(REQUESTS)
  ) u_line (
      .s_rec_hit(s_rec_hit),
      .s_rec_hit_way(s_rec_hit_way),
      .s_rec_presence(rec_presence),
      .s_rec_state(rec_state),
      .s_rec_victim_valid(s_rec_victim_valid),
      .s_rec_victim_free(s_rec_victim_free),
      .s_rec_victim_way(s_rec_victim_way),
      .s_rec_victim_line(s_rec_victim_line),
      .s_rec_victim_presence(s_rec_victim_presence),
      .s_rec_bcast_valid(s_rec_bcast_valid),
      .s_rec_uncorrectable(s_rec_uncorrectable),
      .s_rec_victim_state(s_rec_victim_state),
      .s_cluster(s_cluster),
      .s_core(s_core),
      .s_line_match(s_line_match),
      .s_blocking(s_blocking),
      .s_busy_ways(s_busy_ways),
      .s_evict_free(s_evict_free),
      .s_lendable(s_lendable),
      .m_holders(holders),
      .m_socket_owned(socket_owned),
      .m_way_busy(way_busy),
      .m_requester_bit(requester_bit),
      .m_others(others),
      .m_others_local(others_local),
      .m_local_target(local_target),
      .m_remote_target(remote_target),
      .m_any_target(any_target),
      .m_own_presence(own_presence),
      .m_requester_holds(requester_holds),
      .m_single_holder(single_holder),
      .m_bcast_clusters(bcast_clusters),
      .m_bcast_targets(bcast_targets),
      .m_own_cluster(own_cluster),
      .m_own_hit(own_hit),
      .m_allocate_ok(allocate_ok),
      .m_evict_needed(evict_needed),
      .m_own_way(own_way),
      .m_own_state(own_state),
      .m_victim_targets(m_evict_targets),
      .m_victim_line(victim_line),
      .m_victim_state(victim_state),
      .m_ahead(ahead),
      .m_blocked(blocked),
      .m_lend(lend),
      .m_lend_index(lend_index),
      .m_snoop_on_line(snoop_on_line),
      .m_snoop_index(snoop_index)
  );

  // clusters not yet snooped whole by this request
  genvar new_cluster;
  generate
    for (new_cluster = 0; new_cluster < CLUSTERS; new_cluster = new_cluster + 1) begin : g_bcast_new
      assign bcast_new[new_cluster] = bcast_clusters[new_cluster] & ~s_bcast_done[new_cluster];
      assign bcast_new_targets[new_cluster*CORES+:CORES] = {CORES{bcast_new[new_cluster]}};
    end
  endgenerate

  wire remote_home;
  wire lost_home;
  wire park_behind;

  assign remote_home = s_rec_line[`KMR_LINE_HOME] != socket_id;
  assign lost_home   = s_lost_homes[s_rec_line[`KMR_LINE_HOME]];
  assign park_behind = |(s_wait_same & (s_waiting ? s_older : {REQUESTS{1'b1}}));

  // A read of this home's line that finds no holder is filled from the line that the socket keeps,
  // in the state that the kept line's right allows. A dirty kept line came from a core WriteBack
  // and is the socket's only copy.
  wire kept_fill;
  wire kept_unique;
  wire owned;

  assign kept_unique = s_keeper_dirty | s_keeper_owned;
  assign kept_fill = ~|holders & s_keeper_valid & ~remote_home
      & ((s_op == `KMR_OP_READ_SHARED) | (s_op == `KMR_OP_READ_UNIQUE) & kept_unique);
  assign owned = socket_owned | kept_fill & kept_unique;

  // A request chained ahead of a home snoop that has not yet started is served first when the
  // socket can serve it alone. An Evict or WriteBack goes first only when a read was chained after
  // it, so that the snoop waits for it only on the way to that read. A read that needs the home
  // waits for the snoop instead, so that a request never holds a snoop on a grant.
  wire snoop_running;
  wire served_alone;
  wire snoop_yields;

  assign snoop_running = |(s_line_match[REQUESTS+:SNOOPS] & s_snoop_running);
  assign served_alone = (s_op == `KMR_OP_READ_SHARED) & |others
      | (s_op == `KMR_OP_READ_UNIQUE) & socket_owned | kept_fill
      | ((s_op == `KMR_OP_WRITE_BACK) | (s_op == `KMR_OP_EVICT)) & s_read_behind;
  assign snoop_yields = ~s_first & ~snoop_running & served_alone;

  // kind of the record
  wire lookup_record;
  wire is_request;
  wire is_snoop;
  wire is_evict;

  assign lookup_record = s_rec_valid & (s_rec_kind != KIND_SCRUB) & (s_rec_kind != KIND_WALK);
  assign is_request = lookup_record & (s_rec_index < REQUESTS);
  assign is_snoop = lookup_record & (s_rec_index >= REQUESTS) & (s_rec_index < REQUESTS + SNOOPS);
  assign is_evict = lookup_record & (s_rec_index >= REQUESTS + SNOOPS);

  // decision
  reg [2:0] phase;
  reg [CLUSTERS-1:0] hold;
  reg [CLUSTERS*WAY_W-1:0] way;
  reg [HOLDERS-1:0] snoop_targets;
  reg [HOLDERS-1:0] spec;
  reg [`KMR_CSNP_OP_W-1:0] spec_op;
  reg fwd_after;
  reg escalated;
  reg fill_need;
  reg data_need;
  reg [`KMR_CORE_ST_W-1:0] fill_state;
  reg rsp_pend;
  reg rsp_after_wait;
  reg [`KMR_CRSPD_OP_W-1:0] rsp_op;
  reg [`KMR_CORE_ST_W-1:0] rsp_state;
  reg ack_wait;
  reg done_pend;
  reg wb_wait;
  reg evict_pend;
  reg answer_now;
  reg answer_after;
  reg [1:0] answer_state;
  reg answer_hit;
  reg wbsnp_pend;
  reg fill_err;
  reg rsp_err;
  reg successor;
  reg allocate;
  reg evict;
  reg park_evict;
  reg park_room;
  reg lend_valid;
  reg borrow;
  reg pass;
  reg bcast;
  reg own_write;
  reg [DATA_W-1:0] own_mask;
  reg [DATA_W-1:0] own_value;
  reg [CLUSTERS-1:0] write_valid;
  reg [CLUSTERS*WAY_W-1:0] write_way;
  reg [CLUSTERS*DATA_W-1:0] write_mask;
  reg [CLUSTERS*DATA_W-1:0] write_value;

  integer write_cluster;

  always @* begin
    write_cluster = 0;
    phase = PHASE_ACTIVE;
    hold = s_rec_hit;
    way = s_rec_hit_way;
    snoop_targets = {HOLDERS{1'b0}};
    spec = {HOLDERS{1'b0}};
    spec_op = `KMR_OP_SNP_INV;
    fwd_after = 1'b0;
    escalated = 1'b0;
    fill_need = 1'b0;
    data_need = 1'b0;
    fill_state = `KMR_CORE_S;
    rsp_pend = 1'b0;
    rsp_after_wait = 1'b0;
    rsp_op = `KMR_OP_COMP;
    rsp_state = `KMR_CORE_I;
    ack_wait = 1'b0;
    done_pend = 1'b0;
    wb_wait = 1'b0;
    evict_pend = 1'b0;
    answer_now = 1'b0;
    answer_after = 1'b0;
    answer_state = `KMR_LST_I;
    answer_hit = 1'b0;
    wbsnp_pend = 1'b0;
    fill_err = 1'b0;
    rsp_err = 1'b0;
    successor = 1'b0;
    allocate = 1'b0;
    evict = 1'b0;
    park_evict = 1'b0;
    park_room = 1'b0;
    lend_valid = 1'b0;
    borrow = 1'b0;
    pass = 1'b0;
    bcast = 1'b0;
    own_write = 1'b0;
    own_mask = {DATA_W{1'b0}};
    own_value = {DATA_W{1'b0}};
    write_valid = {CLUSTERS{1'b0}};
    write_way = {CLUSTERS * WAY_W{1'b0}};
    write_mask = {CLUSTERS * DATA_W{1'b0}};
    write_value = {CLUSTERS * DATA_W{1'b0}};

    if (is_request) begin
      if (|(requester_bit & s_contain)) begin
        // A contained core's reads fail, and its WriteBacks and Evicts complete with ERR. They
        // neither wait in the chain of their line nor for a home snoop, because they change no
        // snoop filter state.
        hold = {CLUSTERS{1'b0}};
        if ((s_op == `KMR_OP_WRITE_BACK) | (s_op == `KMR_OP_EVICT)) begin
          rsp_pend  = 1'b1;
          rsp_err   = 1'b1;
          done_pend = 1'b1;
        end else begin
          ack_wait  = 1'b1;
          fill_need = 1'b1;
          fill_err  = 1'b1;
        end
      end else if (s_first & s_rec_cam_hit) begin
        phase = PHASE_CHAINED;
        successor = 1'b1;
        hold = {CLUSTERS{1'b0}};
      end else if (hand_miss) begin
        phase = PHASE_CHAINED;
        hold  = {CLUSTERS{1'b0}};
      end else if (s_stale & ~s_first) begin
        // A home snoop that passed the request may have ended during its lookup, after the read
        // of the set and before the snoop's last writes reached it. A first lookup is ordered
        // against the snoop by the CAM instead, and an early lookup goes back to the chain,
        // because the operation ahead of it may not have ended.
        phase = s_hand ? PHASE_CHAINED : PHASE_RETRY;
        hold  = {CLUSTERS{1'b0}};
      end else if (snoop_on_line & ~snoop_yields) begin
        phase = PHASE_WAIT_SNOOP;
        hold  = {CLUSTERS{1'b0}};
      end else if (lost_home & ((s_op == `KMR_OP_READ_SHARED) | (s_op == `KMR_OP_READ_UNIQUE)))
      begin
        // A read of a lost home's line fails even when the socket holds the line. The error fill
        // takes no copy from the requester, so a ReadUnique from S leaves its presence for the
        // link-down walk, and its ways stay held so that no eviction snoops it before its CompAck.
        ack_wait  = 1'b1;
        fill_need = 1'b1;
        fill_err  = 1'b1;
        if (!requester_holds) begin
          hold = {CLUSTERS{1'b0}};
        end
      end else if (|bcast_new & (s_op != `KMR_OP_WRITE_BACK)) begin
        // The request repeats its lookup once the broadcast snoop is answered. A cluster that
        // loses the line's entry before the repeated lookup is snooped whole in another round.
        bcast = 1'b1;
        hold = {CLUSTERS{1'b0}};
        snoop_targets = bcast_new_targets;
      end else begin
        case (s_op)
          `KMR_OP_READ_SHARED: begin
            ack_wait = 1'b1;
            if (|others_local) begin
              spec = local_target;
              spec_op = `KMR_OP_SNP_FWD_SHARED;
              snoop_targets = local_target;
            end else if (|others) begin
              allocate = 1'b1;
              spec = remote_target;
              spec_op = `KMR_OP_SNP_SHARED;
              snoop_targets = remote_target;
              fill_need = 1'b1;
              data_need = 1'b1;
              fill_state = `KMR_CORE_S;
            end else if (kept_fill) begin
              allocate = 1'b1;
              borrow = 1'b1;
              fill_need = 1'b1;
              data_need = 1'b1;
              fill_state = s_keeper_dirty ? `KMR_CORE_M : s_keeper_owned ? `KMR_CORE_E : `KMR_CORE_S;
            end else begin
              allocate  = 1'b1;
              escalated = 1'b1;
              fill_need = 1'b1;
            end
          end
          `KMR_OP_READ_UNIQUE: begin
            ack_wait   = 1'b1;
            fill_state = `KMR_CORE_E;
            if (socket_owned & requester_holds) begin
              snoop_targets = others;
              rsp_after_wait = 1'b1;
              rsp_state = `KMR_CORE_E;
            end else if (socket_owned & |others_local) begin
              spec = local_target;
              spec_op = `KMR_OP_SNP_FWD_UNIQUE;
              snoop_targets = others & ~local_target;
              fwd_after = 1'b1;
            end else if (socket_owned & |others) begin
              allocate = 1'b1;
              spec = remote_target;
              spec_op = `KMR_OP_SNP_UNIQUE;
              snoop_targets = others;
              fill_need = 1'b1;
              data_need = 1'b1;
            end else if (kept_fill) begin
              allocate = 1'b1;
              borrow = 1'b1;
              fill_need = 1'b1;
              data_need = 1'b1;
              fill_state = s_keeper_dirty ? `KMR_CORE_M : `KMR_CORE_E;
            end else begin
              allocate = 1'b1;
              escalated = 1'b1;
              snoop_targets = others;
              fill_need = 1'b1;
            end
          end
          `KMR_OP_WRITE_BACK: begin
            rsp_pend = 1'b1;
            rsp_op   = `KMR_OP_WB_GO;
            wb_wait  = 1'b1;
            pass     = requester_holds & ~remote_home;
          end
          default: begin
            rsp_pend   = 1'b1;
            done_pend  = 1'b1;
            evict_pend = requester_holds & ~|others & remote_home;
            if (requester_holds) begin
              own_write = 1'b1;
              if (own_presence == requester_bit[s_cluster*CORES+:CORES]) begin
                own_mask = MASK_ALL;
              end else begin
                own_mask = {
                  {PRESENCE_PAD_W{1'b0}}, requester_bit[s_cluster*CORES+:CORES], {TAG_W{1'b0}}
                };
              end
            end
          end
        endcase
        if (allocate) begin
          // a request that needs a way of a set parks behind the older requests waiting for it
          park_room = allocate_ok & park_behind;
          if (!allocate_ok | park_behind) begin
            phase = PHASE_PARKED;
            park_evict = s_rec_victim_valid[s_cluster];
            hold = {CLUSTERS{1'b0}};
            snoop_targets = {HOLDERS{1'b0}};
            escalated = 1'b0;
            fill_need = 1'b0;
            ack_wait = 1'b0;
            borrow = 1'b0;
          end else begin
            hold  = hold | own_cluster;
            evict = evict_needed;
            if (!own_hit) begin
              own_write = 1'b1;
              own_mask = MASK_ALL;
              own_value = {
                owned ? `KMR_SF_ST_O : `KMR_SF_ST_S,
                {CORES{1'b0}},
                s_rec_line[`KMR_LINE_W-1:`KMR_LINE_W-`KMR_SF_TAG_W]
              };
            end else if (~escalated & (own_state != (owned ? `KMR_SF_ST_O : `KMR_SF_ST_S))) begin
              // An entry kept with no presence may hold the state of an older grant, and the
              // socket-level state of a local read must not fall to S while the socket owns the line.
              own_write = 1'b1;
              own_mask  = MASK_STATE;
              own_value = {owned ? `KMR_SF_ST_O : `KMR_SF_ST_S, {(DATA_W - 2) {1'b0}}};
            end
          end
        end
      end
    end

    if (is_snoop) begin
      if (blocked) begin
        phase = PHASE_SNOOP_WAIT;
        hold  = {CLUSTERS{1'b0}};
      end else if (s_stale) begin
        phase = PHASE_RETRY;
        hold  = {CLUSTERS{1'b0}};
      end else if (|lend | s_keeper_dirty) begin
        lend_valid = 1'b1;
      end else if (s_wbq_hit) begin
        wbsnp_pend = 1'b1;
      end else if (~|holders) begin
        answer_now = 1'b1;
      end else if (s_lop == `KMR_LOP_SNP_SHARED) begin
        answer_hit   = 1'b1;
        answer_state = `KMR_LST_S;
        if (!socket_owned) begin
          answer_now = 1'b1;
        end else if (single_holder) begin
          spec = any_target;
          spec_op = `KMR_OP_SNP_SHARED;
          snoop_targets = any_target;
          answer_after = 1'b1;
        end else begin
          answer_now = 1'b1;
          for (write_cluster = 0; write_cluster < CLUSTERS; write_cluster = write_cluster + 1) begin
            if (|holders[write_cluster*CORES+:CORES]) begin
              write_valid[write_cluster] = 1'b1;
              write_way[write_cluster*WAY_W+:WAY_W] = s_rec_hit_way[write_cluster*WAY_W+:WAY_W];
              write_mask[write_cluster*DATA_W+:DATA_W] = MASK_STATE;
              write_value[write_cluster*DATA_W+:DATA_W] = {`KMR_SF_ST_S, {(DATA_W - 2) {1'b0}}};
            end
          end
        end
      end else begin
        answer_hit = 1'b1;
        snoop_targets = holders;
        answer_after = 1'b1;
      end
      if (~s_stale & ~blocked & ~|lend & ~s_keeper_dirty & ~s_wbq_hit & |bcast_clusters) begin
        bcast = 1'b1;
        snoop_targets = snoop_targets | bcast_targets;
        answer_after = 1'b1;
        answer_now = 1'b0;
      end
      hold = (blocked | s_stale) ? {CLUSTERS{1'b0}} : s_rec_hit & ~way_busy;
    end

    // An eviction repeats its lookup after its back-invalidation to find the holders left. A
    // cluster whose set shows a broadcast or lost way may still hold the line, so the socket then
    // keeps it listed at the home and sends no Evict.
    if (is_evict) begin
      hold = {CLUSTERS{1'b0}};
      evict_pend = ~|holders & remote_home & ~|bcast_clusters;
    end

    if (!(is_request | is_snoop)) begin
      hold = {CLUSTERS{1'b0}};
    end

    // the requester's own cluster
    for (write_cluster = 0; write_cluster < CLUSTERS; write_cluster = write_cluster + 1) begin
      if (own_cluster[write_cluster] & is_request) begin
        if (allocate & allocate_ok) begin
          way[write_cluster*WAY_W+:WAY_W] = own_way;
        end
        if (own_write) begin
          write_valid[write_cluster] = 1'b1;
          write_way[write_cluster*WAY_W+:WAY_W] = own_way;
          write_mask[write_cluster*DATA_W+:DATA_W] = own_mask;
          write_value[write_cluster*DATA_W+:DATA_W] = own_value;
        end
      end
    end
  end

  assign m_evict_valid = is_request & evict;
  assign m_evict_cluster = s_cluster;
  assign m_evict_line = victim_line;
  assign m_park_evict = park_evict;
  assign m_lend_valid = is_snoop & lend_valid;
  assign m_bcast = bcast;
  assign m_bcast_clusters = bcast_new;
  assign m_bcast_alone = ~|s_rec_hit & remote_home;
  assign m_lend_index = |lend ? lend_index : s_keeper_index;

  wire [4:0] spec_index;

  assign spec_index = encode(spec);

  assign m_write_valid = write_valid;
  assign m_write_way = write_way;
  assign m_write_mask = write_mask;
  assign m_write_value = write_value;
  assign m_hold_valid = hold;

  assign m_decide = is_request | is_snoop | is_evict;
  assign m_successor = is_request & successor;
  assign m_phase = phase;
  assign m_waitsnp_index = snoop_index;
  assign m_ahead = ahead;
  assign m_hold = hold;
  assign m_way = way;
  assign m_presence = holders;
  // the ways that an early lookup finds busy belong to the operation ahead, which ends first
  assign m_busy = way_busy & {CLUSTERS{~s_hand}};
  assign m_snoop = snoop_targets;
  assign m_spec_cluster = spec_index[4:3];
  assign m_spec_core = spec_index[2:0];
  assign m_spec_op = spec_op;
  assign m_fwd_after = fwd_after;
  assign m_escalated = escalated;
  assign m_fill_need = fill_need;
  assign m_data_need = data_need;
  assign m_fill_state = fill_state;
  assign m_rsp_pend = rsp_pend;
  assign m_rsp_after_wait = rsp_after_wait;
  assign m_rsp_op = rsp_op;
  assign m_rsp_state = rsp_state;
  assign m_ack_wait = ack_wait;
  assign m_done_pend = done_pend;
  assign m_wb_wait = wb_wait;
  assign m_present = requester_holds;
  assign m_evict_pend = evict_pend;
  assign m_answer_now = answer_now;
  assign m_answer_after = answer_after;
  assign m_answer_state = answer_state;
  assign m_answer_hit = answer_hit;
  assign m_wbsnp_pend = wbsnp_pend;
  assign m_owned = owned;
  assign m_fill_err = fill_err;
  assign m_rsp_err = rsp_err;
  assign m_holders_any = |holders;
  assign m_park_room = is_request & park_room;
  assign m_evict_owned = victim_state == `KMR_SF_ST_O;
  assign m_borrow = is_request & borrow;
  assign m_kept_take = is_request & borrow & s_keeper_dirty;
  assign m_pass = is_request & pass;
  assign m_read_chain = is_request & (phase == PHASE_CHAINED) & s_first
      & ((s_op == `KMR_OP_READ_SHARED) | (s_op == `KMR_OP_READ_UNIQUE));

  wire unused_decide;
  assign unused_decide = ^s_rec_line[`KMR_LINE_W-`KMR_SF_TAG_W-1:0];

endmodule
