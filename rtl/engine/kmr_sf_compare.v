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
    output [`KMR_SF_TAG_W-1:0] m_victim_tag,
    output [`KMR_CORES-1:0] m_victim_presence,
    output [`KMR_SF_ST_W-1:0] m_victim_state
);

  localparam WAY_W = $clog2(WAYS);
  localparam WIDE = 2 * WAYS;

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

  // way classes
  reg [WAYS-1:0] valid;
  reg [WAYS-1:0] hit;
  reg [WAYS-1:0] bcast;
  reg [WAYS-1:0] free;
  reg [WAYS-1:0] candidate;

  genvar way_index;
  generate
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin : g_class
      wire [DATA_W-1:0] entry;
      wire [`KMR_SF_ST_W-1:0] state;

      assign entry = s_data[way_index*DATA_W+:DATA_W];
      assign state = entry[`KMR_SF_E_STATE];

      always @* begin
        valid[way_index] = ~s_bad[way_index] & (state == `KMR_SF_ST_S | state == `KMR_SF_ST_O);
        hit[way_index] = valid[way_index] & (entry[`KMR_SF_E_TAG] == s_tag);
        bcast[way_index] = ~s_bad[way_index] & (state == `KMR_SF_ST_BCAST);
        free[way_index] = ~s_bad[way_index] & ~s_busy[way_index] & (state == `KMR_SF_ST_INV);
        candidate[way_index] = valid[way_index] & ~s_busy[way_index];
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

  // victim, the lowest free way or else the first candidate at or above the pointer
  wire [  WAYS-1:0] free_one_hot;
  wire [  WIDE-1:0] rotated_one_hot;
  wire [  WAYS-1:0] candidate_one_hot;
  wire [  WAYS-1:0] victim_one_hot;
  wire [DATA_W-1:0] victim_entry;

  assign free_one_hot = lowest(free);
  assign rotated_one_hot = lowest_wide({candidate, candidate & s_rr_mask});
  assign candidate_one_hot = rotated_one_hot[WAYS-1:0] | rotated_one_hot[WIDE-1:WAYS];
  assign victim_one_hot = |free ? free_one_hot : candidate_one_hot;
  assign victim_entry = select(victim_one_hot, s_data);

  assign m_victim_valid = |free | (|candidate);
  assign m_victim_free = |free;
  assign m_victim_way = encode(victim_one_hot);
  assign m_victim_tag = victim_entry[`KMR_SF_E_TAG];
  assign m_victim_presence = victim_entry[`KMR_SF_E_PRESENCE];
  assign m_victim_state = victim_entry[`KMR_SF_E_STATE];

  wire unused_fields;
  assign unused_fields = ^{hit_entry[`KMR_SF_E_TAG], bcast_entry[DATA_W-1:8]};

endmodule
