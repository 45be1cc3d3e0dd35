`include "kmr_defs.vh"

module kmr_ltt_end #(
    parameter ENTRIES  = `KMR_LTT_ENTRIES,
    parameter COMMON_W = 1
) (
    input clk,
    input rst,

    // entries
    input [ENTRIES-1:0] s_end_ready,
    input [ENTRIES*3-1:0] s_phase,
    input [ENTRIES-1:0] s_successor,
    input [ENTRIES-1:0] s_renew,
    input [ENTRIES-1:0] s_keep,
    input [ENTRIES-1:0] s_handable,
    input [ENTRIES-1:0] s_escalated,
    input [ENTRIES*2-1:0] s_grant_state,
    input [ENTRIES*COMMON_W-1:0] s_common,
    input [ENTRIES*`KMR_SF_SET_W-1:0] s_set,
    input [ENTRIES*`KMR_CLUSTERS-1:0] s_hold,
    input [ENTRIES*`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] s_way,

    // event write of the cycle
    input s_upd_valid,
    input [$clog2(ENTRIES)-1:0] s_upd_index,

    // CompAcks taken
    input s_acked_valid,
    input [$clog2(ENTRIES)-1:0] s_acked_index,

    // the operation that ends
    output m_end_valid,
    output [ENTRIES-1:0] m_end_grant,
    output [$clog2(ENTRIES)-1:0] m_end_index,
    output [`KMR_LINE_W-1:0] m_end_line,
    output m_snoop_end,
    output m_set_free,
    output m_evict_end,
    output m_end_parked,
    output m_end_successor,
    output m_end_renew,
    output m_end_keep,

    // early wake: the cam read of a successor, and the CompAck write that goes with its answer
    output m_peek_valid,
    output [$clog2(ENTRIES)-1:0] m_peek_index,
    output [ENTRIES-1:0] m_peek_taken,
    output [$clog2(ENTRIES)-1:0] m_hand_pred,
    output m_hand_acked,
    output [`KMR_CLUSTER_W+`KMR_CORE_W+`KMR_SF_WAY_W+1:0] m_hand_fields,

    // busy ways of the queried set, and their copy for the decision stage
    input s_busy_query_valid,
    input [`KMR_SF_SET_W-1:0] s_busy_query_set,
    output [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] m_busy_ways,
    output [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] m_busy_decide
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam SNOOPS = `KMR_LTT_SNP_ENTRIES;
  localparam FIRST_EVICT = REQUESTS + SNOOPS;
  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam WAYS = `KMR_SF_WAYS;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam REQUEST_W = $clog2(REQUESTS);
  localparam HAND_W = `KMR_CLUSTER_W + `KMR_CORE_W + WAY_W + 2;
  localparam LINE_W = `KMR_LINE_W;
  localparam C_CLUSTER = LINE_W;
  localparam C_CORE = C_CLUSTER + `KMR_CLUSTER_W;

  localparam [2:0] PHASE_PARKED = 3'd5;

  // End of operations, one per cycle through the cam. An operation ends only once its own snoop
  // filter writes have left the event queue, so that they hold the lookup of a woken successor at
  // issue. A write of the entry in this cycle gates the arbiter's result rather than its requests,
  // because the event write arrives late in the cycle. The selected fields are used only with
  // end_any.
  wire end_any;
  wire end_found;
  wire [ENTRIES-1:0] end_grant;
  wire [INDEX_W-1:0] end_index;
  wire [COMMON_W-1:0] end_common;
  wire [CLUSTERS-1:0] end_hold;

  assign end_any = end_found & ~(s_upd_valid & (s_upd_index == end_index));

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_end_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_end_ready),
      .s_accept(end_any),
      .m_valid(end_found),
      .m_grant(end_grant),
      .m_index(end_index)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W)
  ) u_end_select (
      .s_one_hot(end_grant),
      .s_vector (s_common),
      .m_value  (end_common)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (CLUSTERS)
  ) u_end_hold (
      .s_one_hot(end_grant),
      .s_vector (s_hold),
      .m_value  (end_hold)
  );

  // whether the ending operation parked, has a request behind it, and keeps its line or brought
  // dirty data
  wire [ENTRIES*4-1:0] end_flags_vector;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_end_flags
      assign end_flags_vector[entry*4+:4] = {
        s_phase[entry*3+:3] == PHASE_PARKED, s_successor[entry], s_renew[entry], s_keep[entry]
      };
    end
  endgenerate

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (4)
  ) u_end_flags (
      .s_one_hot(end_grant),
      .s_vector (end_flags_vector),
      .m_value  ({m_end_parked, m_end_successor, m_end_renew, m_end_keep})
  );

  assign m_end_valid = end_any;
  assign m_end_grant = end_grant;
  assign m_end_index = end_index;
  assign m_end_line  = end_common[0+:LINE_W];
  assign m_snoop_end = end_any & (end_index >= REQUESTS) & (end_index < REQUESTS + SNOOPS);
  assign m_set_free  = end_any & |end_hold;
  assign m_evict_end = end_any & (end_index >= FIRST_EVICT);

  // A read that owes only its CompAck asks the cam for its successor, one read per cycle. The
  // write that the CompAck will make is registered beside the cam's answer.
  wire peek_any;
  wire [REQUESTS-1:0] peek_grant;
  wire [REQUEST_W-1:0] peek_index;
  wire [REQUESTS*HAND_W-1:0] peek_vector;
  wire [HAND_W-1:0] peek_fields;
  reg [INDEX_W-1:0] hand_pred_reg;
  reg hand_acked_reg;
  reg [HAND_W-1:0] hand_fields_reg;

  generate
    for (entry = 0; entry < REQUESTS; entry = entry + 1) begin : g_peek
      wire [`KMR_CLUSTER_W-1:0] own_cluster;

      assign own_cluster = s_common[entry*COMMON_W+C_CLUSTER+:`KMR_CLUSTER_W];
      assign peek_vector[entry*HAND_W+:HAND_W] = {
        s_grant_state[entry*2+:2] == `KMR_LST_O,
        s_escalated[entry],
        s_way[entry*CLUSTERS*WAY_W+own_cluster*WAY_W+:WAY_W],
        s_common[entry*COMMON_W+C_CORE+:`KMR_CORE_W],
        own_cluster
      };
    end
  endgenerate

  kmr_rr_arb #(
      .N(REQUESTS)
  ) u_peek_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_handable[REQUESTS-1:0]),
      .s_accept(peek_any),
      .m_valid(peek_any),
      .m_grant(peek_grant),
      .m_index(peek_index)
  );

  kmr_ltt_select #(
      .ENTRIES(REQUESTS),
      .WIDTH  (HAND_W)
  ) u_peek_select (
      .s_one_hot(peek_grant),
      .s_vector (peek_vector),
      .m_value  (peek_fields)
  );

  // The CompAck of the peeked read can be taken in the cycle of the cam read, before the successor
  // knows the read's index, so it travels with that index.
  always @(posedge clk) begin
    hand_pred_reg   <= {{(INDEX_W - REQUEST_W) {1'b0}}, peek_index};
    hand_acked_reg  <= s_acked_valid & (s_acked_index == m_peek_index);
    hand_fields_reg <= peek_fields;
  end

  assign m_peek_valid  = peek_any;
  assign m_peek_index  = {{(INDEX_W - REQUEST_W) {1'b0}}, peek_index};
  assign m_peek_taken  = {{(ENTRIES - REQUESTS) {1'b0}}, peek_grant & {REQUESTS{peek_any}}};
  assign m_hand_pred   = hand_pred_reg;
  assign m_hand_acked  = hand_acked_reg;
  assign m_hand_fields = hand_fields_reg;

  // busy ways
  wire [CLUSTERS*WAYS-1:0] busy_ways;
  reg  [CLUSTERS*WAYS-1:0] busy_ways_reg;
  reg  [CLUSTERS*WAYS-1:0] busy_decide_reg;

  kmr_ltt_busy #(
      .ENTRIES(ENTRIES)
  ) u_busy (
      .s_query_set(s_busy_query_set),
      .s_set(s_set),
      .s_hold(s_hold),
      .s_way(s_way),
      .m_busy_ways(busy_ways)
  );

  always @(posedge clk) begin
    if (rst) begin
      busy_ways_reg   <= {CLUSTERS * WAYS{1'b0}};
      busy_decide_reg <= {CLUSTERS * WAYS{1'b0}};
    end else begin
      busy_ways_reg   <= s_busy_query_valid ? busy_ways : {CLUSTERS * WAYS{1'b0}};
      busy_decide_reg <= busy_ways_reg;
    end
  end

  assign m_busy_ways   = busy_ways_reg;
  assign m_busy_decide = busy_decide_reg;

  wire unused_common;
  assign unused_common = ^{end_common[COMMON_W-1:C_CLUSTER], s_handable[ENTRIES-1:REQUESTS],
      s_escalated[ENTRIES-1:REQUESTS], s_grant_state[ENTRIES*2-1:REQUESTS*2]};

endmodule
