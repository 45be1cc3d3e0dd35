`include "kmr_defs.vh"

module kmr_sf_lookup_record (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_SOCKETS-1:0] s_lost_homes,

    // compare stage with the array read
    input s_valid,
    input [1:0] s_kind,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_index,
    input [`KMR_LINE_W-1:0] s_line,
    input [`KMR_SF_SET_W-1:0] s_set,
    input s_cam_hit,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_cam_pred,
    input [`KMR_CLUSTERS*`KMR_SF_WAYS*`KMR_SF_DATA_W-1:0] s_data,
    input [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] s_corrected,
    input [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] s_uncorrectable,
    input [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] s_busy_ways,

    // victims whose lines are in the hazard cam
    input [`KMR_CLUSTERS-1:0] s_victim_locked,

    output m_rec_valid,
    output [1:0] m_rec_kind,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_rec_index,
    output [`KMR_LINE_W-1:0] m_rec_line,
    output [`KMR_SF_SET_W-1:0] m_rec_set,
    output m_rec_cam_hit,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_rec_cam_pred,
    output [`KMR_CLUSTERS-1:0] m_rec_hit,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_rec_hit_way,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_rec_presence,
    output [`KMR_CLUSTERS*`KMR_SF_ST_W-1:0] m_rec_state,
    output [`KMR_CLUSTERS-1:0] m_rec_bcast_valid,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_rec_bcast_way,
    output [`KMR_CLUSTERS*8-1:0] m_rec_bcast_count,
    output [`KMR_CLUSTERS-1:0] m_rec_victim_valid,
    output [`KMR_CLUSTERS-1:0] m_rec_victim_free,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_rec_victim_way,
    output [`KMR_CLUSTERS*`KMR_LINE_W-1:0] m_rec_victim_line,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_rec_victim_presence,
    output [`KMR_CLUSTERS*`KMR_SF_ST_W-1:0] m_rec_victim_state,
    output [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] m_rec_corrected,
    output [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] m_rec_uncorrectable,

    input [`KMR_CLUSTERS-1:0] s_dec_write_valid,
    input [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] s_dec_write_way,
    input [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] s_dec_write_mask,
    input [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] s_dec_write_value,
    input s_dec_evict_valid,
    input [`KMR_CLUSTER_W-1:0] s_dec_evict_cluster,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_dec_evict_index,
    input [`KMR_CLUSTERS-1:0] s_dec_walk_taken,

    // build stage
    output m_build_valid,
    output [`KMR_SF_SET_W-1:0] m_build_set,
    output [`KMR_CLUSTERS-1:0] m_build_write_valid,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_build_write_way,
    output [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] m_build_write_mask,
    output [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] m_build_write_value,
    output m_build_evict_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_build_evict_index,
    output [`KMR_LINE_W-1:0] m_build_evict_line,

    // walk records
    output m_walk_record,
    output m_walk_again,
    output m_walk_later
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam WAYS = `KMR_SF_WAYS;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam [WAY_W-1:0] LAST_WAY = WAYS[WAY_W-1:0] - 1'b1;
  localparam DATA_W = `KMR_SF_DATA_W;
  localparam ENTRIES = `KMR_LTT_ENTRIES;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam SET_W = `KMR_SF_SET_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam TAG_W = `KMR_SF_TAG_W;
  localparam CORES = `KMR_CORES;
  localparam STATE_W = `KMR_SF_ST_W;
  localparam LINE_DATA_W = WAYS * DATA_W;

  localparam [1:0] KIND_WALK = 2'd3;

  reg d_valid_reg;
  reg [1:0] d_kind_reg;
  reg [INDEX_W-1:0] d_index_reg;
  reg [LINE_W-1:0] d_line_reg;
  reg [SET_W-1:0] d_set_reg;
  reg d_cam_hit_reg;
  reg [INDEX_W-1:0] d_cam_pred_reg;
  reg [CLUSTERS-1:0] d_hit_reg;
  reg [CLUSTERS*WAY_W-1:0] d_hit_way_reg;
  reg [CLUSTERS*CORES-1:0] d_presence_reg;
  reg [CLUSTERS*STATE_W-1:0] d_state_reg;
  reg [CLUSTERS-1:0] d_bcast_valid_reg;
  reg [CLUSTERS*WAY_W-1:0] d_bcast_way_reg;
  reg [CLUSTERS*8-1:0] d_bcast_count_reg;
  reg [CLUSTERS-1:0] d_victim_valid_reg;
  reg [CLUSTERS-1:0] d_victim_free_reg;
  reg [CLUSTERS*WAY_W-1:0] d_victim_way_reg;
  reg [CLUSTERS*LINE_W-1:0] d_victim_line_reg;
  reg [CLUSTERS*CORES-1:0] d_victim_presence_reg;
  reg [CLUSTERS*STATE_W-1:0] d_victim_state_reg;
  reg [CLUSTERS*WAYS-1:0] d_corrected_reg;
  reg [CLUSTERS*WAYS-1:0] d_uncorrectable_reg;
  reg [CLUSTERS-1:0] d_walk_more_reg;
  reg [CLUSTERS-1:0] d_walk_busy_reg;

  reg b_valid_reg;
  reg [SET_W-1:0] b_set_reg;
  reg [CLUSTERS-1:0] b_write_valid_reg;
  reg [CLUSTERS*WAY_W-1:0] b_write_way_reg;
  reg [CLUSTERS*DATA_W-1:0] b_write_mask_reg;
  reg [CLUSTERS*DATA_W-1:0] b_write_value_reg;
  reg b_evict_valid_reg;
  reg [INDEX_W-1:0] b_evict_index_reg;
  reg [LINE_W-1:0] b_evict_line_reg;

  reg [WAY_W-1:0] rr_pointer_reg;
  reg [WAYS-1:0] rr_mask_reg;

  // compare stage of each cluster
  wire [CLUSTERS-1:0] compare_hit;
  wire [CLUSTERS*WAY_W-1:0] compare_hit_way;
  wire [CLUSTERS*CORES-1:0] compare_presence;
  wire [CLUSTERS*STATE_W-1:0] compare_state;
  wire [CLUSTERS-1:0] compare_bcast_valid;
  wire [CLUSTERS*WAY_W-1:0] compare_bcast_way;
  wire [CLUSTERS*8-1:0] compare_bcast_count;
  wire [CLUSTERS-1:0] compare_victim_valid;
  wire [CLUSTERS-1:0] compare_victim_free;
  wire [CLUSTERS*WAY_W-1:0] compare_victim_way;
  wire [CLUSTERS*LINE_W-1:0] compare_victim_line;
  wire [CLUSTERS*CORES-1:0] compare_victim_presence;
  wire [CLUSTERS*STATE_W-1:0] compare_victim_state;
  wire [CLUSTERS-1:0] compare_walk_more;
  wire [CLUSTERS-1:0] compare_walk_busy;
  wire t_walk;

  assign t_walk = s_kind == KIND_WALK;

  genvar cluster;
  generate
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin : g_cluster
      wire [WAYS-1:0] busy;
      wire [WAYS-1:0] hit_ways;

      assign busy = s_busy_ways[cluster*WAYS+:WAYS];

      kmr_sf_compare #(
          .WAYS  (WAYS),
          .DATA_W(DATA_W)
      ) u_compare (
          .s_data(s_data[cluster*LINE_DATA_W+:LINE_DATA_W]),
          .s_bad(s_uncorrectable[cluster*WAYS+:WAYS]),
          .s_tag(s_line[LINE_W-1:LINE_W-TAG_W]),
          .s_busy(busy),
          .s_rr_mask(rr_mask_reg),
          .s_set(s_set),
          .s_slice(slice_id),
          .s_walk(t_walk),
          .s_lost_homes(s_lost_homes),
          .m_hit_ways(hit_ways),
          .m_hit(compare_hit[cluster]),
          .m_hit_way(compare_hit_way[cluster*WAY_W+:WAY_W]),
          .m_hit_presence(compare_presence[cluster*CORES+:CORES]),
          .m_hit_state(compare_state[cluster*STATE_W+:STATE_W]),
          .m_bcast_valid(compare_bcast_valid[cluster]),
          .m_bcast_way(compare_bcast_way[cluster*WAY_W+:WAY_W]),
          .m_bcast_count(compare_bcast_count[cluster*8+:8]),
          .m_victim_valid(compare_victim_valid[cluster]),
          .m_victim_free(compare_victim_free[cluster]),
          .m_victim_way(compare_victim_way[cluster*WAY_W+:WAY_W]),
          .m_victim_line(compare_victim_line[cluster*LINE_W+:LINE_W]),
          .m_victim_presence(compare_victim_presence[cluster*CORES+:CORES]),
          .m_victim_state(compare_victim_state[cluster*STATE_W+:STATE_W]),
          .m_walk_more(compare_walk_more[cluster]),
          .m_walk_busy(compare_walk_busy[cluster])
      );

      wire unused_compare;
      assign unused_compare = ^hit_ways;
    end
  endgenerate

  // victim pointer steps once per lookup
  always @(posedge clk) begin
    if (rst) begin
      rr_pointer_reg <= {WAY_W{1'b0}};
      rr_mask_reg <= {WAYS{1'b1}};
    end else if (s_valid) begin
      if (rr_pointer_reg == LAST_WAY) begin
        rr_pointer_reg <= {WAY_W{1'b0}};
        rr_mask_reg <= {WAYS{1'b1}};
      end else begin
        rr_pointer_reg <= rr_pointer_reg + 1'b1;
        rr_mask_reg <= rr_mask_reg << 1;
      end
    end
  end

  // record for the decision
  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= s_valid;
    end
    d_kind_reg <= s_kind;
    d_index_reg <= s_index;
    d_line_reg <= s_line;
    d_set_reg <= s_set;
    d_cam_hit_reg <= s_cam_hit;
    d_cam_pred_reg <= s_cam_pred;
    d_hit_reg <= compare_hit & {CLUSTERS{~t_walk}};
    d_hit_way_reg <= compare_hit_way;
    d_presence_reg <= compare_presence;
    d_state_reg <= compare_state;
    d_bcast_valid_reg <= compare_bcast_valid;
    d_bcast_way_reg <= compare_bcast_way;
    d_bcast_count_reg <= compare_bcast_count;
    d_victim_valid_reg <= compare_victim_valid;
    d_victim_free_reg <= compare_victim_free;
    d_victim_way_reg <= compare_victim_way;
    d_victim_line_reg <= compare_victim_line;
    d_victim_presence_reg <= compare_victim_presence;
    d_victim_state_reg <= compare_victim_state;
    d_corrected_reg <= s_corrected;
    d_uncorrectable_reg <= s_uncorrectable;
    d_walk_more_reg <= compare_walk_more & {CLUSTERS{t_walk}};
    d_walk_busy_reg <= compare_walk_busy & {CLUSTERS{t_walk}};
  end

  assign m_rec_valid = d_valid_reg;
  assign m_rec_kind = d_kind_reg;
  assign m_rec_index = d_index_reg;
  assign m_rec_line = d_line_reg;
  assign m_rec_set = d_set_reg;
  assign m_rec_cam_hit = d_cam_hit_reg;
  assign m_rec_cam_pred = d_cam_pred_reg;
  assign m_rec_hit = d_hit_reg;
  assign m_rec_hit_way = d_hit_way_reg;
  assign m_rec_presence = d_presence_reg;
  assign m_rec_state = d_state_reg;
  assign m_rec_bcast_valid = d_bcast_valid_reg;
  assign m_rec_bcast_way = d_bcast_way_reg;
  assign m_rec_bcast_count = d_bcast_count_reg;
  assign m_rec_victim_valid = d_victim_valid_reg & (d_victim_free_reg | ~s_victim_locked);
  assign m_rec_victim_free = d_victim_free_reg;
  assign m_rec_victim_way = d_victim_way_reg;
  assign m_rec_victim_line = d_victim_line_reg;
  assign m_rec_victim_presence = d_victim_presence_reg;
  assign m_rec_victim_state = d_victim_state_reg;
  assign m_rec_corrected = d_corrected_reg;
  assign m_rec_uncorrectable = d_uncorrectable_reg;

  // A walk record asks for its set again at once when it took nothing and leaves a lost way that
  // could be taken. After a take it asks for the set later, so that the write freeing the taken way
  // has usually reached the array before the next read, which would otherwise wait at issue for
  // it and hold every lookup behind it. It also asks later while the lost ways left are held by
  // operations or their lines are in the CAM.
  wire walk_took;
  wire walk_left;

  assign m_walk_record = d_valid_reg & (d_kind_reg == KIND_WALK);
  assign walk_took = |s_dec_walk_taken;
  assign walk_left = |(m_rec_victim_valid & ~s_dec_walk_taken) | (|d_walk_more_reg);
  assign m_walk_again = ~walk_took & walk_left;
  assign m_walk_later = walk_took & walk_left | (|(d_victim_valid_reg & s_victim_locked))
      | (|d_walk_busy_reg);

  // build stage writes
  // A cluster where the lookup saw an error and the decision writes nothing gets a write of
  // nothing, so that the update path rewrites the set.
  reg [CLUSTERS-1:0] build_write_valid;
  reg [CLUSTERS*WAY_W-1:0] build_write_way;
  reg [CLUSTERS*DATA_W-1:0] build_write_mask;
  reg [CLUSTERS*DATA_W-1:0] build_write_value;

  always @* begin : b_build
    integer index;
    reg touch;

    for (index = 0; index < CLUSTERS; index = index + 1) begin
      touch = |(d_corrected_reg[index*WAYS+:WAYS] | d_uncorrectable_reg[index*WAYS+:WAYS]);
      build_write_valid[index] = s_dec_write_valid[index] | touch;
      if (s_dec_write_valid[index]) begin
        build_write_way[index*WAY_W+:WAY_W]    = s_dec_write_way[index*WAY_W+:WAY_W];
        build_write_mask[index*DATA_W+:DATA_W] = s_dec_write_mask[index*DATA_W+:DATA_W];
        build_write_value[index*DATA_W+:DATA_W] = s_dec_write_value[index*DATA_W+:DATA_W];
      end else begin
        build_write_way[index*WAY_W+:WAY_W]     = {WAY_W{1'b0}};
        build_write_mask[index*DATA_W+:DATA_W]  = {DATA_W{1'b0}};
        build_write_value[index*DATA_W+:DATA_W] = {DATA_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= d_valid_reg;
    end
    b_set_reg <= d_set_reg;
    b_write_valid_reg <= build_write_valid;
    b_write_way_reg <= build_write_way;
    b_write_mask_reg <= build_write_mask;
    b_write_value_reg <= build_write_value;
    b_evict_valid_reg <= s_dec_evict_valid;
    b_evict_index_reg <= s_dec_evict_index;
    b_evict_line_reg <= d_victim_line_reg[s_dec_evict_cluster*LINE_W+:LINE_W];
  end

  assign m_build_valid = b_valid_reg;
  assign m_build_set = b_set_reg;
  assign m_build_write_valid = b_write_valid_reg;
  assign m_build_write_way = b_write_way_reg;
  assign m_build_write_mask = b_write_mask_reg;
  assign m_build_write_value = b_write_value_reg;
  assign m_build_evict_valid = b_evict_valid_reg;
  assign m_build_evict_index = b_evict_index_reg;
  assign m_build_evict_line = b_evict_line_reg;

endmodule
