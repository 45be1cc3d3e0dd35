`include "kmr_defs.vh"

module kmr_engine_upstream (
    input clk,
    input rst,
    input s_init_done,

    // RSP up, one per cycle
    input [`KMR_CLUSTERS-1:0] s_cl_rsp_valid,
    output [`KMR_CLUSTERS-1:0] s_cl_rsp_ready,
    input [`KMR_CLUSTERS*`KMR_CRSPU_W-1:0] s_cl_rsp_msg,
    output m_rsp_valid,
    input m_rsp_ready,
    output [`KMR_CLUSTER_W-1:0] m_rsp_cluster,
    output [`KMR_CRSPU_W-1:0] m_rsp_msg,

    // DAT up, with the entry of a writeback beat from its request id
    input [`KMR_CLUSTERS-1:0] s_cl_dat_valid,
    output [`KMR_CLUSTERS-1:0] s_cl_dat_ready,
    input [`KMR_CLUSTERS*`KMR_CDATU_W-1:0] s_cl_dat_msg,
    output [`KMR_CLUSTER_W-1:0] m_map_cluster,
    output [`KMR_REQID_W-1:0] m_map_reqid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_map_index,
    input [`KMR_LTT_ENTRIES-1:0] s_beat_drop,
    input s_forge_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_forge_index,
    input s_forge_beat,

    // grant beats of the remote side
    input s_grant_valid,
    output s_grant_ready,
    input [`KMR_ENTRY_W-1:0] s_grant_index,
    input s_grant_beat,
    input [`KMR_BEAT_W-1:0] s_grant_data,
    input s_grant_poison,
    output m_grant_taken,

    // line buffer writes, grant beats on the upper port, and the cluster beats written
    output [1:0] m_write_valid,
    input s_write_ready,
    output [2*$clog2(`KMR_LTT_ENTRIES)-1:0] m_write_entry,
    output [1:0] m_write_beat,
    output [2*`KMR_BEAT_W-1:0] m_write_data,
    output [1:0] m_write_poison,
    output m_beat_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_beat_index,
    output m_beat_number,

    // cluster beats taken, for the poison log
    output m_dat_taken,
    output m_dat_poison,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_dat_entry,
    output [`KMR_CLUSTER_W-1:0] m_dat_cluster
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam ENTRIES = `KMR_LTT_ENTRIES;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUEST_W = $clog2(`KMR_LTT_REQ_ENTRIES);
  localparam BEAT_W = `KMR_BEAT_W;

  // skids per port, so that the readies toward the ports are registers
  wire [CLUSTERS-1:0] rsp_offer_valid;
  wire [CLUSTERS-1:0] rsp_offer_taken;
  wire [CLUSTERS*`KMR_CRSPU_W-1:0] rsp_offer_msg;
  wire [CLUSTERS-1:0] rsp_skid_ready;
  wire [CLUSTERS-1:0] dat_offer_valid;
  wire [CLUSTERS-1:0] dat_offer_taken;
  wire [CLUSTERS*`KMR_CDATU_W-1:0] dat_offer_msg;
  wire [CLUSTERS-1:0] dat_skid_ready;

  genvar port;
  generate
    for (port = 0; port < CLUSTERS; port = port + 1) begin : g_skid
      kmr_skid #(
          .WIDTH(`KMR_CRSPU_W)
      ) u_rsp_skid (
          .clk(clk),
          .rst(rst),
          .s_valid(s_cl_rsp_valid[port] & s_init_done),
          .s_ready(rsp_skid_ready[port]),
          .s_data(s_cl_rsp_msg[port*`KMR_CRSPU_W+:`KMR_CRSPU_W]),
          .m_valid(rsp_offer_valid[port]),
          .m_ready(rsp_offer_taken[port]),
          .m_data(rsp_offer_msg[port*`KMR_CRSPU_W+:`KMR_CRSPU_W])
      );

      kmr_skid #(
          .WIDTH(`KMR_CDATU_W)
      ) u_dat_skid (
          .clk(clk),
          .rst(rst),
          .s_valid(s_cl_dat_valid[port] & s_init_done),
          .s_ready(dat_skid_ready[port]),
          .s_data(s_cl_dat_msg[port*`KMR_CDATU_W+:`KMR_CDATU_W]),
          .m_valid(dat_offer_valid[port]),
          .m_ready(dat_offer_taken[port]),
          .m_data(dat_offer_msg[port*`KMR_CDATU_W+:`KMR_CDATU_W])
      );
    end
  endgenerate

  assign s_cl_rsp_ready = rsp_skid_ready & {CLUSTERS{s_init_done}};
  assign s_cl_dat_ready = dat_skid_ready & {CLUSTERS{s_init_done}};

  // RSP up
  wire rsp_any;
  wire [CLUSTERS-1:0] rsp_grant;
  wire [`KMR_CLUSTER_W-1:0] rsp_cluster;

  kmr_rr_arb #(
      .N(CLUSTERS)
  ) u_rsp_arb (
      .clk(clk),
      .rst(rst),
      .s_request(rsp_offer_valid),
      .s_accept(rsp_any & m_rsp_ready),
      .m_valid(rsp_any),
      .m_grant(rsp_grant),
      .m_index(rsp_cluster)
  );

  assign rsp_offer_taken = rsp_grant & {CLUSTERS{rsp_any & m_rsp_ready}};
  assign m_rsp_valid = rsp_any;
  assign m_rsp_cluster = rsp_cluster;
  assign m_rsp_msg = rsp_offer_msg[rsp_cluster*`KMR_CRSPU_W+:`KMR_CRSPU_W];

  // DAT up and grant beats into the line buffers; beats made up for contained cores go first, and
  // beats that a contained core still sends are taken and dropped
  wire dat_any;
  wire [CLUSTERS-1:0] dat_grant;
  wire [`KMR_CLUSTER_W-1:0] dat_cluster;
  wire [`KMR_CDATU_W-1:0] dat_msg;
  wire [INDEX_W-1:0] dat_entry;
  wire dat_taken;
  wire grant_taken;
  wire dat_drop;
  wire [ENTRIES-1:0] beat_dropped;
  wire beat_write;
  wire [INDEX_W-1:0] beat_entry;
  wire beat_number;

  kmr_rr_arb #(
      .N(CLUSTERS)
  ) u_dat_arb (
      .clk(clk),
      .rst(rst),
      .s_request(dat_offer_valid),
      .s_accept(dat_taken),
      .m_valid(dat_any),
      .m_grant(dat_grant),
      .m_index(dat_cluster)
  );

  assign dat_msg   = dat_offer_msg[dat_cluster*`KMR_CDATU_W+:`KMR_CDATU_W];
  assign dat_entry = dat_msg[`KMR_CDATU_WB] ? s_map_index : dat_msg[258+:INDEX_W];
  genvar beat_slot;
  generate
    for (beat_slot = 0; beat_slot < ENTRIES; beat_slot = beat_slot + 1) begin : g_dat_drop
      assign beat_dropped[beat_slot] = s_beat_drop[beat_slot] & (dat_entry == beat_slot);
    end
  endgenerate

  assign dat_drop = |beat_dropped;
  assign dat_taken = dat_any & (dat_drop | ~s_forge_valid & s_write_ready);
  assign dat_offer_taken = dat_grant & {CLUSTERS{dat_taken}};
  assign beat_write = s_forge_valid | dat_any & ~dat_drop;
  assign beat_entry = s_forge_valid ? s_forge_index : dat_entry;
  assign beat_number = s_forge_valid ? s_forge_beat : dat_msg[`KMR_CDATU_BEAT];
  assign grant_taken = s_grant_valid & s_write_ready;
  assign s_grant_ready = s_write_ready;

  assign m_map_cluster = dat_cluster;
  assign m_map_reqid = dat_msg[258+:`KMR_REQID_W];
  assign m_grant_taken = grant_taken;

  // line buffer writes
  assign m_write_valid = {grant_taken, beat_write & s_write_ready};
  assign m_write_entry = {{(INDEX_W - REQUEST_W) {1'b0}}, s_grant_index[REQUEST_W-1:0], beat_entry};
  assign m_write_beat = {s_grant_beat, beat_number};
  assign m_write_data = {s_grant_data, dat_msg[`KMR_CDATU_DATA] & {BEAT_W{~s_forge_valid}}};
  assign m_write_poison = {s_grant_poison, dat_msg[`KMR_CDATU_POISON] | s_forge_valid};
  assign m_beat_valid = beat_write & s_write_ready;
  assign m_beat_index = beat_entry;
  assign m_beat_number = beat_number;
  assign m_dat_taken = dat_taken;
  assign m_dat_poison = dat_msg[`KMR_CDATU_POISON];
  assign m_dat_entry = dat_entry;
  assign m_dat_cluster = dat_cluster;

  wire unused_upstream;
  assign unused_upstream = ^{dat_msg[`KMR_CDATU_WB-1:258+INDEX_W], s_grant_index};

endmodule
