`include "kmr_defs.vh"

module kmr_sf_update #(
    parameter CLUSTERS = `KMR_CLUSTERS,
    parameter WAYS     = `KMR_SF_WAYS,
    parameter DATA_W   = `KMR_SF_DATA_W,
    parameter SETS     = `KMR_SF_SLICE_SETS,
    parameter BANKS    = `KMR_SF_BANKS,
    parameter DEPTH    = 12,
    parameter STAGES   = 6
) (
    input clk,
    input rst,
    input s_init_done,

    input [$clog2(STAGES+1)-1:0] s_inflight_next,
    output m_issue_room,

    input [CLUSTERS-1:0] s_build_valid,
    input [$clog2(SETS)-1:0] s_build_set,
    input [CLUSTERS*$clog2(WAYS)-1:0] s_build_way,
    input [CLUSTERS*DATA_W-1:0] s_build_mask,
    input [CLUSTERS*DATA_W-1:0] s_build_value,

    input s_direct_valid,
    output [CLUSTERS-1:0] m_direct_room,
    input [$clog2(CLUSTERS)-1:0] s_direct_cluster,
    input [$clog2(SETS)-1:0] s_direct_set,
    input [$clog2(WAYS)-1:0] s_direct_way,
    input [DATA_W-1:0] s_direct_mask,
    input [DATA_W-1:0] s_direct_value,

    input s_lookup_issue,
    input [$clog2(BANKS)-1:0] s_issue_bank,
    input [$clog2(SETS)-1:0] s_issue_set_next,
    output m_issue_pending,

    output [CLUSTERS-1:0] m_read_valid,
    output [CLUSTERS*$clog2(SETS)-1:0] m_read_set,
    input [CLUSTERS*WAYS*DATA_W-1:0] s_read_data,
    input [CLUSTERS*WAYS-1:0] s_read_corrected,
    input [CLUSTERS*WAYS-1:0] s_read_uncorrectable,

    output [CLUSTERS-1:0] m_write_valid,
    input [CLUSTERS-1:0] s_write_ready,
    output [CLUSTERS*$clog2(SETS)-1:0] m_write_set,
    output [CLUSTERS*WAYS*DATA_W-1:0] m_write_data,
    output [CLUSTERS-1:0] m_write_inject,
    output [CLUSTERS*$clog2(WAYS)-1:0] m_write_inject_way,

    input s_inject_arm,
    input [$clog2(CLUSTERS)-1:0] s_inject_cluster,
    input s_inject_arm_next,
    input [$clog2(CLUSTERS)-1:0] s_inject_cluster_next,
    input [$clog2(DATA_W+7)-1:0] s_inject_bit_next,
    output m_inject_done,

    output [CLUSTERS-1:0] m_error_valid,
    output [CLUSTERS*$clog2(SETS)-1:0] m_error_set,
    output [CLUSTERS*WAYS-1:0] m_error_corrected,
    output [CLUSTERS*WAYS-1:0] m_error_uncorrectable
);

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam LINE_DATA_W = WAYS * DATA_W;

  // Every lookup between issue and build may push one write per cluster, and the issue and the
  // direct port may each add one more in a cycle. Room and pending writes are registered for the
  // lookup that holds the issue stage in the next cycle, so no path runs from an input to them.
  wire [CLUSTERS*COUNT_W-1:0] free_count;
  wire [CLUSTERS-1:0] room;
  wire [CLUSTERS-1:0] pending;
  wire [CLUSTERS-1:0] direct_push;
  wire [CLUSTERS-1:0] inject_done;

  assign m_inject_done = |inject_done;
  assign m_issue_room = &room;
  assign m_direct_room = room;
  assign m_issue_pending = |pending;

  // the free counts are read by the lookup checker only
  wire unused_count;
  assign unused_count = ^free_count;

  genvar cluster;
  generate
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin : g_cluster
      assign direct_push[cluster] = s_direct_valid & (s_direct_cluster == cluster);

      kmr_sf_update_queue #(
          .WAYS  (WAYS),
          .DATA_W(DATA_W),
          .SETS  (SETS),
          .BANKS (BANKS),
          .DEPTH (DEPTH),
          .STAGES(STAGES)
      ) u_queue (
          .clk(clk),
          .rst(rst),
          .s_init_done(s_init_done),
          .s_build_valid(s_build_valid[cluster]),
          .s_build_set(s_build_set),
          .s_build_way(s_build_way[cluster*WAY_W+:WAY_W]),
          .s_build_mask(s_build_mask[cluster*DATA_W+:DATA_W]),
          .s_build_value(s_build_value[cluster*DATA_W+:DATA_W]),
          .s_direct_valid(direct_push[cluster]),
          .s_direct_set(s_direct_set),
          .s_direct_way(s_direct_way),
          .s_direct_mask(s_direct_mask),
          .s_direct_value(s_direct_value),
          .m_free_count(free_count[cluster*COUNT_W+:COUNT_W]),
          .s_inflight_next(s_inflight_next),
          .m_room(room[cluster]),
          .s_probe_set(s_issue_set_next),
          .m_probe_pending(pending[cluster]),
          .s_lookup_valid(s_lookup_issue),
          .s_lookup_bank(s_issue_bank),
          .m_read_valid(m_read_valid[cluster]),
          .m_read_set(m_read_set[cluster*SET_W+:SET_W]),
          .s_read_data(s_read_data[cluster*LINE_DATA_W+:LINE_DATA_W]),
          .s_read_corrected(s_read_corrected[cluster*WAYS+:WAYS]),
          .s_read_uncorrectable(s_read_uncorrectable[cluster*WAYS+:WAYS]),
          .m_write_valid(m_write_valid[cluster]),
          .s_write_ready(s_write_ready[cluster]),
          .m_write_set(m_write_set[cluster*SET_W+:SET_W]),
          .m_write_data(m_write_data[cluster*LINE_DATA_W+:LINE_DATA_W]),
          .m_write_inject(m_write_inject[cluster]),
          .m_write_inject_way(m_write_inject_way[cluster*WAY_W+:WAY_W]),
          .s_inject_arm(s_inject_arm & (s_inject_cluster == cluster)),
          .s_inject_arm_next(s_inject_arm_next & (s_inject_cluster_next == cluster)),
          .s_inject_bit_next(s_inject_bit_next),
          .m_inject_done(inject_done[cluster]),
          .m_error_valid(m_error_valid[cluster]),
          .m_error_set(m_error_set[cluster*SET_W+:SET_W]),
          .m_error_corrected(m_error_corrected[cluster*WAYS+:WAYS]),
          .m_error_uncorrectable(m_error_uncorrectable[cluster*WAYS+:WAYS])
      );
    end
  endgenerate

endmodule
