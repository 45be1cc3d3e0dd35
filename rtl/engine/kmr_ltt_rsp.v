`include "kmr_defs.vh"

module kmr_ltt_rsp #(
    parameter ENTRIES  = `KMR_LTT_ENTRIES,
    parameter COMMON_W = 1
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain,

    // new requests and the entry of a DAT up or grant beat
    input s_new_valid,
    input [$clog2(ENTRIES)-1:0] s_new_index,
    input [`KMR_CLUSTER_W-1:0] s_new_cluster,
    input [`KMR_REQID_W-1:0] s_new_reqid,
    input [`KMR_CLUSTER_W-1:0] s_map_cluster,
    input [`KMR_REQID_W-1:0] s_map_reqid,
    output [$clog2(ENTRIES)-1:0] m_map_index,

    // RSP up of the cores, and messages made up for contained cores
    input s_rsp_valid,
    output s_rsp_ready,
    input [`KMR_CLUSTER_W-1:0] s_rsp_cluster,
    input [`KMR_CRSPU_W-1:0] s_rsp_msg,
    output m_rsp_error,
    input s_forge_valid,
    output s_forge_ready,
    input [`KMR_CLUSTER_W-1:0] s_forge_cluster,
    input [`KMR_CRSPU_W-1:0] s_forge_msg,

    // entries
    input [ENTRIES-1:0] s_valid,
    input [ENTRIES*`KMR_SF_SET_W-1:0] s_set,
    input [ENTRIES*`KMR_CLUSTER_W-1:0] s_cluster,
    input [ENTRIES*`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] s_way,
    input [ENTRIES*`KMR_CLUSTERS*`KMR_CORES-1:0] s_presence,
    input [ENTRIES*`KMR_CLUSTERS-1:0] s_busy,
    input [ENTRIES*`KMR_LOP_W-1:0] s_lop,
    input [ENTRIES-1:0] s_escalated,
    input [ENTRIES-1:0] s_grant_err,
    input [ENTRIES*2-1:0] s_grant_state,
    input [ENTRIES-1:0] s_fill_err,
    input [ENTRIES-1:0] s_present,
    input [ENTRIES-1:0] s_bcast,
    input [ENTRIES*COMMON_W-1:0] s_common,
    input [ENTRIES-1:0] s_free_pend,

    // event of the message for its entry
    output [$clog2(ENTRIES)-1:0] m_index,
    output m_answer,
    output m_compack,
    output m_wbhdr,
    output [`KMR_CLUSTER_W-1:0] m_event_cluster,
    output [`KMR_CRSPU_W-1:0] m_event_msg,
    output [ENTRIES-1:0] m_free_sent,

    // snoop filter writes of events and of ways freed by walk entries
    output m_upd_valid,
    input s_upd_space,
    output [$clog2(ENTRIES)-1:0] m_upd_owner,
    output [`KMR_CLUSTER_W-1:0] m_upd_cluster,
    output [`KMR_SF_SET_W-1:0] m_upd_set,
    output [`KMR_SF_WAY_W-1:0] m_upd_way,
    output [`KMR_SF_DATA_W-1:0] m_upd_mask,
    output [`KMR_SF_DATA_W-1:0] m_upd_value
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam SET_W = `KMR_SF_SET_W;
  localparam EVENT_W = CLUSTERS * WAY_W + HOLDERS + CLUSTERS + `KMR_LOP_W + 8;
  localparam FREE_W = `KMR_CLUSTER_W + SET_W + WAY_W;

  wire [ENTRIES*EVENT_W-1:0] event_fields;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_event
      assign event_fields[entry*EVENT_W+:EVENT_W] = {
        s_way[entry*CLUSTERS*WAY_W+:CLUSTERS*WAY_W],
        s_presence[entry*HOLDERS+:HOLDERS],
        s_busy[entry*CLUSTERS+:CLUSTERS],
        s_lop[entry*`KMR_LOP_W+:`KMR_LOP_W],
        s_valid[entry],
        s_escalated[entry],
        s_grant_err[entry],
        s_grant_state[entry*2+:2],
        s_fill_err[entry],
        s_present[entry],
        s_bcast[entry]
      };
    end
  endgenerate

  // RSP up into the event path: a made-up message first, and messages of contained cores dropped
  wire rsp_drop;
  wire [HOLDERS-1:0] rsp_contained;
  wire event_rsp_valid;
  wire event_rsp_ready;
  wire [`KMR_CLUSTER_W-1:0] event_rsp_cluster;
  wire [`KMR_CRSPU_W-1:0] event_rsp_msg;

  generate
    for (entry = 0; entry < HOLDERS; entry = entry + 1) begin : g_rsp_drop
      assign rsp_contained[entry] = s_contain[entry]
          & ({s_rsp_cluster, s_rsp_msg[`KMR_CRSPU_CORE]} == entry);
    end
  endgenerate

  assign rsp_drop = |rsp_contained;
  assign event_rsp_valid = s_forge_valid | s_rsp_valid & ~rsp_drop;
  assign event_rsp_cluster = s_forge_valid ? s_forge_cluster : s_rsp_cluster;
  assign event_rsp_msg = s_forge_valid ? s_forge_msg : s_rsp_msg;
  assign s_rsp_ready = ~s_forge_valid & (rsp_drop | event_rsp_ready);
  assign s_forge_ready = event_rsp_ready;
  assign m_event_cluster = event_rsp_cluster;
  assign m_event_msg = event_rsp_msg;

  wire event_upd_valid;
  wire [`KMR_CLUSTER_W-1:0] event_upd_cluster;
  wire [SET_W-1:0] event_upd_set;
  wire [WAY_W-1:0] event_upd_way;
  wire [`KMR_SF_DATA_W-1:0] event_upd_mask;
  wire [`KMR_SF_DATA_W-1:0] event_upd_value;

  kmr_ltt_event #(
      .ENTRIES (ENTRIES),
      .EVENT_W (EVENT_W),
      .COMMON_W(COMMON_W)
  ) u_event (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .s_new_valid(s_new_valid),
      .s_new_index(s_new_index),
      .s_new_cluster(s_new_cluster),
      .s_new_reqid(s_new_reqid),
      .s_map_cluster(s_map_cluster),
      .s_map_reqid(s_map_reqid),
      .m_map_index(m_map_index),
      .s_rsp_valid(event_rsp_valid),
      .s_rsp_ready(event_rsp_ready),
      .s_rsp_cluster(event_rsp_cluster),
      .s_rsp_msg(event_rsp_msg),
      .m_rsp_error(m_rsp_error),
      .s_event_fields(event_fields),
      .s_common(s_common),
      .m_index(m_index),
      .m_answer(m_answer),
      .m_compack(m_compack),
      .m_wbhdr(m_wbhdr),
      .m_upd_valid(event_upd_valid),
      .s_upd_space(s_upd_space),
      .m_upd_cluster(event_upd_cluster),
      .m_upd_set(event_upd_set),
      .m_upd_way(event_upd_way),
      .m_upd_mask(event_upd_mask),
      .m_upd_value(event_upd_value)
  );

  // the way freed by a walk entry is written when no event writes in the cycle
  wire free_any;
  wire [ENTRIES-1:0] free_grant;
  wire [INDEX_W-1:0] free_index;
  wire free_sent;
  wire [FREE_W-1:0] free_fields;
  wire [ENTRIES*FREE_W-1:0] free_vector_fields;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_free_fields
      assign free_vector_fields[entry*FREE_W+:FREE_W] = {
        s_cluster[entry*`KMR_CLUSTER_W+:`KMR_CLUSTER_W],
        s_set[entry*SET_W+:SET_W],
        s_way[entry*CLUSTERS*WAY_W+:WAY_W]
      };
    end
  endgenerate

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_free_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_free_pend),
      .s_accept(free_sent),
      .m_valid(free_any),
      .m_grant(free_grant),
      .m_index(free_index)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (FREE_W)
  ) u_free_select (
      .s_one_hot(free_grant),
      .s_vector (free_vector_fields),
      .m_value  (free_fields)
  );

  assign free_sent = free_any & ~event_upd_valid & s_upd_space;
  assign m_free_sent = free_grant & {ENTRIES{free_sent}};
  assign m_upd_valid = event_upd_valid | free_any;
  assign m_upd_owner = event_upd_valid ? m_index : free_index;
  assign m_upd_cluster = event_upd_valid ? event_upd_cluster : free_fields[SET_W+WAY_W+:`KMR_CLUSTER_W];
  assign m_upd_set = event_upd_valid ? event_upd_set : free_fields[WAY_W+:SET_W];
  assign m_upd_way = event_upd_valid ? event_upd_way : free_fields[0+:WAY_W];
  assign m_upd_mask = event_upd_valid ? event_upd_mask : {`KMR_SF_DATA_W{1'b1}};
  assign m_upd_value = event_upd_valid ? event_upd_value : {`KMR_SF_DATA_W{1'b0}};

endmodule
