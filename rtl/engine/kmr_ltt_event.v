`include "kmr_defs.vh"

module kmr_ltt_event #(
    parameter ENTRIES  = `KMR_LTT_ENTRIES,
    parameter EVENT_W  = 1,
    parameter COMMON_W = 1
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,

    // request ids of new requests
    input s_new_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_new_index,
    input [`KMR_CLUSTER_W-1:0] s_new_cluster,
    input [`KMR_REQID_W-1:0] s_new_reqid,
    input [`KMR_CLUSTER_W-1:0] s_map_cluster,
    input [`KMR_REQID_W-1:0] s_map_reqid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_map_index,

    // RSP up, one message per cycle, and the fields of every entry
    input s_rsp_valid,
    output s_rsp_ready,
    input [`KMR_CLUSTER_W-1:0] s_rsp_cluster,
    input [`KMR_CRSPU_W-1:0] s_rsp_msg,
    output m_rsp_error,
    input [ENTRIES*EVENT_W-1:0] s_event_fields,
    input [ENTRIES*COMMON_W-1:0] s_common,

    // event for the entry
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_index,
    output m_answer,
    output m_compack,
    output m_wbhdr,

    // snoop filter write of the event
    output m_upd_valid,
    input s_upd_space,
    output [`KMR_CLUSTER_W-1:0] m_upd_cluster,
    output [`KMR_SF_SET_W-1:0] m_upd_set,
    output [`KMR_SF_WAY_W-1:0] m_upd_way,
    output [`KMR_SF_DATA_W-1:0] m_upd_mask,
    output [`KMR_SF_DATA_W-1:0] m_upd_value
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam FIRST_EVICT = `KMR_LTT_REQ_ENTRIES + `KMR_LTT_SNP_ENTRIES;
  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam DATA_W = `KMR_SF_DATA_W;
  localparam TAG_W = `KMR_SF_TAG_W;
  localparam PRESENCE_PAD_W = DATA_W - TAG_W - `KMR_CORES;
  localparam LINE_W = `KMR_LINE_W;
  localparam IDS = 1 << `KMR_REQID_W;
  localparam C_CLUSTER = LINE_W;
  localparam C_CORE = C_CLUSTER + `KMR_CLUSTER_W;

  localparam [DATA_W-1:0] MASK_ALL = {DATA_W{1'b1}};
  localparam [DATA_W-1:0] MASK_STATE = {2'b11, {(DATA_W - 2) {1'b0}}};

  // request id map of each port
  reg [INDEX_W-1:0] map_reg[0:CLUSTERS*IDS-1];

  always @(posedge clk) begin
    if (s_new_valid) begin
      map_reg[{s_new_cluster, s_new_reqid}] <= s_new_index;
    end
  end

  assign m_map_index = map_reg[{s_map_cluster, s_map_reqid}];

  // entry of an RSP up message
  wire [INDEX_W-1:0] rsp_index;
  wire [ENTRIES-1:0] rsp_hot;
  wire [EVENT_W-1:0] event_selected;
  wire [COMMON_W-1:0] event_common;
  wire event_valid;
  wire event_escalated;
  wire event_grant_err;
  wire [1:0] event_grant_state;
  wire event_fill_err;
  wire event_present;
  wire event_bcast;
  wire [`KMR_LOP_W-1:0] event_lop;
  wire [CLUSTERS*WAY_W-1:0] event_way;
  wire [HOLDERS-1:0] event_presence;
  wire [CLUSTERS-1:0] event_busy;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_hot
      assign rsp_hot[entry] = rsp_index == entry;
    end
  endgenerate

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (EVENT_W)
  ) u_event_select (
      .s_one_hot(rsp_hot),
      .s_vector (s_event_fields),
      .m_value  (event_selected)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W)
  ) u_event_common (
      .s_one_hot(rsp_hot),
      .s_vector (s_common),
      .m_value  (event_common)
  );

  assign {event_way, event_presence, event_busy, event_lop, event_valid, event_escalated,
      event_grant_err, event_grant_state, event_fill_err, event_present, event_bcast} =
      event_selected;

  // RSP up decode
  wire [`KMR_CRSPU_OP_W-1:0] rsp_op_in;
  wire rsp_is_answer;
  wire rsp_bad;
  wire rsp_take;

  assign rsp_op_in = s_rsp_msg[`KMR_CRSPU_OP];
  assign rsp_is_answer = rsp_op_in <= `KMR_OP_SNP_RESP_FWDED;
  assign rsp_index = rsp_is_answer ? s_rsp_msg[INDEX_W-1:0]
      : map_reg[{s_rsp_cluster, s_rsp_msg[`KMR_REQID_W-1:0]}];
  assign rsp_bad = rsp_is_answer & (s_rsp_msg[8:7] != slice_id) | (rsp_op_in > `KMR_OP_WB_DATA)
      | ~event_valid;
  assign s_rsp_ready = s_upd_space;
  assign rsp_take = s_rsp_valid & s_rsp_ready & ~rsp_bad;
  // Only a broadcast snoop, or a core that has sent Evict, may answer from I. Any other answer from
  // I is taken as given and reported.
  assign m_rsp_error = s_rsp_valid & s_rsp_ready
      & (rsp_bad | rsp_is_answer & ~s_rsp_msg[`KMR_CRSPU_HIT] & ~event_bcast
      & ~s_rsp_msg[`KMR_CRSPU_EVICTING]);

  wire answer_event;
  wire compack_event;
  wire wbhdr_event;
  wire [`KMR_CLUSTER_W-1:0] answer_cluster;
  wire [`KMR_CORE_W-1:0] answer_core;
  wire [`KMR_CORE_ST_W-1:0] answer_new_state;

  assign answer_event = rsp_take & rsp_is_answer;
  assign compack_event = rsp_take & (rsp_op_in == `KMR_OP_COMP_ACK);
  assign wbhdr_event = rsp_take & (rsp_op_in == `KMR_OP_WB_DATA);
  assign answer_cluster = s_rsp_cluster;
  assign answer_core = s_rsp_msg[`KMR_CRSPU_CORE];
  assign answer_new_state = s_rsp_msg[`KMR_CRSPU_STATE];

  // snoop filter write of the event
  wire [LINE_W-1:0] event_line;
  wire [`KMR_CLUSTER_W-1:0] event_cluster;
  wire [`KMR_CORE_W-1:0] event_core;
  wire event_request;
  wire event_evict;
  wire [CORES-1:0] answer_presence;
  wire [CORES-1:0] answer_left;
  wire [CORES-1:0] answer_bit;
  wire [CORES-1:0] requester_bit;
  wire [CLUSTERS-1:0] cluster_hot;

  assign event_line = event_common[0+:LINE_W];
  assign event_cluster = event_common[C_CLUSTER+:`KMR_CLUSTER_W];
  assign event_core = event_common[C_CORE+:`KMR_CORE_W];
  assign event_request = rsp_index < REQUESTS;
  assign event_evict = rsp_index >= FIRST_EVICT;
  genvar core;
  genvar cluster;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      assign answer_bit[core] = answer_core == core;
      assign requester_bit[core] = event_core == core;
    end
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin : g_cluster
      assign cluster_hot[cluster] = answer_cluster == cluster;
    end
  endgenerate
  assign answer_presence = event_presence[answer_cluster*CORES+:CORES];
  assign answer_left = answer_presence & ~answer_bit;

  // One broadcast snoop lowers the count of a cluster once, however many of its cores hold the
  // line, so every entry keeps a flag per cluster until its broadcast round ends.
  reg [ENTRIES*CLUSTERS-1:0] found_reg;
  wire [ENTRIES*CLUSTERS-1:0] found_set;
  wire [ENTRIES*CLUSTERS-1:0] found_live;
  wire [CLUSTERS-1:0] event_found;
  wire count_lower;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_found
      assign found_live[entry*CLUSTERS+:CLUSTERS] =
          found_reg[entry*CLUSTERS+:CLUSTERS] & {CLUSTERS{s_event_fields[entry*EVENT_W]}};
      assign found_set[entry*CLUSTERS+:CLUSTERS] =
          {CLUSTERS{count_lower & rsp_hot[entry]}} & cluster_hot;
    end
  endgenerate

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (CLUSTERS)
  ) u_found_select (
      .s_one_hot(rsp_hot),
      .s_vector (found_reg),
      .m_value  (event_found)
  );

  assign count_lower = answer_event & ~event_evict & event_bcast & s_rsp_msg[`KMR_CRSPU_HIT]
      & ~|answer_presence & ~|(event_found & cluster_hot);

  always @(posedge clk) begin
    if (rst) begin
      found_reg <= {ENTRIES * CLUSTERS{1'b0}};
    end else begin
      found_reg <= found_live | found_set;
    end
  end

  reg upd_valid;
  reg [`KMR_CLUSTER_W-1:0] upd_cluster;
  reg [WAY_W-1:0] upd_way;
  reg [DATA_W-1:0] upd_mask;
  reg [DATA_W-1:0] upd_value;

  always @* begin
    upd_valid = 1'b0;
    upd_cluster = answer_cluster;
    upd_way = event_way[answer_cluster*WAY_W+:WAY_W];
    upd_mask = {{PRESENCE_PAD_W{1'b0}}, answer_bit, {TAG_W{1'b0}}};
    upd_value = {DATA_W{1'b0}};
    // the victim's way already belongs to the new line, so eviction answers write nothing
    if (answer_event & ~event_evict) begin
      if (answer_new_state == `KMR_CORE_I) begin
        upd_valid = |(answer_presence & answer_bit);
        if (~|answer_left & ~event_busy[answer_cluster]
            & ~(event_request & (answer_cluster == event_cluster))) begin
          upd_mask = MASK_ALL;
        end
      end else if (~event_request & (event_lop == `KMR_LOP_SNP_SHARED)) begin
        upd_valid = 1'b1;
        upd_mask  = MASK_STATE;
        upd_value = {`KMR_SF_ST_S, {(DATA_W - 2) {1'b0}}};
      end
      // the first core without an entry to answer a broadcast snoop with the line lowers the count
      if (count_lower) begin
        upd_valid = 1'b1;
        upd_mask  = {DATA_W{1'b0}};
        upd_value = {`KMR_SF_ST_BCAST, {(DATA_W - 2) {1'b0}}};
      end
    end
    if (compack_event) begin
      upd_cluster = event_cluster;
      upd_way = event_way[event_cluster*WAY_W+:WAY_W];
      if (event_escalated) begin
        // A failed request frees only a way that no core of the cluster holds. A requester that
        // held the line keeps it after an error completion, so its way is left as it was.
        upd_valid = ~event_grant_err | ~|event_presence[event_cluster*CORES+:CORES];
        upd_mask  = MASK_ALL;
        if (!event_grant_err) begin
          upd_value = {
            event_grant_state == `KMR_LST_O ? `KMR_SF_ST_O : `KMR_SF_ST_S,
            requester_bit,
            event_line[LINE_W-1:LINE_W-`KMR_SF_TAG_W]
          };
        end
      end else begin
        upd_valid = ~event_fill_err;
        upd_mask  = {{PRESENCE_PAD_W{1'b0}}, requester_bit, {TAG_W{1'b0}}};
        upd_value = {{PRESENCE_PAD_W{1'b0}}, requester_bit, {TAG_W{1'b0}}};
      end
    end
    if (wbhdr_event) begin
      upd_cluster = event_cluster;
      upd_way = event_way[event_cluster*WAY_W+:WAY_W];
      upd_valid = ~s_rsp_msg[`KMR_CRSPU_CANCEL];
      if (event_presence[event_cluster*CORES+:CORES] == requester_bit) begin
        upd_mask = MASK_ALL;
      end else begin
        upd_mask = {{PRESENCE_PAD_W{1'b0}}, requester_bit, {TAG_W{1'b0}}};
      end
      // the data of a line that no valid way covers lowers the count of the broadcast way
      if (!event_present) begin
        upd_mask  = {DATA_W{1'b0}};
        upd_value = {`KMR_SF_ST_BCAST, {(DATA_W - 2) {1'b0}}};
      end
    end
  end

  assign m_upd_valid = upd_valid;
  assign m_upd_cluster = upd_cluster;
  assign m_upd_set = `KMR_SF_SET_OF(event_line);
  assign m_upd_way = upd_way;
  assign m_upd_mask = upd_mask;
  assign m_upd_value = upd_value;


  assign m_index = rsp_index;
  assign m_answer = answer_event;
  assign m_compack = compack_event;
  assign m_wbhdr = wbhdr_event;

  wire unused_event;
  assign unused_event = ^{s_rsp_msg[`KMR_CRSPU_DIRTY], s_rsp_msg[`KMR_CRSPU_ID], event_line[1:0], event_common[COMMON_W-1:C_CORE+`KMR_CORE_W]};

endmodule
