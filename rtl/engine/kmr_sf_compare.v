`include "kmr_defs.vh"

module kmr_sf_compare #(
    parameter WAYS   = `KMR_SF_WAYS,
    parameter DATA_W = `KMR_SF_DATA_W
) (
    input [WAYS*DATA_W-1:0] s_data,
    input [WAYS-1:0] s_bad,
    input [`KMR_SF_TAG_W-1:0] s_tag,
    input [WAYS-1:0] s_busy,
    input [WAYS-1:0] s_rr_mask,
    input [`KMR_SF_SET_W-1:0] s_set,
    input [`KMR_SLICE_W-1:0] s_slice,
    input s_walk,
    input [`KMR_SOCKETS-1:0] s_lost_homes,

    output [WAYS-1:0] m_hit_ways,
    output m_hit,
    output [$clog2(WAYS)-1:0] m_hit_way,
    output [`KMR_CORES-1:0] m_hit_presence,
    output [`KMR_SF_ST_W-1:0] m_hit_state,

    output m_bcast_valid,
    output [$clog2(WAYS)-1:0] m_bcast_way,
    output [7:0] m_bcast_count,

    output m_victim_valid,
    output m_victim_free,
    output [$clog2(WAYS)-1:0] m_victim_way,
    output [`KMR_LINE_W-1:0] m_victim_line,
    output [`KMR_CORES-1:0] m_victim_presence,
    output [`KMR_SF_ST_W-1:0] m_victim_state,
    output m_walk_more,
    output m_walk_busy
);

  localparam WAY_W = $clog2(WAYS);
  localparam WIDE = 2 * WAYS;
  localparam SET_W = `KMR_SF_SET_W;
  localparam LINE_W = `KMR_LINE_W;

  function [WAYS-1:0] lowest;
    input [WAYS-1:0] vector;
    integer shift;
    reg [WAYS-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < WAYS; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest = vector & ~below;
    end
  endfunction

  function [WIDE-1:0] lowest_wide;
    input [WIDE-1:0] vector;
    integer shift;
    reg [WIDE-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < WIDE; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_wide = vector & ~below;
    end
  endfunction

  function [WAY_W-1:0] encode;
    input [WAYS-1:0] one_hot;
    integer way;
    begin
      encode = {WAY_W{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        if (one_hot[way]) begin
          encode = encode | way[WAY_W-1:0];
        end
      end
    end
  endfunction

  function [DATA_W-1:0] select;
    input [WAYS-1:0] one_hot;
    input [WAYS*DATA_W-1:0] data;
    integer way;
    begin
      select = {DATA_W{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        select = select | (data[way*DATA_W+:DATA_W] & {DATA_W{one_hot[way]}});
      end
    end
  endfunction

  function [LINE_W-1:0] select_line;
    input [WAYS-1:0] one_hot;
    input [WAYS*LINE_W-1:0] lines;
    integer way;
    begin
      select_line = {LINE_W{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        select_line = select_line | (lines[way*LINE_W+:LINE_W] & {LINE_W{one_hot[way]}});
      end
    end
  endfunction

  // way classes
  reg [WAYS-1:0] valid;
  reg [WAYS-1:0] hit;
  reg [WAYS-1:0] bcast;
  reg [WAYS-1:0] free;
  reg [WAYS-1:0] candidate;
  reg [WAYS-1:0] lost;
  wire [WAYS*LINE_W-1:0] tag_lines;

  genvar way_index;
  generate
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_class
      wire [DATA_W-1:0] entry;
      wire [`KMR_SF_ST_W-1:0] state;
      wire [LINE_W-1:0] tag_part;
      wire lost_home;

      assign entry = s_data[way_index*DATA_W+:DATA_W];
      assign state = entry[`KMR_SF_E_STATE];
      assign lost_home = s_lost_homes[entry[`KMR_SF_TAG_W-1-:`KMR_SOCKET_W]];

      // tag terms of each way's line
      assign tag_part = {entry[`KMR_SF_E_TAG], entry[SET_W-1:0] ^ entry[2*SET_W-1:SET_W], 2'b00};
      assign tag_lines[way_index*LINE_W+:LINE_W] = {
        tag_part[LINE_W-1:2], `KMR_SLICE_OF(tag_part)
      };

      always @* begin
        valid[way_index] = ~s_bad[way_index] & (state == `KMR_SF_ST_S | state == `KMR_SF_ST_O);
        hit[way_index] = valid[way_index] & (entry[`KMR_SF_E_TAG] == s_tag);
        bcast[way_index] = ~s_bad[way_index] & (state == `KMR_SF_ST_BCAST);
        lost[way_index] = valid[way_index] & lost_home;
        free[way_index] = ~s_walk & ~s_bad[way_index] & ~s_busy[way_index]
            & (state == `KMR_SF_ST_INV);
        candidate[way_index] = valid[way_index] & ~s_busy[way_index] & (~s_walk | lost_home);
      end

      wire unused_presence;
      assign unused_presence = ^entry[`KMR_SF_E_PRESENCE];
    end
  endgenerate

  // hit
  wire [  WAYS-1:0] hit_one_hot;
  wire [DATA_W-1:0] hit_entry;

  assign hit_one_hot = lowest(hit);
  assign hit_entry = select(hit_one_hot, s_data);
  assign m_hit_ways = hit;
  assign m_hit = |hit;
  assign m_hit_way = encode(hit_one_hot);
  assign m_hit_presence = hit_entry[`KMR_SF_E_PRESENCE];
  assign m_hit_state = hit_entry[`KMR_SF_E_STATE];

  // broadcast way
  wire [  WAYS-1:0] bcast_one_hot;
  wire [DATA_W-1:0] bcast_entry;

  assign bcast_one_hot = lowest(bcast);
  assign bcast_entry   = select(bcast_one_hot, s_data);
  assign m_bcast_valid = |bcast;
  assign m_bcast_way   = encode(bcast_one_hot);
  assign m_bcast_count = bcast_entry[7:0];

  // victim, the lowest free way or else the first candidate at or above the pointer, and for the
  // link-down walk the lowest way of a lost home that is not busy
  wire [  WAYS-1:0] free_one_hot;
  wire [  WIDE-1:0] rotated_one_hot;
  wire [  WAYS-1:0] candidate_one_hot;
  wire [  WAYS-1:0] victim_one_hot;
  wire [DATA_W-1:0] victim_entry;

  assign free_one_hot = lowest(free);
  assign rotated_one_hot = lowest_wide({candidate, candidate & (s_rr_mask | {WAYS{s_walk}})});
  assign candidate_one_hot = rotated_one_hot[WAYS-1:0] | rotated_one_hot[WIDE-1:WAYS];
  assign victim_one_hot = |free ? free_one_hot : candidate_one_hot;
  assign victim_entry = select(victim_one_hot, s_data);

  assign m_victim_valid = |free | (|candidate);
  assign m_victim_free = |free;
  assign m_victim_way = encode(victim_one_hot);
  assign m_victim_presence = victim_entry[`KMR_SF_E_PRESENCE];
  assign m_victim_state = victim_entry[`KMR_SF_E_STATE];
  assign m_walk_more = |(lost & ~s_busy & ~victim_one_hot);
  assign m_walk_busy = |(lost & s_busy);

  // The slice hash is linear, so the set and slice terms of the victim line are added once here
  // and the hash of each way's tag runs beside the victim choice instead of after it.
  wire [LINE_W-1:0] victim_tag_line;
  wire [LINE_W-1:0] set_part;
  wire [`KMR_SLICE_W-1:0] set_slice;

  assign victim_tag_line = select_line(victim_one_hot, tag_lines);
  assign set_part = {{(LINE_W - SET_W - 2) {1'b0}}, s_set, 2'b00};
  assign set_slice = `KMR_SLICE_OF(set_part);
  assign m_victim_line = victim_tag_line ^ {set_part[LINE_W-1:2], s_slice ^ set_slice};

  wire unused_fields;
  assign unused_fields = ^{
    hit_entry[`KMR_SF_E_TAG], bcast_entry[DATA_W-1:8], victim_entry[`KMR_SF_E_TAG]
  };

endmodule
