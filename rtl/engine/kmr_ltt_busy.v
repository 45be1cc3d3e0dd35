`include "kmr_defs.vh"

module kmr_ltt_busy #(
    parameter ENTRIES = `KMR_LTT_ENTRIES
) (
    input [`KMR_SF_SET_W-1:0] s_query_set,
    input [ENTRIES*`KMR_SF_SET_W-1:0] s_set,
    input [ENTRIES*`KMR_CLUSTERS-1:0] s_hold,
    input [ENTRIES*`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] s_way,
    output [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] m_busy_ways
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam WAYS = `KMR_SF_WAYS;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam SET_W = `KMR_SF_SET_W;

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

  // the way each entry holds in the queried set, decoded to one hot and merged by an OR
  wire [CLUSTERS*ENTRIES*WAYS-1:0] held_ways;

  genvar cluster;
  genvar entry;
  generate
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin : g_cluster
      reg [WAYS-1:0] merged;

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
        wire held;

        assign held = s_hold[entry*CLUSTERS+cluster] & (s_set[entry*SET_W+:SET_W] == s_query_set);
        assign held_ways[(cluster*ENTRIES+entry)*WAYS+:WAYS] = way_decode(
            s_way[(entry*CLUSTERS+cluster)*WAY_W+:WAY_W]
        ) & {WAYS{held}};
      end

      always @* begin : b_merge
        integer index;
        merged = {WAYS{1'b0}};
        for (index = 0; index < ENTRIES; index = index + 1) begin
          merged = merged | held_ways[(cluster*ENTRIES+index)*WAYS+:WAYS];
        end
      end

      assign m_busy_ways[cluster*WAYS+:WAYS] = merged;
    end
  endgenerate

endmodule
