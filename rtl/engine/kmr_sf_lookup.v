`include "kmr_defs.vh"

module kmr_sf_lookup #(
    parameter QUEUE_DEPTH = 12
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_SOCKET_W-1:0] socket_id,
    input [`KMR_LINKS-1:0] link_down,
    output [`KMR_SOCKETS-1:0] m_lost_homes,

    input [23:0] cfg_scrub_interval,
    output m_init_done,

    input s_snp_valid,
    output s_snp_ready,
    input [`KMR_LINE_W-1:0] s_snp_line,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_snp_index,

    input s_req_valid,
    output s_req_ready,
    input [`KMR_LINE_W-1:0] s_req_line,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_req_index,
    input s_req_insert,

    output m_dir_scrub_valid,
    output [`KMR_DIR_SET_W-1:0] m_dir_scrub_set,

    input s_remove_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_remove_index,
    output m_wake_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_wake_index,
    input s_peek_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_peek_index,
    output m_peek_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_peek_index,

    output m_busy_query_valid,
    output [`KMR_SF_SET_W-1:0] m_busy_query_set,
    input [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] s_busy_ways,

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
    input [`KMR_CLUSTERS-1:0] s_dec_hold_valid,
    input [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] s_dec_hold_way,
    input s_dec_evict_valid,
    input [`KMR_CLUSTER_W-1:0] s_dec_evict_cluster,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_dec_evict_index,
    input [`KMR_CLUSTERS-1:0] s_dec_walk_taken,

    input s_upd_valid,
    output s_upd_ready,
    input [`KMR_CLUSTER_W-1:0] s_upd_cluster,
    input [`KMR_SF_SET_W-1:0] s_upd_set,
    input [`KMR_SF_WAY_W-1:0] s_upd_way,
    input [`KMR_SF_DATA_W-1:0] s_upd_mask,
    input [`KMR_SF_DATA_W-1:0] s_upd_value,

    // writes that wait in the engine's event queue ahead of the direct port, and the one pushed
    input [`KMR_LTT_EVENT_WRITES-1:0] s_wait_valid,
    input [`KMR_LTT_EVENT_WRITES*`KMR_SF_SET_W-1:0] s_wait_set,
    input s_push_valid,
    input [`KMR_SF_SET_W-1:0] s_push_set,

    output [`KMR_CLUSTERS-1:0] m_err_valid,
    output [`KMR_CLUSTERS*`KMR_SF_SET_W-1:0] m_err_set,
    output [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] m_err_corrected,
    output [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] m_err_uncorrectable,

    input s_inject_arm,
    input [`KMR_CLUSTER_W-1:0] s_inject_cluster,
    input [5:0] s_inject_bit,
    input s_inject_double,
    output m_inject_done
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam WAYS = `KMR_SF_WAYS;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam DATA_W = `KMR_SF_DATA_W;
  localparam SETS = `KMR_SF_SLICE_SETS;
  localparam SET_W = `KMR_SF_SET_W;
  localparam BANKS = `KMR_SF_BANKS;
  localparam BANK_W = `KMR_SF_BANK_W;
  localparam ENTRIES = `KMR_LTT_ENTRIES;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam LINE_W = `KMR_LINE_W;
  localparam LINE_DATA_W = WAYS * DATA_W;

  // lookups from issue to build, each of which may queue one write per cluster
  localparam STAGES = 6;
  localparam INFLIGHT_W = $clog2(STAGES + 1);

  function [INFLIGHT_W-1:0] ones;
    input [STAGES-1:0] vector;
    integer stage;
    begin
      ones = {INFLIGHT_W{1'b0}};
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        ones = ones + {{(INFLIGHT_W - 1) {1'b0}}, vector[stage]};
      end
    end
  endfunction

  // the slice number is static, so a registered copy keeps the input off the victim path
  reg [`KMR_SLICE_W-1:0] slice_reg;

  always @(posedge clk) begin
    slice_reg <= slice_id;
  end

  // stage registers, each stage holds one lookup
  wire [1:0] c_kind;
  wire [INDEX_W-1:0] c_index;
  wire [LINE_W-1:0] c_line;
  wire [SET_W-1:0] c_set;
  wire [SET_W-1:0] c_set_next;
  wire c_insert;

  reg r_valid_reg;
  reg r_chain_reg;
  reg [1:0] r_kind_reg;
  reg [INDEX_W-1:0] r_index_reg;
  reg [LINE_W-1:0] r_line_reg;
  reg [SET_W-1:0] r_set_reg;
  reg r_insert_reg;
  reg r_cam_hit_reg;
  reg [INDEX_W-1:0] r_cam_pred_reg;

  reg e_valid_reg;
  reg e_chain_reg;
  reg [1:0] e_kind_reg;
  reg [INDEX_W-1:0] e_index_reg;
  reg [LINE_W-1:0] e_line_reg;
  reg [SET_W-1:0] e_set_reg;
  reg e_cam_hit_reg;
  reg [INDEX_W-1:0] e_cam_pred_reg;

  reg f_valid_reg;
  reg f_chain_reg;
  reg [1:0] f_kind_reg;
  reg [INDEX_W-1:0] f_index_reg;
  reg [LINE_W-1:0] f_line_reg;
  reg [SET_W-1:0] f_set_reg;
  reg f_cam_hit_reg;
  reg [INDEX_W-1:0] f_cam_pred_reg;

  reg t_valid_reg;
  reg t_chain_reg;
  reg [1:0] t_kind_reg;
  reg [INDEX_W-1:0] t_index_reg;
  reg [LINE_W-1:0] t_line_reg;
  reg [SET_W-1:0] t_set_reg;
  reg t_cam_hit_reg;
  reg [INDEX_W-1:0] t_cam_pred_reg;
  reg [CLUSTERS*LINE_DATA_W-1:0] t_data_reg;
  reg [CLUSTERS*WAYS-1:0] t_corrected_reg;
  reg [CLUSTERS*WAYS-1:0] t_uncorrectable_reg;

  wire [INFLIGHT_W-1:0] inflight_next;

  // record and build stages
  wire d_valid;
  reg d_chain_reg;
  wire [SET_W-1:0] d_set;
  wire b_valid;
  reg b_chain_reg;
  wire [SET_W-1:0] b_set;
  wire [CLUSTERS-1:0] b_write_valid;
  wire [CLUSTERS*WAY_W-1:0] b_write_way;
  wire [CLUSTERS*DATA_W-1:0] b_write_mask;
  wire [CLUSTERS*DATA_W-1:0] b_write_value;
  wire b_evict_valid;
  wire [INDEX_W-1:0] b_evict_index;
  wire [LINE_W-1:0] b_evict_line;

  // arrays
  wire [CLUSTERS-1:0] array_init_done;
  wire [CLUSTERS*LINE_DATA_W-1:0] array_data;
  wire [CLUSTERS*WAYS-1:0] array_corrected;
  wire [CLUSTERS*WAYS-1:0] array_uncorrectable;
  wire [CLUSTERS-1:0] array_valid;
  wire init_done;

  assign init_done   = &array_init_done;
  assign m_init_done = init_done;

  // sources and the issue stage
  wire cam_hit;
  wire update_hold;
  wire issue_room;
  wire issue;
  wire first;
  wire keep;
  wire line_kept;
  wire search;
  wire walk_record;
  wire walk_again;
  wire walk_later;
  wire [`KMR_SOCKETS-1:0] lost_homes;

  assign m_lost_homes = lost_homes;

  // The writes of the event queue and the write pushed into it hold the issue stage from the next
  // cycle, so that the issue decision starts from flops.
  kmr_sf_lookup_issue #(
      .STAGES (STAGES),
      .WAITING(`KMR_LTT_EVENT_WRITES + 1)
  ) u_issue (
      .clk(clk),
      .rst(rst),
      .s_init_done(init_done),
      .socket_id(socket_id),
      .link_down(link_down),
      .m_lost_homes(lost_homes),
      .cfg_scrub_interval(cfg_scrub_interval),
      .s_snp_valid(s_snp_valid),
      .s_snp_ready(s_snp_ready),
      .s_snp_line(s_snp_line),
      .s_snp_index(s_snp_index),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_line(s_req_line),
      .s_req_index(s_req_index),
      .s_req_insert(s_req_insert),
      .s_stage_valid({r_valid_reg, e_valid_reg, f_valid_reg, t_valid_reg, d_valid}),
      .s_stage_chain({r_chain_reg, e_chain_reg, f_chain_reg, t_chain_reg, d_chain_reg}),
      .s_stage_set({r_set_reg, e_set_reg, f_set_reg, t_set_reg, d_set}),
      .s_wait_valid({s_wait_valid, s_push_valid}),
      .s_wait_set({s_wait_set, s_push_set}),
      .s_update_hold(update_hold),
      .s_issue_room(issue_room),
      .s_cam_hit(cam_hit),
      .s_line_kept(line_kept),
      .m_issue(issue),
      .m_first(first),
      .m_keep(keep),
      .m_search(search),
      .m_kind(c_kind),
      .m_index(c_index),
      .m_line(c_line),
      .m_set(c_set),
      .m_set_next(c_set_next),
      .m_insert(c_insert),
      .m_dir_scrub_valid(m_dir_scrub_valid),
      .m_dir_scrub_set(m_dir_scrub_set),
      .s_walk_record(walk_record),
      .s_walk_record_set(d_set),
      .s_walk_again(walk_again),
      .s_walk_later(walk_later)
  );

  // hazard cam, searched at issue, probed with the victims of the record and given eviction
  // entries by the build stage
  wire [CLUSTERS*LINE_W-1:0] victim_line;
  wire [CLUSTERS-1:0] victim_locked;
  wire [INDEX_W-1:0] cam_pred;
  wire head_insert;

  assign head_insert = b_valid & b_evict_valid;


  kmr_hazard_cam #(
      .ENTRIES(ENTRIES),
      .LINE_W (LINE_W),
      .PROBES (CLUSTERS)
  ) u_cam (
      .clk(clk),
      .rst(rst),
      .s_search_valid(search),
      .s_search_line(c_line),
      .s_search_insert(c_insert),
      .s_search_index(c_index),
      .m_search_hit(cam_hit),
      .m_search_pred(cam_pred),
      .s_search_keep(keep),
      .m_line_kept(line_kept),
      .s_head_valid(head_insert),
      .s_head_line(b_evict_line),
      .s_head_index(b_evict_index),
      .s_remove_valid(s_remove_valid),
      .s_remove_index(s_remove_index),
      .m_wake_valid(m_wake_valid),
      .m_wake_index(m_wake_index),
      .s_peek_valid(s_peek_valid),
      .s_peek_index(s_peek_index),
      .m_peek_valid(m_peek_valid),
      .m_peek_index(m_peek_index),
      .s_probe_line(victim_line),
      .m_probe_hit(victim_locked)
  );

  // A new line searched in the cycle of the victim check is not yet in the CAM, so it waits
  // behind the eviction entry written a cycle later. Lines searched earlier lock their entries.
  wire r_behind_evict;

  assign r_behind_evict = head_insert & r_insert_reg & ~r_cam_hit_reg
      & (r_line_reg == b_evict_line);

  assign inflight_next = ones({issue, r_valid_reg, e_valid_reg, f_valid_reg, t_valid_reg, d_valid});

  // lookup stage moves
  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
      e_valid_reg <= 1'b0;
      f_valid_reg <= 1'b0;
      t_valid_reg <= 1'b0;
      r_chain_reg <= 1'b0;
      e_chain_reg <= 1'b0;
      f_chain_reg <= 1'b0;
      t_chain_reg <= 1'b0;
      d_chain_reg <= 1'b0;
      b_chain_reg <= 1'b0;
    end else begin
      r_valid_reg <= issue;
      e_valid_reg <= r_valid_reg;
      f_valid_reg <= e_valid_reg;
      t_valid_reg <= f_valid_reg;
      r_chain_reg <= issue & first & cam_hit;
      e_chain_reg <= r_chain_reg;
      f_chain_reg <= e_chain_reg;
      t_chain_reg <= f_chain_reg;
      d_chain_reg <= t_chain_reg;
      b_chain_reg <= d_chain_reg;
    end

    r_kind_reg <= c_kind;
    r_index_reg <= c_index;
    r_line_reg <= c_line;
    r_set_reg <= c_set;
    r_insert_reg <= c_insert;
    r_cam_hit_reg <= cam_hit;
    r_cam_pred_reg <= cam_pred;

    e_kind_reg <= r_kind_reg;
    e_index_reg <= r_index_reg;
    e_line_reg <= r_line_reg;
    e_set_reg <= r_set_reg;
    e_cam_hit_reg <= r_cam_hit_reg | r_behind_evict;
    e_cam_pred_reg <= r_behind_evict ? b_evict_index : r_cam_pred_reg;

    f_kind_reg <= e_kind_reg;
    f_index_reg <= e_index_reg;
    f_line_reg <= e_line_reg;
    f_set_reg <= e_set_reg;
    f_cam_hit_reg <= e_cam_hit_reg;
    f_cam_pred_reg <= e_cam_pred_reg;

    t_kind_reg <= f_kind_reg;
    t_index_reg <= f_index_reg;
    t_line_reg <= f_line_reg;
    t_set_reg <= f_set_reg;
    t_cam_hit_reg <= f_cam_hit_reg;
    t_cam_pred_reg <= f_cam_pred_reg;
  end

  // injection settings come from the register block and are registered once here
  reg inject_arm_reg;
  reg [`KMR_CLUSTER_W-1:0] inject_cluster_reg;
  reg [5:0] inject_bit_reg;
  reg inject_double_reg;

  always @(posedge clk) begin
    if (rst) begin
      inject_arm_reg <= 1'b0;
    end else begin
      inject_arm_reg <= s_inject_arm;
    end
    inject_cluster_reg <= s_inject_cluster;
    inject_bit_reg <= s_inject_bit;
    inject_double_reg <= s_inject_double;
  end

  // update path
  wire [CLUSTERS-1:0] direct_room;
  wire direct_blocked;
  wire [CLUSTERS-1:0] update_read_request;
  wire [CLUSTERS-1:0] update_read_valid;
  wire [CLUSTERS*SET_W-1:0] update_read_set;
  wire [CLUSTERS-1:0] update_result_valid;
  wire [CLUSTERS*LINE_DATA_W-1:0] update_result_data;
  wire [CLUSTERS*WAYS-1:0] update_result_corrected;
  wire [CLUSTERS*WAYS-1:0] update_result_uncorrectable;
  wire [CLUSTERS-1:0] write_valid;
  wire [CLUSTERS-1:0] write_ready;
  wire [CLUSTERS*SET_W-1:0] write_set;
  wire [CLUSTERS*LINE_DATA_W-1:0] write_data;
  wire [CLUSTERS-1:0] write_inject;
  wire [CLUSTERS*WAY_W-1:0] write_inject_way;

  kmr_sf_update #(
      .CLUSTERS(CLUSTERS),
      .WAYS    (WAYS),
      .DATA_W  (DATA_W),
      .SETS    (SETS),
      .BANKS   (BANKS),
      .DEPTH   (QUEUE_DEPTH),
      .STAGES  (STAGES)
  ) u_update (
      .clk(clk),
      .rst(rst),
      .s_init_done(init_done),
      .s_inflight_next(inflight_next),
      .m_issue_room(issue_room),
      .s_build_valid(b_write_valid & {CLUSTERS{b_valid & ~b_chain_reg}}),
      .s_build_set(b_set),
      .s_build_way(b_write_way),
      .s_build_mask(b_write_mask),
      .s_build_value(b_write_value),
      .s_direct_valid(s_upd_valid & s_upd_ready),
      .m_direct_room(direct_room),
      .s_direct_cluster(s_upd_cluster),
      .s_direct_set(s_upd_set),
      .s_direct_way(s_upd_way),
      .s_direct_mask(s_upd_mask),
      .s_direct_value(s_upd_value),
      .s_lookup_issue(issue),
      .s_issue_bank(c_set[BANK_W-1:0]),
      .s_issue_set_next(c_set_next),
      .m_issue_pending(update_hold),
      .m_read_valid(update_read_request),
      .m_read_set(update_read_set),
      .s_read_data(update_result_data),
      .s_read_corrected(update_result_corrected),
      .s_read_uncorrectable(update_result_uncorrectable),
      .m_write_valid(write_valid),
      .s_write_ready(write_ready),
      .m_write_set(write_set),
      .m_write_data(write_data),
      .m_write_inject(write_inject),
      .m_write_inject_way(write_inject_way),
      .s_inject_arm(inject_arm_reg),
      .s_inject_cluster(inject_cluster_reg),
      .s_inject_arm_next(s_inject_arm),
      .s_inject_cluster_next(s_inject_cluster),
      .s_inject_bit_next(s_inject_bit),
      .m_inject_done(m_inject_done),
      .m_error_valid(m_err_valid),
      .m_error_set(m_err_set),
      .m_error_corrected(m_err_corrected),
      .m_error_uncorrectable(m_err_uncorrectable)
  );

  // A direct write waits while a lookup of its set issues or is in the read or ECC stage. The
  // same-set hold keeps such lookups seven cycles apart, so they cannot starve the write, which the
  // engine takes only together with its event. A lookup that is only chained does not hold the
  // write. Inside the engine only such a lookup issues while the write offered here waits, because
  // the write was queued a cycle earlier.
  assign direct_blocked = issue & ~(first & line_kept) & (c_set == s_upd_set)
      | r_valid_reg & ~r_chain_reg & (r_set_reg == s_upd_set)
      | e_valid_reg & ~e_chain_reg & (e_set_reg == s_upd_set);
  assign s_upd_ready = init_done & direct_room[s_upd_cluster] & ~direct_blocked;

  // set array of each cluster, the update read giving way to a lookup of its bank
  genvar cluster;
  generate
    for (cluster = 0; cluster < CLUSTERS; cluster = cluster + 1) begin : g_cluster
      wire [BANKS-1:0] bank_pending;

      assign update_read_valid[cluster] = update_read_request[cluster]
          & ~(issue & (update_read_set[cluster*SET_W+:BANK_W] == c_set[BANK_W-1:0]));

      kmr_set_array #(
          .WAYS  (WAYS),
          .DATA_W(DATA_W),
          .SETS  (SETS),
          .BANKS (BANKS)
      ) u_array (
          .clk(clk),
          .rst(rst),
          .m_init_done(array_init_done[cluster]),
          .s_lookup_valid(issue),
          .s_lookup_set(c_set),
          .m_lookup_valid(array_valid[cluster]),
          .m_lookup_data(array_data[cluster*LINE_DATA_W+:LINE_DATA_W]),
          .m_lookup_corrected(array_corrected[cluster*WAYS+:WAYS]),
          .m_lookup_uncorrectable(array_uncorrectable[cluster*WAYS+:WAYS]),
          .s_update_valid(update_read_valid[cluster]),
          .s_update_set(update_read_set[cluster*SET_W+:SET_W]),
          .m_update_valid(update_result_valid[cluster]),
          .m_update_data(update_result_data[cluster*LINE_DATA_W+:LINE_DATA_W]),
          .m_update_corrected(update_result_corrected[cluster*WAYS+:WAYS]),
          .m_update_uncorrectable(update_result_uncorrectable[cluster*WAYS+:WAYS]),
          .s_write_valid(write_valid[cluster]),
          .s_write_ready(write_ready[cluster]),
          .s_write_set(write_set[cluster*SET_W+:SET_W]),
          .s_write_data(write_data[cluster*LINE_DATA_W+:LINE_DATA_W]),
          .s_write_inject(write_inject[cluster]),
          .s_write_inject_way(write_inject_way[cluster*WAY_W+:WAY_W]),
          .s_write_inject_bit(inject_bit_reg),
          .s_write_inject_double(inject_double_reg),
          .m_bank_pending(bank_pending)
      );

      wire unused_array;
      assign unused_array = ^bank_pending;
    end
  endgenerate

  // array read into the compare stage
  always @(posedge clk) begin
    t_data_reg <= array_data;
    t_corrected_reg <= array_corrected;
    t_uncorrectable_reg <= array_uncorrectable;
  end

  // compare, record and build stages
  kmr_sf_lookup_record u_record (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_reg),
      .s_lost_homes(lost_homes),
      .s_valid(t_valid_reg),
      .s_kind(t_kind_reg),
      .s_index(t_index_reg),
      .s_line(t_line_reg),
      .s_set(t_set_reg),
      .s_cam_hit(t_cam_hit_reg),
      .s_cam_pred(t_cam_pred_reg),
      .s_data(t_data_reg),
      .s_corrected(t_corrected_reg),
      .s_uncorrectable(t_uncorrectable_reg),
      .s_busy_ways(s_busy_ways),
      .s_victim_locked(victim_locked),
      .m_rec_valid(d_valid),
      .m_rec_kind(m_rec_kind),
      .m_rec_index(m_rec_index),
      .m_rec_line(m_rec_line),
      .m_rec_set(d_set),
      .m_rec_cam_hit(m_rec_cam_hit),
      .m_rec_cam_pred(m_rec_cam_pred),
      .m_rec_hit(m_rec_hit),
      .m_rec_hit_way(m_rec_hit_way),
      .m_rec_presence(m_rec_presence),
      .m_rec_state(m_rec_state),
      .m_rec_bcast_valid(m_rec_bcast_valid),
      .m_rec_bcast_way(m_rec_bcast_way),
      .m_rec_bcast_count(m_rec_bcast_count),
      .m_rec_victim_valid(m_rec_victim_valid),
      .m_rec_victim_free(m_rec_victim_free),
      .m_rec_victim_way(m_rec_victim_way),
      .m_rec_victim_line(victim_line),
      .m_rec_victim_presence(m_rec_victim_presence),
      .m_rec_victim_state(m_rec_victim_state),
      .m_rec_corrected(m_rec_corrected),
      .m_rec_uncorrectable(m_rec_uncorrectable),
      .s_dec_write_valid(s_dec_write_valid),
      .s_dec_write_way(s_dec_write_way),
      .s_dec_write_mask(s_dec_write_mask),
      .s_dec_write_value(s_dec_write_value),
      .s_dec_evict_valid(s_dec_evict_valid),
      .s_dec_evict_cluster(s_dec_evict_cluster),
      .s_dec_evict_index(s_dec_evict_index),
      .s_dec_walk_taken(s_dec_walk_taken),
      .m_build_valid(b_valid),
      .m_build_set(b_set),
      .m_build_write_valid(b_write_valid),
      .m_build_write_way(b_write_way),
      .m_build_write_mask(b_write_mask),
      .m_build_write_value(b_write_value),
      .m_build_evict_valid(b_evict_valid),
      .m_build_evict_index(b_evict_index),
      .m_build_evict_line(b_evict_line),
      .m_walk_record(walk_record),
      .m_walk_again(walk_again),
      .m_walk_later(walk_later)
  );

  assign m_rec_valid = d_valid;
  assign m_rec_set = d_set;
  assign m_rec_victim_line = victim_line;
  assign m_busy_query_valid = f_valid_reg;
  assign m_busy_query_set = f_set_reg;

  // The same-set spacing gives the transaction table time to show every hold in s_busy_ways, so
  // the hold of the build stage is not needed here.
  wire unused_stage;
  assign unused_stage = ^{array_valid, update_result_valid, s_dec_hold_valid, s_dec_hold_way};

endmodule
