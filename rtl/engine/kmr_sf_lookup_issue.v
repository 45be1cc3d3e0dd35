`include "kmr_defs.vh"

module kmr_sf_lookup_issue #(
    parameter STAGES  = 6,
    parameter WAITING = 6
) (
    input clk,
    input rst,
    input s_init_done,
    input [`KMR_SOCKET_W-1:0] socket_id,
    input [`KMR_LINKS-1:0] link_down,
    output [`KMR_SOCKETS-1:0] m_lost_homes,
    input [23:0] cfg_scrub_interval,

    input s_snp_valid,
    output s_snp_ready,
    input [`KMR_LINE_W-1:0] s_snp_line,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_snp_index,

    input s_req_valid,
    output s_req_ready,
    input [`KMR_LINE_W-1:0] s_req_line,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_req_index,
    input s_req_insert,

    // lookups from read to record, which are those from read to build in the next cycle, and the
    // update path's hold and room
    input [STAGES-2:0] s_stage_valid,
    input [STAGES-2:0] s_stage_chain,
    input [(STAGES-1)*`KMR_SF_SET_W-1:0] s_stage_set,
    input [WAITING-1:0] s_wait_valid,
    input [WAITING*`KMR_SF_SET_W-1:0] s_wait_set,
    input s_update_hold,
    input s_issue_room,

    // hazard cam result of the issue stage's search, and whether its line has been in the cam since
    // the last cycle
    input s_cam_hit,
    input s_line_kept,

    // the issue stage, and whether it keeps its lookup for the next cycle
    output m_issue,
    output m_first,
    output m_keep,
    output m_search,
    output [1:0] m_kind,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_index,
    output [`KMR_LINE_W-1:0] m_line,
    output [`KMR_SF_SET_W-1:0] m_set,
    output [`KMR_SF_SET_W-1:0] m_set_next,
    output m_insert,

    output m_dir_scrub_valid,
    output [`KMR_DIR_SET_W-1:0] m_dir_scrub_set,

    // walk lookups recorded
    input s_walk_record,
    input [`KMR_SF_SET_W-1:0] s_walk_record_set,
    input s_walk_again,
    input s_walk_later
);

  localparam SETS = `KMR_SF_SLICE_SETS;
  localparam SET_W = `KMR_SF_SET_W;
  localparam ENTRIES = `KMR_LTT_ENTRIES;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam [INDEX_W-1:0] REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam LINE_W = `KMR_LINE_W;
  localparam SCRUB_W = `KMR_DIR_SET_W;

  localparam [1:0] KIND_SNOOP = 2'd0;
  localparam [1:0] KIND_REQUEST = 2'd1;
  localparam [1:0] KIND_SCRUB = 2'd2;
  localparam [1:0] KIND_WALK = 2'd3;

  reg c_valid_reg;
  reg [1:0] c_kind_reg;
  reg [INDEX_W-1:0] c_index_reg;
  reg [LINE_W-1:0] c_line_reg;
  reg [SET_W-1:0] c_set_reg;
  reg c_insert_reg;
  reg [SCRUB_W-1:0] c_scrub_reg;

  // A lookup waits at issue while one of the same set is between read and build, or while the
  // update path holds a write of its set, so that the array read gives it current entries.
  reg same_set_reg;
  reg wait_hold_reg;
  wire same_set;
  wire hold;
  wire first;
  wire chain;
  wire issue;
  wire c_ready;
  wire scrub_valid;
  wire scrub_late;
  wire scrub_accept;
  wire [SCRUB_W-1:0] scrub_index;

  assign same_set = same_set_reg;
  assign hold = same_set | wait_hold_reg | s_update_hold;

  // A first lookup of a request whose line is in the CAM is only chained. Its record is not used
  // and it writes nothing, so it skips the holds, and the lookups behind it do not wait for it.
  // The CAM result comes from the cycle before, so such a lookup waits at least one cycle.
  assign first = (c_kind_reg == KIND_REQUEST) & c_insert_reg & (c_index_reg < REQUESTS);
  assign chain = first & s_line_kept;
  assign issue = c_valid_reg & s_init_done & s_issue_room & (~hold | chain);
  assign c_ready = s_init_done & (~c_valid_reg | issue);

  // sources, snoops first, then the link-down walk, requests and the scrubber
  // The walk goes ahead of every source in a slot that follows another source's lookup, so it has
  // at least every other slot and its bound holds under any snoop load. It gives way to an offered
  // request after three walk lookups in a row, so requests keep a quarter of the slots. A scrub
  // read takes a slot that no other source wants until it has waited 15 cycles, and then moves up
  // behind snoops, so it takes at most one slot in 16 cycles from requests.
  wire walk_valid;
  wire walk_first;
  wire walk_offer;
  wire walk_before_request;
  wire walk_accept;
  wire [SET_W-1:0] walk_set;
  wire walk_active;
  wire scrub_first;
  wire scrub_take;
  reg [1:0] walk_run_reg;
  reg walk_last_reg;

  assign walk_first = walk_valid & ~walk_last_reg;
  assign walk_offer = walk_first | walk_valid & ~(&walk_run_reg & s_req_valid);

  // the request ready assumes an offered request, which keeps the request valid off it
  assign walk_before_request = walk_first | walk_valid & ~&walk_run_reg;
  assign scrub_first = scrub_valid & scrub_late;
  assign scrub_take = scrub_valid & ~walk_first & ~s_snp_valid
      & (scrub_late | ~walk_offer & ~s_req_valid);
  assign s_snp_ready = c_ready & ~walk_first;
  assign scrub_accept = c_ready & scrub_take;
  assign walk_accept = c_ready & walk_offer & (walk_first | ~s_snp_valid & ~scrub_first);
  assign s_req_ready = c_ready & ~s_snp_valid & ~scrub_first & ~walk_before_request;

  always @(posedge clk) begin
    if (rst) begin
      walk_run_reg  <= 2'd0;
      walk_last_reg <= 1'b0;
    end else if (walk_accept) begin
      walk_run_reg  <= walk_run_reg + 1'b1;
      walk_last_reg <= 1'b1;
    end else if (c_ready & (s_snp_valid | scrub_valid | s_req_valid)) begin
      walk_run_reg  <= 2'd0;
      walk_last_reg <= 1'b0;
    end
  end

  kmr_scrub #(
      .INDEX_W   (SCRUB_W),
      .INTERVAL_W(24)
  ) u_scrub (
      .clk(clk),
      .rst(rst),
      .s_enable(s_init_done),
      .cfg_scrub_interval(cfg_scrub_interval),
      .m_valid(scrub_valid),
      .m_late(scrub_late),
      .m_ready(scrub_accept),
      .m_index(scrub_index)
  );

  kmr_sf_lookup_walk #(
      .SETS(SETS)
  ) u_walk (
      .clk(clk),
      .rst(rst),
      .s_enable(s_init_done),
      .socket_id(socket_id),
      .link_down(link_down),
      .m_lost_homes(m_lost_homes),
      .m_valid(walk_valid),
      .m_ready(walk_accept),
      .m_set(walk_set),
      .s_record_valid(s_walk_record),
      .s_record_set(s_walk_record_set),
      .s_record_again(s_walk_again),
      .s_record_later(s_walk_later),
      .m_active(walk_active)
  );

  // set of the lookup held in the next cycle, for the update path's registered checks
  reg [SET_W-1:0] source_set;

  always @* begin
    if (s_snp_valid & ~walk_first) begin
      source_set = `KMR_SF_SET_OF(s_snp_line);
    end else if (scrub_take) begin
      source_set = scrub_index[SET_W-1:0];
    end else if (walk_offer) begin
      source_set = walk_set;
    end else begin
      source_set = `KMR_SF_SET_OF(s_req_line);
    end
  end

  assign m_set_next = c_ready ? source_set : c_set_reg;

  // same-set hold for the lookup held in the next cycle
  // The lookup that stays and the one that would be taken are both compared, and the choice comes
  // last, so that the issue decision starts from a flop.
  wire [STAGES-1:0] shifted_valid;
  wire [STAGES-1:0] shifted_chain;
  wire [STAGES*SET_W-1:0] shifted_set;
  wire [STAGES-1:0] kept_match;
  wire [STAGES-1:0] loaded_match;

  assign shifted_valid = {c_valid_reg, s_stage_valid};
  assign shifted_chain = {first & s_cam_hit, s_stage_chain};
  assign shifted_set   = {c_set_reg, s_stage_set};

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire holds;

      assign holds = shifted_valid[stage] & ~shifted_chain[stage];
      assign loaded_match[stage] = holds & (shifted_set[stage*SET_W+:SET_W] == source_set);
      if (stage == STAGES - 1) begin : g_read
        assign kept_match[stage] = 1'b0;
      end else begin : g_later
        assign kept_match[stage] = holds & (shifted_set[stage*SET_W+:SET_W] == c_set_reg);
      end
    end
  endgenerate

  // writes ahead of the update path, held the same way
  wire [WAITING-1:0] wait_kept;
  wire [WAITING-1:0] wait_loaded;

  genvar write;
  generate
    for (write = 0; write < WAITING; write = write + 1) begin : g_wait
      assign wait_kept[write] = s_wait_valid[write] & (s_wait_set[write*SET_W+:SET_W] == c_set_reg);
      assign wait_loaded[write] = s_wait_valid[write]
          & (s_wait_set[write*SET_W+:SET_W] == source_set);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      same_set_reg  <= 1'b0;
      wait_hold_reg <= 1'b0;
    end else begin
      same_set_reg  <= c_ready ? |loaded_match : |kept_match;
      wait_hold_reg <= c_ready ? |wait_loaded : |wait_kept;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg <= 1'b0;
    end else if (c_ready) begin
      c_valid_reg <= s_snp_valid | scrub_valid | walk_offer | s_req_valid;
    end
    if (c_ready) begin
      if (s_snp_valid & ~walk_first) begin
        c_kind_reg   <= KIND_SNOOP;
        c_index_reg  <= s_snp_index;
        c_line_reg   <= s_snp_line;
        c_insert_reg <= 1'b1;
      end else if (scrub_take) begin
        c_kind_reg   <= KIND_SCRUB;
        c_index_reg  <= {INDEX_W{1'b0}};
        c_line_reg   <= {LINE_W{1'b0}};
        c_insert_reg <= 1'b0;
      end else if (walk_offer) begin
        c_kind_reg   <= KIND_WALK;
        c_index_reg  <= {INDEX_W{1'b0}};
        c_line_reg   <= {LINE_W{1'b0}};
        c_insert_reg <= 1'b0;
      end else begin
        c_kind_reg   <= KIND_REQUEST;
        c_index_reg  <= s_req_index;
        c_line_reg   <= s_req_line;
        c_insert_reg <= s_req_insert;
      end
      c_set_reg   <= source_set;
      c_scrub_reg <= scrub_index;
    end
  end

  assign m_dir_scrub_valid = issue & (c_kind_reg == KIND_SCRUB);
  assign m_dir_scrub_set = c_scrub_reg;
  assign m_issue = issue;
  assign m_first = first;
  assign m_keep = ~c_ready;
  assign m_search = issue & (c_kind_reg != KIND_SCRUB) & (c_kind_reg != KIND_WALK);
  assign m_kind = c_kind_reg;
  assign m_index = c_index_reg;
  assign m_line = c_line_reg;
  assign m_set = c_set_reg;
  assign m_insert = c_insert_reg;

  wire unused_walk;
  assign unused_walk = walk_active;

endmodule
