`include "kmr_defs.vh"

module kmr_top_events #(
    parameter INFO_W   = 29,
    parameter EVENTS_W = 6
) (
    input clk,
    input rst,

    // slices, slice s at [s*W +: W], and cluster c of slice s at [(4s+c)*W +: W], with the
    // number of entries or protocol errors found in the cycle
    input [`KMR_SLICES*`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] s_sf_ce,
    input [`KMR_SLICES*`KMR_CLUSTERS*`KMR_SF_ERR_W-1:0] s_sf_ue,
    input [`KMR_SLICES*`KMR_CLUSTERS*`KMR_SF_SET_W-1:0] s_sf_set,
    input [`KMR_SLICES*`KMR_DIR_ERR_W-1:0] s_dir_ce,
    input [`KMR_SLICES*`KMR_DIR_ERR_W-1:0] s_dir_ue,
    input [`KMR_SLICES*`KMR_LINE_W-1:0] s_dir_ce_line,
    input [`KMR_SLICES*`KMR_LINE_W-1:0] s_dir_ue_line,
    input [`KMR_SLICES*`KMR_SLICE_ERR_W-1:0] s_slice_protocol,
    input [`KMR_SLICES-1:0] s_timeout,
    input [`KMR_SLICES*2-1:0] s_timeout_level,
    input [`KMR_SLICES*`KMR_CLUSTER_W-1:0] s_timeout_cluster,
    input [`KMR_SLICES*`KMR_CORE_W-1:0] s_timeout_core,
    input [`KMR_SLICES*`KMR_LINK_W-1:0] s_timeout_link,
    input [`KMR_SLICES*`KMR_LINE_W-1:0] s_timeout_line,
    input [`KMR_SLICES-1:0] s_poison_lost,
    input [`KMR_SLICES*`KMR_LINE_W-1:0] s_poison_lost_line,

    // poisoned DAT up beats, and poisoned beats from a link (two at most per slice), with their
    // cluster or link and line
    input [`KMR_SLICES-1:0] s_slice_poison_cluster,
    input [`KMR_SLICES*`KMR_CLUSTER_W-1:0] s_slice_poison_cluster_id,
    input [`KMR_SLICES*`KMR_LINE_W-1:0] s_slice_poison_cluster_line,
    input [`KMR_SLICES*2-1:0] s_slice_poison_link,
    input [`KMR_SLICES*`KMR_LINK_W-1:0] s_slice_poison_link_id,
    input [`KMR_SLICES*`KMR_LINE_W-1:0] s_slice_poison_link_line,

    // cluster ports
    input [`KMR_CLUSTERS*`KMR_PORT_ERR_W-1:0] s_port_protocol,

    // links
    input [`KMR_LINKS-1:0] s_link_crc,
    input [`KMR_LINKS-1:0] s_link_replay,
    input [`KMR_LINKS-1:0] s_link_retrain,
    input [`KMR_LINKS-1:0] s_link_down,
    input [`KMR_LINKS-1:0] s_link_contain,

    // contained cores, held by the RAS unit, core k of cluster c at bit 8c+k
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain_core_mask,

    // memory adapter, events of the cycle per class
    input [EVENTS_W-1:0] s_mem_count,
    input [`KMR_LINE_W-1:0] s_mem_line,
    input [INFO_W-1:0] s_mem_info,
    input [EVENTS_W-1:0] s_poison_count,
    input [`KMR_LINE_W-1:0] s_poison_line,
    input [INFO_W-1:0] s_poison_info,

    // to the RAS unit, class n at [n*W +: W]
    output [`KMR_ERR_CLASSES*EVENTS_W-1:0] m_evt_count,
    output [`KMR_ERR_CLASSES*`KMR_LINE_W-1:0] m_evt_line,
    output [`KMR_ERR_CLASSES*INFO_W-1:0] m_evt_info
);

  localparam SLICES = `KMR_SLICES;
  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam LINKS = `KMR_LINKS;
  localparam LINE_W = `KMR_LINE_W;
  localparam SET_W = `KMR_SF_SET_W;
  localparam SF_SOURCES = SLICES * CLUSTERS;
  localparam PROTOCOL_SOURCES = CLUSTERS + SLICES;
  localparam REPLAY_SOURCES = 2 * LINKS;
  localparam CORES = CLUSTERS * `KMR_CORES;
  localparam CONTAIN_SOURCES = LINKS + CORES;
  localparam POISON_SOURCES = 1 + 3 * SLICES;

  // Slices count their poisoned link beats, and the memory adapter its poisoned beats, at most two
  // in a cycle, so the poison class takes a two-bit count from every source. Protocol sources take
  // the wider of the port and slice counts.
  localparam COUNT_PAIR_W = 2;
  localparam SF_ERR_W = `KMR_SF_ERR_W;
  localparam DIR_ERR_W = `KMR_DIR_ERR_W;
  localparam SLICE_ERR_W = `KMR_SLICE_ERR_W;
  localparam PROTOCOL_W = `KMR_PORT_ERR_W > SLICE_ERR_W ? `KMR_PORT_ERR_W : SLICE_ERR_W;

  // LOG_INFO fields
  localparam INFO_SLICE = 0;
  localparam INFO_CLUSTER = 2;
  localparam INFO_CORE = 4;
  localparam INFO_LINK = 7;
  localparam INFO_SET = 14;
  localparam INFO_SET_W = 12;
  localparam INFO_DETAIL = 26;
  localparam [1:0] DETAIL_DROP = 2'd0;
  localparam [1:0] DETAIL_REPLAY = 2'd1;
  localparam [1:0] DETAIL_LINK = 2'd1;
  localparam [1:0] DETAIL_CORE = 2'd0;
  localparam [1:0] DETAIL_CLUSTER_POISON = 2'd1;
  localparam [1:0] DETAIL_LINK_POISON = 2'd2;
  localparam [1:0] DETAIL_LOST = 2'd3;

  // cores as they are contained, one event each
  reg  [CORES-1:0] contain_core_seen_reg;
  wire [CORES-1:0] core_contained;

  always @(posedge clk) begin
    if (rst) begin
      contain_core_seen_reg <= {CORES{1'b0}};
    end else begin
      contain_core_seen_reg <= s_contain_core_mask;
    end
  end

  assign core_contained = s_contain_core_mask & ~contain_core_seen_reg;

  // directory set of each reported line
  wire [SLICES*`KMR_DIR_SET_W-1:0] dir_ce_sets;
  wire [SLICES*`KMR_DIR_SET_W-1:0] dir_ue_sets;

  genvar slice_index;
  generate
    for (slice_index = 0; slice_index < SLICES; slice_index = slice_index + 1) begin : g_dir_set
      wire [LINE_W-1:0] ce_line;
      wire [LINE_W-1:0] ue_line;
      wire unused_line;

      assign ce_line = s_dir_ce_line[slice_index*LINE_W+:LINE_W];
      assign ue_line = s_dir_ue_line[slice_index*LINE_W+:LINE_W];
      assign dir_ce_sets[slice_index*`KMR_DIR_SET_W+:`KMR_DIR_SET_W] = `KMR_DIR_SET_OF(ce_line);
      assign dir_ue_sets[slice_index*`KMR_DIR_SET_W+:`KMR_DIR_SET_W] = `KMR_DIR_SET_OF(ue_line);
      assign unused_line = ^{ce_line[LINE_W-1:3*`KMR_DIR_SET_W+2], ce_line[1:0],
                             ue_line[LINE_W-1:3*`KMR_DIR_SET_W+2], ue_line[1:0]};
    end
  endgenerate

  // information words of every source
  reg [SF_SOURCES*INFO_W-1:0] sf_info;
  reg [SLICES*INFO_W-1:0] dir_ce_info;
  reg [SLICES*INFO_W-1:0] dir_ue_info;
  reg [PROTOCOL_SOURCES*INFO_W-1:0] protocol_info;
  reg [REPLAY_SOURCES*INFO_W-1:0] replay_info;
  reg [LINKS*INFO_W-1:0] link_info;
  reg [CONTAIN_SOURCES*INFO_W-1:0] contain_info;
  reg [SLICES*INFO_W-1:0] timeout_info;
  reg [POISON_SOURCES*INFO_W-1:0] poison_info;
  reg [POISON_SOURCES*LINE_W-1:0] poison_line;
  reg [REPLAY_SOURCES-1:0] replay_valid;
  reg [PROTOCOL_SOURCES*PROTOCOL_W-1:0] protocol_count;
  reg [POISON_SOURCES*COUNT_PAIR_W-1:0] poison_count;
  wire unused_poison_count;

  assign unused_poison_count = ^s_poison_count[EVENTS_W-1:COUNT_PAIR_W];

  always @* begin : b_info
    integer slice;
    integer cluster;
    integer link;
    integer source;

    sf_info = {SF_SOURCES * INFO_W{1'b0}};
    dir_ce_info = {SLICES * INFO_W{1'b0}};
    dir_ue_info = {SLICES * INFO_W{1'b0}};
    protocol_info = {PROTOCOL_SOURCES * INFO_W{1'b0}};
    replay_info = {REPLAY_SOURCES * INFO_W{1'b0}};
    link_info = {LINKS * INFO_W{1'b0}};
    contain_info = {CONTAIN_SOURCES * INFO_W{1'b0}};
    timeout_info = {SLICES * INFO_W{1'b0}};
    poison_info = {POISON_SOURCES * INFO_W{1'b0}};
    poison_line = {POISON_SOURCES * LINE_W{1'b0}};
    replay_valid = {REPLAY_SOURCES{1'b0}};
    protocol_count = {PROTOCOL_SOURCES * PROTOCOL_W{1'b0}};
    poison_count = {POISON_SOURCES * COUNT_PAIR_W{1'b0}};

    // snoop filter, source 4s+c
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin
        source = slice * CLUSTERS + cluster;
        sf_info[source*INFO_W+INFO_SLICE+:2] = slice[1:0];
        sf_info[source*INFO_W+INFO_CLUSTER+:2] = cluster[1:0];
        sf_info[source*INFO_W+INFO_SET+:INFO_SET_W] = {
          {(INFO_SET_W - SET_W) {1'b0}}, s_sf_set[source*SET_W+:SET_W]
        };
      end
    end

    // directory, source s
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      dir_ce_info[slice*INFO_W+INFO_SLICE+:2] = slice[1:0];
      dir_ce_info[slice*INFO_W+INFO_SET+:INFO_SET_W] = {
        {(INFO_SET_W - `KMR_DIR_SET_W) {1'b0}}, dir_ce_sets[slice*`KMR_DIR_SET_W+:`KMR_DIR_SET_W]
      };
      dir_ue_info[slice*INFO_W+INFO_SLICE+:2] = slice[1:0];
      dir_ue_info[slice*INFO_W+INFO_SET+:INFO_SET_W] = {
        {(INFO_SET_W - `KMR_DIR_SET_W) {1'b0}}, dir_ue_sets[slice*`KMR_DIR_SET_W+:`KMR_DIR_SET_W]
      };
    end

    // protocol, ports 0 to 3 then slices 0 to 3
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin
      protocol_info[cluster*INFO_W+INFO_CLUSTER+:2] = cluster[1:0];
      protocol_count[cluster*PROTOCOL_W+:`KMR_PORT_ERR_W] =
          s_port_protocol[cluster*`KMR_PORT_ERR_W+:`KMR_PORT_ERR_W];
    end
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      protocol_info[(CLUSTERS+slice)*INFO_W+INFO_SLICE+:2] = slice[1:0];
      protocol_count[(CLUSTERS+slice)*PROTOCOL_W+:SLICE_ERR_W] =
          s_slice_protocol[slice*SLICE_ERR_W+:SLICE_ERR_W];
    end

    // links, a drop at 2k and a replay at 2k+1
    for (link = 0; link < LINKS; link = link + 1) begin
      replay_valid[2*link] = s_link_crc[link];
      replay_valid[2*link+1] = s_link_replay[link];
      replay_info[2*link*INFO_W+INFO_LINK+:2] = link[1:0];
      replay_info[2*link*INFO_W+INFO_DETAIL+:2] = DETAIL_DROP;
      replay_info[(2*link+1)*INFO_W+INFO_LINK+:2] = link[1:0];
      replay_info[(2*link+1)*INFO_W+INFO_DETAIL+:2] = DETAIL_REPLAY;
      link_info[link*INFO_W+INFO_LINK+:2] = link[1:0];
      contain_info[link*INFO_W+INFO_LINK+:2] = link[1:0];
      contain_info[link*INFO_W+INFO_DETAIL+:2] = DETAIL_LINK;
    end

    // contained cores after the links, source 3+8c+k
    for (source = 0; source < CORES; source = source + 1) begin
      contain_info[(LINKS+source)*INFO_W+INFO_CLUSTER+:2] = source[4:3];
      contain_info[(LINKS+source)*INFO_W+INFO_CORE+:3] = source[2:0];
      contain_info[(LINKS+source)*INFO_W+INFO_DETAIL+:2] = DETAIL_CORE;
    end

    // timeouts with their level and the core or link waited for
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      timeout_info[slice*INFO_W+INFO_SLICE+:2] = slice[1:0];
      timeout_info[slice*INFO_W+INFO_CLUSTER+:2] = s_timeout_cluster[slice*2+:2];
      timeout_info[slice*INFO_W+INFO_CORE+:3] = s_timeout_core[slice*3+:3];
      timeout_info[slice*INFO_W+INFO_LINK+:2] = s_timeout_link[slice*2+:2];
      timeout_info[slice*INFO_W+INFO_DETAIL+:2] = s_timeout_level[slice*2+:2];
    end

    // poison: memory, DAT up beats taken by slices 0 to 3, link beats taken by slices 0 to 3, and
    // lost data in slices 0 to 3
    poison_info[0+:INFO_W] = s_poison_info;
    poison_line[0+:LINE_W] = s_poison_line;
    poison_count[0+:COUNT_PAIR_W] = s_poison_count[COUNT_PAIR_W-1:0];
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      source = 1 + slice;
      poison_count[source*COUNT_PAIR_W] = s_slice_poison_cluster[slice];
      poison_info[source*INFO_W+INFO_CLUSTER+:2] = s_slice_poison_cluster_id[slice*2+:2];
      poison_info[source*INFO_W+INFO_DETAIL+:2] = DETAIL_CLUSTER_POISON;
      poison_line[source*LINE_W+:LINE_W] = s_slice_poison_cluster_line[slice*LINE_W+:LINE_W];
      source = 1 + SLICES + slice;
      poison_count[source*COUNT_PAIR_W+:COUNT_PAIR_W] = s_slice_poison_link[slice*2+:2];
      poison_info[source*INFO_W+INFO_LINK+:2] = s_slice_poison_link_id[slice*2+:2];
      poison_info[source*INFO_W+INFO_DETAIL+:2] = DETAIL_LINK_POISON;
      poison_line[source*LINE_W+:LINE_W] = s_slice_poison_link_line[slice*LINE_W+:LINE_W];
    end
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      source = 1 + 2 * SLICES + slice;
      poison_count[source*COUNT_PAIR_W] = s_poison_lost[slice];
      poison_info[source*INFO_W+INFO_SLICE+:2] = slice[1:0];
      poison_info[source*INFO_W+INFO_DETAIL+:2] = DETAIL_LOST;
      poison_line[source*LINE_W+:LINE_W] = s_poison_lost_line[slice*LINE_W+:LINE_W];
    end
  end

  // one merge per class with more than one source
  kmr_top_ras_merge #(
      .SOURCES (SF_SOURCES),
      .SOURCE_W(SF_ERR_W),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (0),
      .GROUP   (4)
  ) u_sf_ce (
      .clk(clk),
      .rst(rst),
      .s_count(s_sf_ce),
      .s_line({SF_SOURCES * LINE_W{1'b0}}),
      .s_info(sf_info),
      .m_count(m_evt_count[`KMR_ERR_SF_CE*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_SF_CE*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_SF_CE*INFO_W+:INFO_W])
  );

  kmr_top_ras_merge #(
      .SOURCES (SF_SOURCES),
      .SOURCE_W(SF_ERR_W),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (0),
      .GROUP   (4)
  ) u_sf_ue (
      .clk(clk),
      .rst(rst),
      .s_count(s_sf_ue),
      .s_line({SF_SOURCES * LINE_W{1'b0}}),
      .s_info(sf_info),
      .m_count(m_evt_count[`KMR_ERR_SF_UE*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_SF_UE*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_SF_UE*INFO_W+:INFO_W])
  );

  kmr_top_ras_merge #(
      .SOURCES (SLICES),
      .SOURCE_W(DIR_ERR_W),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (1)
  ) u_dir_ce (
      .clk(clk),
      .rst(rst),
      .s_count(s_dir_ce),
      .s_line(s_dir_ce_line),
      .s_info(dir_ce_info),
      .m_count(m_evt_count[`KMR_ERR_DIR_CE*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_DIR_CE*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_DIR_CE*INFO_W+:INFO_W])
  );

  kmr_top_ras_merge #(
      .SOURCES (SLICES),
      .SOURCE_W(DIR_ERR_W),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (1)
  ) u_dir_ue (
      .clk(clk),
      .rst(rst),
      .s_count(s_dir_ue),
      .s_line(s_dir_ue_line),
      .s_info(dir_ue_info),
      .m_count(m_evt_count[`KMR_ERR_DIR_UE*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_DIR_UE*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_DIR_UE*INFO_W+:INFO_W])
  );

  kmr_top_ras_merge #(
      .SOURCES (REPLAY_SOURCES),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (0)
  ) u_link_replay (
      .clk(clk),
      .rst(rst),
      .s_count(replay_valid),
      .s_line({REPLAY_SOURCES * LINE_W{1'b0}}),
      .s_info(replay_info),
      .m_count(m_evt_count[`KMR_ERR_LINK_REPLAY*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_LINK_REPLAY*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_LINK_REPLAY*INFO_W+:INFO_W])
  );

  kmr_top_ras_merge #(
      .SOURCES (LINKS),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (0)
  ) u_link_retrain (
      .clk(clk),
      .rst(rst),
      .s_count(s_link_retrain),
      .s_line({LINKS * LINE_W{1'b0}}),
      .s_info(link_info),
      .m_count(m_evt_count[`KMR_ERR_LINK_RETRAIN*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_LINK_RETRAIN*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_LINK_RETRAIN*INFO_W+:INFO_W])
  );

  kmr_top_ras_merge #(
      .SOURCES (LINKS),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (0)
  ) u_link_down (
      .clk(clk),
      .rst(rst),
      .s_count(s_link_down),
      .s_line({LINKS * LINE_W{1'b0}}),
      .s_info(link_info),
      .m_count(m_evt_count[`KMR_ERR_LINK_DOWN*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_LINK_DOWN*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_LINK_DOWN*INFO_W+:INFO_W])
  );

  kmr_top_ras_merge #(
      .SOURCES (PROTOCOL_SOURCES),
      .SOURCE_W(PROTOCOL_W),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (0)
  ) u_protocol (
      .clk(clk),
      .rst(rst),
      .s_count(protocol_count),
      .s_line({PROTOCOL_SOURCES * LINE_W{1'b0}}),
      .s_info(protocol_info),
      .m_count(m_evt_count[`KMR_ERR_PROTOCOL*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_PROTOCOL*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_PROTOCOL*INFO_W+:INFO_W])
  );

  kmr_top_ras_merge #(
      .SOURCES (CONTAIN_SOURCES),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (0)
  ) u_contain (
      .clk(clk),
      .rst(rst),
      .s_count({core_contained, s_link_contain}),
      .s_line({CONTAIN_SOURCES * LINE_W{1'b0}}),
      .s_info(contain_info),
      .m_count(m_evt_count[`KMR_ERR_CONTAIN*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_CONTAIN*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_CONTAIN*INFO_W+:INFO_W])
  );

  kmr_top_ras_merge #(
      .SOURCES (SLICES),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (1)
  ) u_timeout (
      .clk(clk),
      .rst(rst),
      .s_count(s_timeout),
      .s_line(s_timeout_line),
      .s_info(timeout_info),
      .m_count(m_evt_count[`KMR_ERR_TIMEOUT*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_TIMEOUT*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_TIMEOUT*INFO_W+:INFO_W])
  );

  kmr_top_ras_merge #(
      .SOURCES (POISON_SOURCES),
      .SOURCE_W(COUNT_PAIR_W),
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W),
      .LINE    (1)
  ) u_poison (
      .clk(clk),
      .rst(rst),
      .s_count(poison_count),
      .s_line(poison_line),
      .s_info(poison_info),
      .m_count(m_evt_count[`KMR_ERR_POISON*EVENTS_W+:EVENTS_W]),
      .m_line(m_evt_line[`KMR_ERR_POISON*LINE_W+:LINE_W]),
      .m_info(m_evt_info[`KMR_ERR_POISON*INFO_W+:INFO_W])
  );

  // memory errors come counted from the memory adapter
  assign m_evt_count[`KMR_ERR_MEM*EVENTS_W+:EVENTS_W] = s_mem_count;
  assign m_evt_line[`KMR_ERR_MEM*LINE_W+:LINE_W] = s_mem_line;
  assign m_evt_info[`KMR_ERR_MEM*INFO_W+:INFO_W] = s_mem_info;

endmodule
