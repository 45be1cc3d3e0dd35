`include "kmr_defs.vh"

module kmr_engine_line #(
    parameter ENTRIES  = `KMR_LTT_ENTRIES,
    parameter REQUESTS = `KMR_LTT_REQ_ENTRIES
) (
    // lookup record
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

    // entry of the record and the other entries of its line
    input [`KMR_CLUSTER_W-1:0] s_cluster,
    input [`KMR_CORE_W-1:0] s_core,
    input [ENTRIES-1:0] s_line_match,
    input [ENTRIES-1:0] s_blocking,
    input [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] s_busy_ways,
    input s_evict_free,
    input [ENTRIES-1:0] s_lendable,

    // holders of the line in the socket
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_holders,
    output m_socket_owned,
    output [`KMR_CLUSTERS-1:0] m_way_busy,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_requester_bit,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_others,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_others_local,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_local_target,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_remote_target,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_any_target,
    output [`KMR_CORES-1:0] m_own_presence,
    output m_requester_holds,
    output m_single_holder,
    output [`KMR_CLUSTERS-1:0] m_bcast_clusters,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_bcast_targets,

    // the requester's cluster and its victim
    output [`KMR_CLUSTERS-1:0] m_own_cluster,
    output m_own_hit,
    output m_allocate_ok,
    output m_evict_needed,
    output [`KMR_SF_WAY_W-1:0] m_own_way,
    output [`KMR_SF_ST_W-1:0] m_own_state,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_victim_targets,
    output [`KMR_LINE_W-1:0] m_victim_line,
    output [`KMR_SF_ST_W-1:0] m_victim_state,

    // operations already on the line
    output [ENTRIES-1:0] m_ahead,
    output m_blocked,
    output [ENTRIES-1:0] m_lend,
    output [$clog2(ENTRIES)-1:0] m_lend_index,
    output m_snoop_on_line,
    output [$clog2(`KMR_LTT_SNP_ENTRIES)-1:0] m_snoop_index
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam WAYS = `KMR_SF_WAYS;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam SNOOPS = `KMR_LTT_SNP_ENTRIES;
  localparam SNOOP_W = $clog2(SNOOPS);

  function [HOLDERS-1:0] lowest;
    input [HOLDERS-1:0] vector;
    integer shift;
    reg [HOLDERS-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < HOLDERS; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest = vector & ~below;
    end
  endfunction

  function [WAYS-1:0] way_decode;
    input [WAY_W-1:0] way_index;
    integer position;
    begin
      way_decode = {WAYS{1'b0}};
      for (position = 0; position < WAYS; position = position + 1) begin
        way_decode[position] = way_index == position[WAY_W-1:0];
      end
    end
  endfunction

  // holders of the line in the socket
  reg [HOLDERS-1:0] holders;
  reg [CLUSTERS-1:0] owned;
  reg [CLUSTERS-1:0] way_busy;
  integer cluster;

  always @* begin
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin
      holders[cluster*CORES+:CORES] = s_rec_presence[cluster*CORES+:CORES]
          & {CORES{s_rec_hit[cluster]}};
      owned[cluster] = s_rec_hit[cluster] & |s_rec_presence[cluster*CORES+:CORES]
          & (s_rec_state[cluster*2+:2] == `KMR_SF_ST_O);
      way_busy[cluster] =
          |(s_busy_ways[cluster*WAYS+:WAYS] & way_decode(s_rec_hit_way[cluster*WAY_W+:WAY_W]));
    end
  end

  wire [HOLDERS-1:0] requester_bit;
  wire [HOLDERS-1:0] others;
  wire [HOLDERS-1:0] cluster_mask;
  wire [HOLDERS-1:0] others_local;
  wire own_hit;

  genvar holder;
  generate
    for (holder = 0; holder < HOLDERS; holder = holder + 1) begin : g_holder
      localparam integer CLUSTER = holder / CORES;

      assign requester_bit[holder] = {s_cluster, s_core} == holder;
      assign cluster_mask[holder]  = s_cluster == CLUSTER[`KMR_CLUSTER_W-1:0];
    end
  endgenerate
  assign others = holders & ~requester_bit;
  assign others_local = others & cluster_mask;
  assign own_hit = s_rec_hit[s_cluster];

  assign m_holders = holders;
  assign m_socket_owned = |owned;
  assign m_way_busy = way_busy;
  assign m_requester_bit = requester_bit;
  assign m_others = others;
  assign m_others_local = others_local;
  assign m_local_target = lowest(others_local);
  assign m_remote_target = lowest(others);
  assign m_any_target = lowest(holders);
  assign m_own_presence = holders[s_cluster*CORES+:CORES];
  assign m_requester_holds = |(holders & requester_bit);
  assign m_single_holder = ~|(holders & (holders - 1'b1));
  assign m_own_hit = own_hit;
  assign m_evict_needed = ~own_hit & s_rec_victim_valid[s_cluster] & ~s_rec_victim_free[s_cluster];
  assign m_allocate_ok = own_hit | s_rec_victim_valid[s_cluster]
      & (s_rec_victim_free[s_cluster] | s_evict_free);
  assign m_own_way = own_hit ? s_rec_hit_way[s_cluster*WAY_W+:WAY_W]
      : s_rec_victim_way[s_cluster*WAY_W+:WAY_W];

  // Clusters that may hold the line without an entry are snooped whole (broadcast snoop). A way
  // that this lookup found uncorrectable joins the broadcast way when the set is rewritten.
  genvar bcast_cluster;
  generate
    for (
        bcast_cluster = 0; bcast_cluster < CLUSTERS; bcast_cluster = bcast_cluster + 1
    ) begin : g_bcast
      assign m_bcast_clusters[bcast_cluster] = (s_rec_bcast_valid[bcast_cluster]
          | |s_rec_uncorrectable[bcast_cluster*WAYS+:WAYS]) & ~s_rec_hit[bcast_cluster];
      assign m_bcast_targets[bcast_cluster*CORES+:CORES] = {CORES{m_bcast_clusters[bcast_cluster]}};
    end
  endgenerate

  // victim of the requester's cluster
  wire [CLUSTERS-1:0] own_cluster;
  reg [CORES-1:0] victim_presence;
  reg [`KMR_LINE_W-1:0] victim_line;
  reg [`KMR_SF_ST_W-1:0] own_state;
  reg [`KMR_SF_ST_W-1:0] victim_state;

  genvar own;
  generate
    for (own = 0; own < CLUSTERS; own = own + 1) begin : g_own
      assign own_cluster[own] = s_cluster == own;
    end
  endgenerate

  always @* begin : b_victim
    integer index;

    victim_presence = {CORES{1'b0}};
    victim_line = {`KMR_LINE_W{1'b0}};
    own_state = {`KMR_SF_ST_W{1'b0}};
    victim_state = {`KMR_SF_ST_W{1'b0}};
    for (index = 0; index < CLUSTERS; index = index + 1) begin
      victim_state = victim_state
          | s_rec_victim_state[index*`KMR_SF_ST_W+:`KMR_SF_ST_W] & {`KMR_SF_ST_W{own_cluster[index]}};
      victim_presence = victim_presence
          | s_rec_victim_presence[index*CORES+:CORES] & {CORES{own_cluster[index]}};
      victim_line = victim_line
          | s_rec_victim_line[index*`KMR_LINE_W+:`KMR_LINE_W] & {`KMR_LINE_W{own_cluster[index]}};
      own_state = own_state
          | s_rec_state[index*`KMR_SF_ST_W+:`KMR_SF_ST_W] & {`KMR_SF_ST_W{own_cluster[index]}};
    end
  end

  assign m_own_cluster = own_cluster;
  assign m_own_state = own_state;
  assign m_victim_line = victim_line;
  assign m_victim_state = victim_state;

  genvar target_cluster;
  generate
    for (
        target_cluster = 0; target_cluster < CLUSTERS; target_cluster = target_cluster + 1
    ) begin : g_targets
      assign m_victim_targets[target_cluster*CORES+:CORES] = victim_presence
          & {CORES{own_cluster[target_cluster]}};
    end
  endgenerate

  // operations already on the line
  wire [SNOOPS-1:0] snoop_on_line;
  wire [ENTRIES-1:0] ahead;
  wire [ENTRIES-1:0] lend;
  wire blocked;

  assign snoop_on_line = s_line_match[REQUESTS+:SNOOPS];
  assign ahead = s_line_match & ~({{(ENTRIES - SNOOPS) {1'b0}}, {SNOOPS{1'b1}}} << REQUESTS);
  assign lend = ahead & s_lendable;

  assign m_ahead = ahead;
  assign blocked = |(ahead & s_blocking);
  assign m_blocked = blocked;
  assign m_lend = lend;
  assign m_snoop_on_line = |snoop_on_line;

  reg [SNOOP_W-1:0] snoop_index;
  integer snoop;

  always @* begin
    snoop_index = {SNOOP_W{1'b0}};
    for (snoop = SNOOPS - 1; snoop >= 0; snoop = snoop - 1) begin
      if (snoop_on_line[snoop]) begin
        snoop_index = snoop[SNOOP_W-1:0];
      end
    end
  end

  assign m_snoop_index = snoop_index;

  reg [$clog2(ENTRIES)-1:0] lend_index;
  integer lender;

  always @* begin
    lend_index = {$clog2(ENTRIES) {1'b0}};
    for (lender = 0; lender < ENTRIES; lender = lender + 1) begin
      if (lend[lender]) begin
        lend_index = lend_index | lender[$clog2(ENTRIES)-1:0];
      end
    end
  end

  assign m_lend_index = lend_index;

endmodule
