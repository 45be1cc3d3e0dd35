`include "kmr_defs.vh"

module kmr_ltt (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_SOCKET_W-1:0] socket_id,

    // allocation of new requests and snoops
    output m_free_request_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_free_request_index,
    output m_free_snoop_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_free_snoop_index,
    input s_new_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_new_index,
    input [`KMR_CLUSTER_W-1:0] s_new_cluster,
    input [`KMR_CREQ_W-1:0] s_new_msg,
    input s_snoop_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_snoop_index,
    input [`KMR_LINK_W-1:0] s_snoop_link,
    input [`KMR_LMSG_W-1:0] s_snoop_msg,

    // repeated lookups
    output m_retry_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_retry_index,
    output [`KMR_LINE_W-1:0] m_retry_line,
    output [`KMR_CLUSTER_W-1:0] m_retry_cluster,
    input s_retry_taken,

    // lookup path
    input s_wake_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_wake_index,
    output m_remove_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_remove_index,
    input s_busy_query_valid,
    input [`KMR_SF_SET_W-1:0] s_busy_query_set,
    output [`KMR_CLUSTERS*`KMR_SF_WAYS-1:0] m_busy_ways,
    input s_rec_valid,
    input [1:0] s_rec_kind,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_rec_index,
    input [`KMR_LINE_W-1:0] s_rec_line,
    input s_rec_cam_hit,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_rec_cam_pred,
    input [`KMR_CLUSTERS-1:0] s_rec_hit,
    input [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] s_rec_hit_way,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_rec_presence,
    input [`KMR_CLUSTERS*`KMR_SF_ST_W-1:0] s_rec_state,
    input [`KMR_CLUSTERS-1:0] s_rec_victim_valid,
    input [`KMR_CLUSTERS-1:0] s_rec_victim_free,
    input [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] s_rec_victim_way,
    output [`KMR_CLUSTERS-1:0] m_dec_write_valid,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_dec_write_way,
    output [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] m_dec_write_mask,
    output [`KMR_CLUSTERS*`KMR_SF_DATA_W-1:0] m_dec_write_value,
    output [`KMR_CLUSTERS-1:0] m_dec_hold_valid,
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_dec_hold_way,

    // writeback buffer search result for the snoop allocated or repeated one cycle earlier
    input s_wbq_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_wbq_entry,
    input s_wbq_hit,
    input [$clog2(`KMR_WB_ENTRIES)-1:0] s_wbq_index,

    // RSP up, one message per cycle
    input s_rsp_valid,
    output s_rsp_ready,
    input [`KMR_CLUSTER_W-1:0] s_rsp_cluster,
    input [`KMR_CRSPU_W-1:0] s_rsp_msg,
    output m_rsp_error,

    // DAT up and grant beats, already written into the line buffers
    input [`KMR_CLUSTER_W-1:0] s_map_cluster,
    input [`KMR_REQID_W-1:0] s_map_reqid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_map_index,
    input s_beat_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_beat_index,
    input s_beat_number,
    input s_grant_valid,
    input [`KMR_ENTRY_W-1:0] s_grant_index,
    input [1:0] s_grant_state,
    input s_grant_err,
    input s_grant_beat,

    // snoop filter writes of completions and answers
    output m_upd_valid,
    input s_upd_space,
    input s_upd_idle,
    output [`KMR_CLUSTER_W-1:0] m_upd_cluster,
    output [`KMR_SF_SET_W-1:0] m_upd_set,
    output [`KMR_SF_WAY_W-1:0] m_upd_way,
    output [`KMR_SF_DATA_W-1:0] m_upd_mask,
    output [`KMR_SF_DATA_W-1:0] m_upd_value,

    // control egress
    output [`KMR_CLUSTERS-1:0] m_cl_snp_valid,
    input [`KMR_CLUSTERS-1:0] m_cl_snp_ready,
    output [`KMR_CLUSTERS*`KMR_CSNP_W-1:0] m_cl_snp_msg,
    output [`KMR_CLUSTERS-1:0] m_cl_rsp_valid,
    input [`KMR_CLUSTERS-1:0] m_cl_rsp_ready,
    output [`KMR_CLUSTERS*`KMR_CRSPD_W-1:0] m_cl_rsp_msg,
    output [`KMR_CLUSTERS-1:0] m_cl_done_valid,
    output [`KMR_CLUSTERS*`KMR_REQID_W-1:0] m_cl_done_reqid,
    output m_ln_rsp_valid,
    input m_ln_rsp_ready,
    output [`KMR_LINK_W-1:0] m_ln_rsp_link,
    output [`KMR_LMSG_W-1:0] m_ln_rsp_msg,
    output m_esc_valid,
    input m_esc_ready,
    output [`KMR_ENTRY_W-1:0] m_esc_index,
    output [`KMR_LINE_W-1:0] m_esc_line,
    output m_esc_unique,
    output m_ack_valid,
    input m_ack_ready,
    output [`KMR_ENTRY_W-1:0] m_ack_index,
    output m_evict_valid,
    input m_evict_ready,
    output [`KMR_LINE_W-1:0] m_evict_line,
    output m_wbsnp_valid,
    input m_wbsnp_ready,
    output [$clog2(`KMR_WB_ENTRIES)-1:0] m_wbsnp_index,
    output [`KMR_LINK_W-1:0] m_wbsnp_link,
    output [`KMR_TAG_W-1:0] m_wbsnp_tag,
    output [`KMR_TAG_W-1:0] m_wbsnp_src_tag,

    // line buffer reads for fills (port 0) and for SnpRespData and m_wb (port 1)
    input [`KMR_CLUSTERS-1:0] s_fill_space,
    output m_fill_read_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_fill_read_index,
    output m_fill_read_beat,
    output [`KMR_CLUSTER_W-1:0] m_fill_read_cluster,
    output [`KMR_CDATD_W-1:0] m_fill_read_header,
    input s_ldat_space,
    input s_wb_space,
    output m_out_read_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_out_read_index,
    output m_out_read_beat,
    output m_out_read_wb,
    output [`KMR_LINK_W-1:0] m_out_read_link,
    output [`KMR_LDAT_HDR_W-1:0] m_out_read_header,
    output [`KMR_LINE_W-1:0] m_out_read_line
);

  localparam ENTRIES = `KMR_LTT_ENTRIES;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam SNOOPS = `KMR_LTT_SNP_ENTRIES;
  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam WAYS = `KMR_SF_WAYS;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam DATA_W = `KMR_SF_DATA_W;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam LINE_W = `KMR_LINE_W;
  localparam SET_W = `KMR_SF_SET_W;
  localparam WB_W = $clog2(`KMR_WB_ENTRIES);
  localparam IDS = 1 << `KMR_REQID_W;

  localparam [DATA_W-1:0] MASK_ALL = {DATA_W{1'b1}};
  localparam [DATA_W-1:0] MASK_STATE = {2'b11, {(DATA_W - 2) {1'b0}}};

  localparam [INDEX_W-1:0] FIRST_SNOOP = REQUESTS;

  function [2:0] lowest_core;
    input [CORES-1:0] vector;
    integer position;
    begin
      lowest_core = 3'd0;
      for (position = CORES - 1; position >= 0; position = position - 1) begin
        if (vector[position]) begin
          lowest_core = position[2:0];
        end
      end
    end
  endfunction

  // entry outputs
  wire [ENTRIES-1:0] valid;
  wire [ENTRIES*3-1:0] phase;
  wire [ENTRIES-1:0] first;
  wire [ENTRIES-1:0] stale;
  wire [ENTRIES-1:0] woken;
  wire [ENTRIES*LINE_W-1:0] line;
  wire [ENTRIES*SET_W-1:0] set;
  wire [ENTRIES*`KMR_CLUSTER_W-1:0] cluster;
  wire [ENTRIES*`KMR_CORE_W-1:0] core;
  wire [ENTRIES*`KMR_REQID_W-1:0] reqid;
  wire [ENTRIES*`KMR_CREQ_OP_W-1:0] op;
  wire [ENTRIES*`KMR_LINK_W-1:0] link;
  wire [ENTRIES*`KMR_TAG_W-1:0] src_tag;
  wire [ENTRIES*`KMR_LOP_W-1:0] lop;
  wire [ENTRIES-1:0] wbq_hit;
  wire [ENTRIES*WB_W-1:0] wbq_index;
  wire [ENTRIES*CLUSTERS-1:0] hold;
  wire [ENTRIES*CLUSTERS*WAY_W-1:0] way;
  wire [ENTRIES*HOLDERS-1:0] presence;
  wire [ENTRIES*CLUSTERS-1:0] busy;
  wire [ENTRIES*HOLDERS-1:0] snoop;
  wire [ENTRIES*`KMR_CLUSTER_W-1:0] spec_cluster;
  wire [ENTRIES*`KMR_CORE_W-1:0] spec_core;
  wire [ENTRIES*`KMR_CSNP_OP_W-1:0] spec_op;
  wire [ENTRIES-1:0] blocking;
  wire [ENTRIES-1:0] end_ready;
  wire [ENTRIES-1:0] retry;
  wire [ENTRIES-1:0] rsp_pend;
  wire [ENTRIES*`KMR_CRSPD_OP_W-1:0] rsp_op;
  wire [ENTRIES*`KMR_CORE_ST_W-1:0] rsp_state;
  wire [ENTRIES-1:0] fill_ready;
  wire [ENTRIES-1:0] fill_beat;
  wire [ENTRIES*`KMR_CORE_ST_W-1:0] fill_state;
  wire [ENTRIES-1:0] fill_err;
  wire [ENTRIES-1:0] escalated;
  wire [ENTRIES-1:0] esc_pend;
  wire [ENTRIES-1:0] unique_read;
  wire [ENTRIES*2-1:0] grant_state;
  wire [ENTRIES-1:0] grant_err;
  wire [ENTRIES-1:0] ack_pend;
  wire [ENTRIES-1:0] evict_pend;
  wire [ENTRIES-1:0] done_pend;
  wire [ENTRIES-1:0] mwb_ready;
  wire [ENTRIES-1:0] mwb_beat;
  wire [ENTRIES-1:0] present;
  wire [ENTRIES-1:0] lrsp_pend;
  wire [ENTRIES-1:0] ldat_ready;
  wire [ENTRIES-1:0] ldat_beat;
  wire [ENTRIES*2-1:0] answer_state;
  wire [ENTRIES-1:0] answer_hit;
  wire [ENTRIES-1:0] wbsnp_pend;

  // decision
  wire [ENTRIES-1:0] line_match;
  wire decide;
  wire decide_successor;
  wire [2:0] d_phase;
  wire [3:0] d_waitsnp_index;
  wire [ENTRIES-1:0] d_ahead;
  wire [CLUSTERS-1:0] d_hold;
  wire [CLUSTERS*WAY_W-1:0] d_way;
  wire [HOLDERS-1:0] d_presence;
  wire [CLUSTERS-1:0] d_busy;
  wire [HOLDERS-1:0] d_snoop;
  wire [`KMR_CLUSTER_W-1:0] d_spec_cluster;
  wire [`KMR_CORE_W-1:0] d_spec_core;
  wire [`KMR_CSNP_OP_W-1:0] d_spec_op;
  wire d_fwd_after;
  wire d_escalated;
  wire d_fill_need;
  wire d_data_need;
  wire [`KMR_CORE_ST_W-1:0] d_fill_state;
  wire d_rsp_pend;
  wire d_rsp_after_wait;
  wire [`KMR_CRSPD_OP_W-1:0] d_rsp_op;
  wire [`KMR_CORE_ST_W-1:0] d_rsp_state;
  wire d_ack_wait;
  wire d_done_pend;
  wire d_wb_wait;
  wire d_present;
  wire d_evict_pend;
  wire d_answer_now;
  wire d_answer_after;
  wire [1:0] d_answer_state;
  wire d_answer_hit;
  wire d_wbsnp_pend;
  reg [CLUSTERS*WAYS-1:0] busy_ways_reg;
  reg [CLUSTERS*WAYS-1:0] busy_decide_reg;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_match
      assign line_match[entry] = valid[entry] & (line[entry*LINE_W+:LINE_W] == s_rec_line);
    end
  endgenerate

  kmr_engine_decide #(
      .ENTRIES(ENTRIES)
  ) u_decide (
      .socket_id(socket_id),
      .s_rec_valid(s_rec_valid),
      .s_rec_kind(s_rec_kind),
      .s_rec_index(s_rec_index),
      .s_rec_line(s_rec_line),
      .s_rec_cam_hit(s_rec_cam_hit),
      .s_rec_hit(s_rec_hit),
      .s_rec_hit_way(s_rec_hit_way),
      .s_rec_presence(s_rec_presence),
      .s_rec_state(s_rec_state),
      .s_rec_victim_valid(s_rec_victim_valid),
      .s_rec_victim_free(s_rec_victim_free),
      .s_rec_victim_way(s_rec_victim_way),
      .s_first(first[s_rec_index]),
      .s_stale(stale[s_rec_index]),
      .s_cluster(cluster[s_rec_index*`KMR_CLUSTER_W+:`KMR_CLUSTER_W]),
      .s_core(core[s_rec_index*`KMR_CORE_W+:`KMR_CORE_W]),
      .s_op(op[s_rec_index*`KMR_CREQ_OP_W+:`KMR_CREQ_OP_W]),
      .s_lop(lop[s_rec_index*`KMR_LOP_W+:`KMR_LOP_W]),
      .s_wbq_hit(wbq_hit[s_rec_index]),
      .s_line_match(line_match),
      .s_blocking(blocking),
      .s_busy_ways(busy_decide_reg),
      .m_write_valid(m_dec_write_valid),
      .m_write_way(m_dec_write_way),
      .m_write_mask(m_dec_write_mask),
      .m_write_value(m_dec_write_value),
      .m_hold_valid(m_dec_hold_valid),
      .m_decide(decide),
      .m_successor(decide_successor),
      .m_phase(d_phase),
      .m_waitsnp_index(d_waitsnp_index),
      .m_ahead(d_ahead),
      .m_hold(d_hold),
      .m_way(d_way),
      .m_presence(d_presence),
      .m_busy(d_busy),
      .m_snoop(d_snoop),
      .m_spec_cluster(d_spec_cluster),
      .m_spec_core(d_spec_core),
      .m_spec_op(d_spec_op),
      .m_fwd_after(d_fwd_after),
      .m_escalated(d_escalated),
      .m_fill_need(d_fill_need),
      .m_data_need(d_data_need),
      .m_fill_state(d_fill_state),
      .m_rsp_pend(d_rsp_pend),
      .m_rsp_after_wait(d_rsp_after_wait),
      .m_rsp_op(d_rsp_op),
      .m_rsp_state(d_rsp_state),
      .m_ack_wait(d_ack_wait),
      .m_done_pend(d_done_pend),
      .m_wb_wait(d_wb_wait),
      .m_present(d_present),
      .m_evict_pend(d_evict_pend),
      .m_answer_now(d_answer_now),
      .m_answer_after(d_answer_after),
      .m_answer_state(d_answer_state),
      .m_answer_hit(d_answer_hit),
      .m_wbsnp_pend(d_wbsnp_pend)
  );

  assign m_dec_hold_way = d_way;

  // request id map of each port
  reg [INDEX_W-1:0] map_reg[0:CLUSTERS*IDS-1];

  always @(posedge clk) begin
    if (s_new_valid) begin
      map_reg[{s_new_cluster, s_new_msg[`KMR_CREQ_REQID]}] <= s_new_index;
    end
  end

  assign m_map_index = map_reg[{s_map_cluster, s_map_reqid}];

  // RSP up decode
  wire [`KMR_CRSPU_OP_W-1:0] rsp_op_in;
  wire rsp_is_answer;
  wire [INDEX_W-1:0] rsp_index;
  wire rsp_bad;
  wire rsp_take;

  assign rsp_op_in = s_rsp_msg[`KMR_CRSPU_OP];
  assign rsp_is_answer = rsp_op_in <= `KMR_OP_SNP_RESP_FWDED;
  assign rsp_index = rsp_is_answer ? s_rsp_msg[INDEX_W-1:0]
      : map_reg[{s_rsp_cluster, s_rsp_msg[`KMR_REQID_W-1:0]}];
  assign rsp_bad = rsp_is_answer & (s_rsp_msg[8:7] != slice_id) | (rsp_op_in > `KMR_OP_WB_DATA)
      | ~valid[rsp_index];
  assign s_rsp_ready = s_upd_space;
  assign rsp_take = s_rsp_valid & s_rsp_ready & ~rsp_bad;
  assign m_rsp_error = s_rsp_valid & s_rsp_ready & rsp_bad;

  wire answer_event;
  wire compack_event;
  wire wbhdr_event;
  wire [`KMR_CLUSTER_W-1:0] answer_cluster;
  wire [`KMR_CORE_W-1:0] answer_core;
  wire [`KMR_CORE_ST_W-1:0] answer_new_state;

  assign answer_event = rsp_take & rsp_is_answer;
  assign compack_event = rsp_take & (rsp_op_in == `KMR_OP_COMP_ACK);
  assign wbhdr_event = rsp_take & (rsp_op_in == `KMR_OP_WB_DATA);
  assign answer_cluster = s_rsp_cluster;
  assign answer_core = s_rsp_msg[`KMR_CRSPU_CORE];
  assign answer_new_state = s_rsp_msg[`KMR_CRSPU_STATE];

  // snoop filter write of the event
  wire [CLUSTERS*WAY_W-1:0] event_way;
  wire [HOLDERS-1:0] event_presence;
  wire [CLUSTERS-1:0] event_busy;
  wire [LINE_W-1:0] event_line;
  wire [`KMR_CLUSTER_W-1:0] event_cluster;
  wire [`KMR_CORE_W-1:0] event_core;
  wire event_request;
  wire [CORES-1:0] answer_presence;
  wire [CORES-1:0] answer_left;
  wire [CORES-1:0] answer_bit;
  wire [CORES-1:0] requester_bit;

  assign event_way = way[rsp_index*CLUSTERS*WAY_W+:CLUSTERS*WAY_W];
  assign event_presence = presence[rsp_index*HOLDERS+:HOLDERS];
  assign event_busy = busy[rsp_index*CLUSTERS+:CLUSTERS];
  assign event_line = line[rsp_index*LINE_W+:LINE_W];
  assign event_cluster = cluster[rsp_index*`KMR_CLUSTER_W+:`KMR_CLUSTER_W];
  assign event_core = core[rsp_index*`KMR_CORE_W+:`KMR_CORE_W];
  assign event_request = rsp_index < REQUESTS;
  assign answer_bit = {{(CORES - 1) {1'b0}}, 1'b1} << answer_core;
  assign requester_bit = {{(CORES - 1) {1'b0}}, 1'b1} << event_core;
  assign answer_presence = event_presence[answer_cluster*CORES+:CORES];
  assign answer_left = answer_presence & ~answer_bit;

  reg upd_valid;
  reg [`KMR_CLUSTER_W-1:0] upd_cluster;
  reg [WAY_W-1:0] upd_way;
  reg [DATA_W-1:0] upd_mask;
  reg [DATA_W-1:0] upd_value;

  always @* begin
    upd_valid = 1'b0;
    upd_cluster = answer_cluster;
    upd_way = event_way[answer_cluster*WAY_W+:WAY_W];
    upd_mask = {{(DATA_W - 35) {1'b0}}, answer_bit, 27'd0};
    upd_value = {DATA_W{1'b0}};
    if (answer_event) begin
      if (answer_new_state == `KMR_CORE_I) begin
        upd_valid = |(answer_presence & answer_bit);
        if (~|answer_left & ~event_busy[answer_cluster]
            & ~(event_request & (answer_cluster == event_cluster))) begin
          upd_mask = MASK_ALL;
        end
      end else if (~event_request & (lop[rsp_index*`KMR_LOP_W+:`KMR_LOP_W]
                   == `KMR_LOP_SNP_SHARED)) begin
        upd_valid = 1'b1;
        upd_mask  = MASK_STATE;
        upd_value = {`KMR_SF_ST_S, {(DATA_W - 2) {1'b0}}};
      end
    end
    if (compack_event) begin
      upd_cluster = event_cluster;
      upd_way = event_way[event_cluster*WAY_W+:WAY_W];
      if (escalated[rsp_index]) begin
        upd_valid = 1'b1;
        upd_mask  = MASK_ALL;
        if (!grant_err[rsp_index]) begin
          upd_value = {
            grant_state[rsp_index*2+:2] == `KMR_LST_O ? `KMR_SF_ST_O : `KMR_SF_ST_S,
            requester_bit,
            event_line[LINE_W-1:LINE_W-`KMR_SF_TAG_W]
          };
        end
      end else begin
        upd_valid = ~fill_err[rsp_index];
        upd_mask  = {{(DATA_W - 35) {1'b0}}, requester_bit, 27'd0};
        upd_value = {{(DATA_W - 35) {1'b0}}, requester_bit, 27'd0};
      end
    end
    if (wbhdr_event) begin
      upd_cluster = event_cluster;
      upd_way = event_way[event_cluster*WAY_W+:WAY_W];
      upd_valid = present[rsp_index] & ~s_rsp_msg[`KMR_CRSPU_CANCEL];
      if (event_presence[event_cluster*CORES+:CORES] == requester_bit) begin
        upd_mask = MASK_ALL;
      end else begin
        upd_mask = {{(DATA_W - 35) {1'b0}}, requester_bit, 27'd0};
      end
    end
  end

  assign m_upd_valid = upd_valid;
  assign m_upd_cluster = upd_cluster;
  assign m_upd_set = `KMR_SF_SET_OF(event_line);
  assign m_upd_way = upd_way;
  assign m_upd_mask = upd_mask;
  assign m_upd_value = upd_value;

  // picks
  wire [ENTRIES-1:0] free_vector;
  reg [INDEX_W-1:0] free_request;
  reg [INDEX_W-1:0] free_snoop;
  integer scan;

  assign free_vector = ~valid;

  always @* begin
    free_request = {INDEX_W{1'b0}};
    free_snoop   = FIRST_SNOOP;
    for (scan = REQUESTS - 1; scan >= 0; scan = scan - 1) begin
      if (free_vector[scan]) begin
        free_request = scan[INDEX_W-1:0];
      end
    end
    for (scan = REQUESTS + SNOOPS - 1; scan >= REQUESTS; scan = scan - 1) begin
      if (free_vector[scan]) begin
        free_snoop = scan[INDEX_W-1:0];
      end
    end
  end

  assign m_free_request_valid = |free_vector[REQUESTS-1:0];
  assign m_free_request_index = free_request;
  assign m_free_snoop_valid   = |free_vector[REQUESTS+:SNOOPS];
  assign m_free_snoop_index   = free_snoop;

  // repeated lookups
  wire retry_any;
  wire [ENTRIES-1:0] retry_grant;
  wire [INDEX_W-1:0] retry_index;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_retry_arb (
      .clk(clk),
      .rst(rst),
      .s_request(retry),
      .s_accept(s_retry_taken),
      .m_valid(retry_any),
      .m_grant(retry_grant),
      .m_index(retry_index)
  );

  assign m_retry_valid = retry_any;
  assign m_retry_index = retry_index;
  assign m_retry_line = line[retry_index*LINE_W+:LINE_W];
  assign m_retry_cluster = cluster[retry_index*`KMR_CLUSTER_W+:`KMR_CLUSTER_W];

  // End of operations, one per cycle through the cam. An operation ends only when its snoop filter
  // writes have reached the update path, where the lookup of a woken successor can see them.
  wire end_any;
  wire [ENTRIES-1:0] end_grant;
  wire [INDEX_W-1:0] end_index;
  wire snoop_end;
  wire set_free;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_end_arb (
      .clk(clk),
      .rst(rst),
      .s_request(end_ready & {ENTRIES{s_upd_idle & ~upd_valid}}),
      .s_accept(end_any),
      .m_valid(end_any),
      .m_grant(end_grant),
      .m_index(end_index)
  );

  assign m_remove_valid = end_any;
  assign m_remove_index = end_index;
  assign snoop_end = end_any & (end_index >= REQUESTS) & (end_index < REQUESTS + SNOOPS);
  assign set_free = end_any & |hold[end_index*CLUSTERS+:CLUSTERS];

  // busy ways of the queried set, and their copy for the decision stage
  reg [CLUSTERS*WAYS-1:0] busy_ways;
  integer busy_entry;
  integer busy_cluster;

  always @* begin
    busy_ways = {CLUSTERS * WAYS{1'b0}};
    for (busy_entry = 0; busy_entry < ENTRIES; busy_entry = busy_entry + 1) begin
      for (busy_cluster = 0; busy_cluster < CLUSTERS; busy_cluster = busy_cluster + 1) begin
        if (hold[busy_entry*CLUSTERS+busy_cluster]
            & (set[busy_entry*SET_W+:SET_W] == s_busy_query_set)) begin
          busy_ways[busy_cluster*WAYS+{27'd0, way[(busy_entry*CLUSTERS+busy_cluster)*WAY_W+:WAY_W]}] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_ways_reg   <= {CLUSTERS * WAYS{1'b0}};
      busy_decide_reg <= {CLUSTERS * WAYS{1'b0}};
    end else begin
      busy_ways_reg   <= s_busy_query_valid ? busy_ways : {CLUSTERS * WAYS{1'b0}};
      busy_decide_reg <= busy_ways_reg;
    end
  end

  assign m_busy_ways = busy_ways_reg;

  // cluster snoops
  wire [CLUSTERS*ENTRIES-1:0] snp_grant;
  wire [CLUSTERS-1:0] snp_any;
  wire [CLUSTERS*INDEX_W-1:0] snp_index;
  wire [CLUSTERS-1:0] snp_load;
  wire [CLUSTERS*`KMR_CORE_W-1:0] snp_core;
  reg [CLUSTERS-1:0] snp_valid_reg;
  reg [CLUSTERS*`KMR_CSNP_W-1:0] snp_msg_reg;

  // completions and done
  wire [CLUSTERS-1:0] rsp_any;
  wire [CLUSTERS*INDEX_W-1:0] rsp_index_pick;
  wire [CLUSTERS-1:0] rsp_load;
  reg [CLUSTERS-1:0] rsp_valid_reg;
  reg [CLUSTERS*`KMR_CRSPD_W-1:0] rsp_msg_reg;
  wire [CLUSTERS-1:0] done_any;
  wire [CLUSTERS*INDEX_W-1:0] done_index;
  reg [CLUSTERS-1:0] done_valid_reg;
  reg [CLUSTERS*`KMR_REQID_W-1:0] done_reqid_reg;

  genvar port;
  generate
    for (port = 0; port < CLUSTERS; port = port + 1) begin : g_port
      wire [ENTRIES-1:0] snp_request;
      wire [ENTRIES-1:0] rsp_request;
      wire [ENTRIES-1:0] done_request;
      wire [ENTRIES-1:0] rsp_grant;
      wire [ENTRIES-1:0] done_grant;
      wire [INDEX_W-1:0] pick;
      wire [CORES-1:0] targets;
      wire [`KMR_CORE_W-1:0] target;
      wire forwarding;
      wire special;
      wire [`KMR_CSNP_OP_W-1:0] snoop_op;
      wire [INDEX_W-1:0] rsp_pick;
      wire [INDEX_W-1:0] done_pick;
      genvar candidate;

      for (candidate = 0; candidate < ENTRIES; candidate = candidate + 1) begin : g_candidate
        assign snp_request[candidate] = |snoop[candidate*HOLDERS+port*CORES+:CORES];
        assign rsp_request[candidate] = rsp_pend[candidate]
            & (cluster[candidate*`KMR_CLUSTER_W+:`KMR_CLUSTER_W] == port);
        assign done_request[candidate] = done_pend[candidate]
            & (cluster[candidate*`KMR_CLUSTER_W+:`KMR_CLUSTER_W] == port);
      end

      kmr_rr_arb #(
          .N(ENTRIES)
      ) u_snp_arb (
          .clk(clk),
          .rst(rst),
          .s_request(snp_request),
          .s_accept(snp_load[port]),
          .m_valid(snp_any[port]),
          .m_grant(snp_grant[port*ENTRIES+:ENTRIES]),
          .m_index(snp_index[port*INDEX_W+:INDEX_W])
      );

      assign pick = snp_index[port*INDEX_W+:INDEX_W];
      assign targets = snoop[pick*HOLDERS+port*CORES+:CORES];
      assign target = lowest_core(targets);
      assign special = (spec_cluster[pick*`KMR_CLUSTER_W+:`KMR_CLUSTER_W] == port)
          & (spec_core[pick*`KMR_CORE_W+:`KMR_CORE_W] == target);
      assign snoop_op = special ? spec_op[pick*`KMR_CSNP_OP_W+:`KMR_CSNP_OP_W] : `KMR_OP_SNP_INV;
      assign forwarding = (snoop_op == `KMR_OP_SNP_FWD_SHARED)
          | (snoop_op == `KMR_OP_SNP_FWD_UNIQUE);
      assign snp_load[port] = snp_any[port] & (~snp_valid_reg[port] | m_cl_snp_ready[port]);
      assign snp_core[port*`KMR_CORE_W+:`KMR_CORE_W] = target;

      always @(posedge clk) begin
        if (rst) begin
          snp_valid_reg[port] <= 1'b0;
        end else if (snp_load[port]) begin
          snp_valid_reg[port] <= 1'b1;
        end else if (m_cl_snp_ready[port]) begin
          snp_valid_reg[port] <= 1'b0;
        end
        if (snp_load[port]) begin
          snp_msg_reg[port*`KMR_CSNP_W+:`KMR_CSNP_W] <= {
            snoop_op,
            target,
            forwarding ? core[pick*`KMR_CORE_W+:`KMR_CORE_W] : {`KMR_CORE_W{1'b0}},
            forwarding ? reqid[pick*`KMR_REQID_W+:`KMR_REQID_W] : {`KMR_REQID_W{1'b0}},
            slice_id,
            pick,
            line[pick*LINE_W+:LINE_W]
          };
        end
      end

      kmr_rr_arb #(
          .N(ENTRIES)
      ) u_rsp_arb (
          .clk(clk),
          .rst(rst),
          .s_request(rsp_request),
          .s_accept(rsp_load[port]),
          .m_valid(rsp_any[port]),
          .m_grant(rsp_grant),
          .m_index(rsp_pick)
      );

      assign rsp_load[port] = rsp_any[port] & (~rsp_valid_reg[port] | m_cl_rsp_ready[port]);
      assign rsp_index_pick[port*INDEX_W+:INDEX_W] = rsp_pick;

      always @(posedge clk) begin
        if (rst) begin
          rsp_valid_reg[port] <= 1'b0;
        end else if (rsp_load[port]) begin
          rsp_valid_reg[port] <= 1'b1;
        end else if (m_cl_rsp_ready[port]) begin
          rsp_valid_reg[port] <= 1'b0;
        end
        if (rsp_load[port]) begin
          rsp_msg_reg[port*`KMR_CRSPD_W+:`KMR_CRSPD_W] <= {
            rsp_op[rsp_pick*`KMR_CRSPD_OP_W+:`KMR_CRSPD_OP_W],
            1'b0,
            rsp_state[rsp_pick*`KMR_CORE_ST_W+:`KMR_CORE_ST_W],
            core[rsp_pick*`KMR_CORE_W+:`KMR_CORE_W],
            reqid[rsp_pick*`KMR_REQID_W+:`KMR_REQID_W]
          };
        end
      end

      kmr_rr_arb #(
          .N(ENTRIES)
      ) u_done_arb (
          .clk(clk),
          .rst(rst),
          .s_request(done_request),
          .s_accept(done_any[port]),
          .m_valid(done_any[port]),
          .m_grant(done_grant),
          .m_index(done_pick)
      );

      assign done_index[port*INDEX_W+:INDEX_W] = done_pick;

      always @(posedge clk) begin
        if (rst) begin
          done_valid_reg[port] <= 1'b0;
        end else begin
          done_valid_reg[port] <= done_any[port];
        end
        done_reqid_reg[port*`KMR_REQID_W+:`KMR_REQID_W] <=
            reqid[done_pick*`KMR_REQID_W+:`KMR_REQID_W];
      end

      wire unused_port;
      assign unused_port = ^{rsp_grant, done_grant};
    end
  endgenerate

  assign m_cl_snp_valid = snp_valid_reg;
  assign m_cl_snp_msg = snp_msg_reg;
  assign m_cl_rsp_valid = rsp_valid_reg;
  assign m_cl_rsp_msg = rsp_msg_reg;
  assign m_cl_done_valid = done_valid_reg;
  assign m_cl_done_reqid = done_reqid_reg;

  // single streams toward the remote side and the link
  wire esc_any;
  wire [ENTRIES-1:0] esc_grant;
  wire [INDEX_W-1:0] esc_pick;
  wire esc_load;
  reg esc_valid_reg;
  reg [`KMR_ENTRY_W-1:0] esc_index_reg;
  reg [LINE_W-1:0] esc_line_reg;
  reg esc_unique_reg;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_esc_arb (
      .clk(clk),
      .rst(rst),
      .s_request(esc_pend),
      .s_accept(esc_load),
      .m_valid(esc_any),
      .m_grant(esc_grant),
      .m_index(esc_pick)
  );

  assign esc_load = esc_any & (~esc_valid_reg | m_esc_ready);

  always @(posedge clk) begin
    if (rst) begin
      esc_valid_reg <= 1'b0;
    end else if (esc_load) begin
      esc_valid_reg <= 1'b1;
    end else if (m_esc_ready) begin
      esc_valid_reg <= 1'b0;
    end
    if (esc_load) begin
      esc_index_reg  <= esc_pick[`KMR_ENTRY_W-1:0];
      esc_line_reg   <= line[esc_pick*LINE_W+:LINE_W];
      esc_unique_reg <= unique_read[esc_pick];
    end
  end

  assign m_esc_valid  = esc_valid_reg;
  assign m_esc_index  = esc_index_reg;
  assign m_esc_line   = esc_line_reg;
  assign m_esc_unique = esc_unique_reg;

  wire ack_any;
  wire [ENTRIES-1:0] ack_grant;
  wire [INDEX_W-1:0] ack_pick;
  wire ack_load;
  reg ack_valid_reg;
  reg [`KMR_ENTRY_W-1:0] ack_index_reg;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_ack_arb (
      .clk(clk),
      .rst(rst),
      .s_request(ack_pend),
      .s_accept(ack_load),
      .m_valid(ack_any),
      .m_grant(ack_grant),
      .m_index(ack_pick)
  );

  assign ack_load = ack_any & (~ack_valid_reg | m_ack_ready);

  always @(posedge clk) begin
    if (rst) begin
      ack_valid_reg <= 1'b0;
    end else if (ack_load) begin
      ack_valid_reg <= 1'b1;
    end else if (m_ack_ready) begin
      ack_valid_reg <= 1'b0;
    end
    if (ack_load) begin
      ack_index_reg <= ack_pick[`KMR_ENTRY_W-1:0];
    end
  end

  assign m_ack_valid = ack_valid_reg;
  assign m_ack_index = ack_index_reg;

  wire evict_any;
  wire [ENTRIES-1:0] evict_grant;
  wire [INDEX_W-1:0] evict_pick;
  wire evict_load;
  reg evict_valid_reg;
  reg [LINE_W-1:0] evict_line_reg;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_evict_arb (
      .clk(clk),
      .rst(rst),
      .s_request(evict_pend),
      .s_accept(evict_load),
      .m_valid(evict_any),
      .m_grant(evict_grant),
      .m_index(evict_pick)
  );

  assign evict_load = evict_any & (~evict_valid_reg | m_evict_ready);

  always @(posedge clk) begin
    if (rst) begin
      evict_valid_reg <= 1'b0;
    end else if (evict_load) begin
      evict_valid_reg <= 1'b1;
    end else if (m_evict_ready) begin
      evict_valid_reg <= 1'b0;
    end
    if (evict_load) begin
      evict_line_reg <= line[evict_pick*LINE_W+:LINE_W];
    end
  end

  assign m_evict_valid = evict_valid_reg;
  assign m_evict_line  = evict_line_reg;

  wire wbsnp_any;
  wire [ENTRIES-1:0] wbsnp_grant;
  wire [INDEX_W-1:0] wbsnp_pick;
  wire wbsnp_load;
  reg wbsnp_valid_reg;
  reg [WB_W-1:0] wbsnp_index_reg;
  reg [`KMR_LINK_W-1:0] wbsnp_link_reg;
  reg [`KMR_TAG_W-1:0] wbsnp_tag_reg;
  reg [`KMR_TAG_W-1:0] wbsnp_src_tag_reg;
  wire [INDEX_W-1:0] wbsnp_handler;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_wbsnp_arb (
      .clk(clk),
      .rst(rst),
      .s_request(wbsnp_pend),
      .s_accept(wbsnp_load),
      .m_valid(wbsnp_any),
      .m_grant(wbsnp_grant),
      .m_index(wbsnp_pick)
  );

  assign wbsnp_load = wbsnp_any & (~wbsnp_valid_reg | m_wbsnp_ready);
  assign wbsnp_handler = wbsnp_pick - FIRST_SNOOP;

  always @(posedge clk) begin
    if (rst) begin
      wbsnp_valid_reg <= 1'b0;
    end else if (wbsnp_load) begin
      wbsnp_valid_reg <= 1'b1;
    end else if (m_wbsnp_ready) begin
      wbsnp_valid_reg <= 1'b0;
    end
    if (wbsnp_load) begin
      wbsnp_index_reg <= wbq_index[wbsnp_pick*WB_W+:WB_W];
      wbsnp_link_reg <= link[wbsnp_pick*`KMR_LINK_W+:`KMR_LINK_W];
      wbsnp_tag_reg <= src_tag[wbsnp_pick*`KMR_TAG_W+:`KMR_TAG_W];
      wbsnp_src_tag_reg <= {slice_id, wbsnp_handler[5:0]};
    end
  end

  assign m_wbsnp_valid = wbsnp_valid_reg;
  assign m_wbsnp_index = wbsnp_index_reg;
  assign m_wbsnp_link = wbsnp_link_reg;
  assign m_wbsnp_tag = wbsnp_tag_reg;
  assign m_wbsnp_src_tag = wbsnp_src_tag_reg;

  wire lrsp_any;
  wire [ENTRIES-1:0] lrsp_grant;
  wire [INDEX_W-1:0] lrsp_pick;
  wire lrsp_load;
  reg lrsp_valid_reg;
  reg [`KMR_LINK_W-1:0] lrsp_link_reg;
  reg [`KMR_LMSG_W-1:0] lrsp_msg_reg;
  wire [INDEX_W-1:0] lrsp_handler;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_lrsp_arb (
      .clk(clk),
      .rst(rst),
      .s_request(lrsp_pend),
      .s_accept(lrsp_load),
      .m_valid(lrsp_any),
      .m_grant(lrsp_grant),
      .m_index(lrsp_pick)
  );

  assign lrsp_load = lrsp_any & (~lrsp_valid_reg | m_ln_rsp_ready);
  assign lrsp_handler = lrsp_pick - FIRST_SNOOP;

  always @(posedge clk) begin
    if (rst) begin
      lrsp_valid_reg <= 1'b0;
    end else if (lrsp_load) begin
      lrsp_valid_reg <= 1'b1;
    end else if (m_ln_rsp_ready) begin
      lrsp_valid_reg <= 1'b0;
    end
    if (lrsp_load) begin
      lrsp_link_reg <= link[lrsp_pick*`KMR_LINK_W+:`KMR_LINK_W];
      lrsp_msg_reg <= {
        answer_hit[lrsp_pick],
        1'b0,
        answer_state[lrsp_pick*2+:2],
        `KMR_LOP_SNP_RESP,
        slice_id,
        lrsp_handler[5:0],
        src_tag[lrsp_pick*`KMR_TAG_W+:`KMR_TAG_W],
        line[lrsp_pick*LINE_W+:LINE_W]
      };
    end
  end

  assign m_ln_rsp_valid = lrsp_valid_reg;
  assign m_ln_rsp_link  = lrsp_link_reg;
  assign m_ln_rsp_msg   = lrsp_msg_reg;

  // fill beats, one read per cycle for all four ports
  wire [ENTRIES-1:0] fill_request;
  wire fill_any;
  wire [ENTRIES-1:0] fill_grant;
  wire [INDEX_W-1:0] fill_pick;
  wire [`KMR_CLUSTER_W-1:0] fill_cluster;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_fill
      assign fill_request[entry] = fill_ready[entry]
          & s_fill_space[cluster[entry*`KMR_CLUSTER_W+:`KMR_CLUSTER_W]];
    end
  endgenerate

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_fill_arb (
      .clk(clk),
      .rst(rst),
      .s_request(fill_request),
      .s_accept(fill_any),
      .m_valid(fill_any),
      .m_grant(fill_grant),
      .m_index(fill_pick)
  );

  assign fill_cluster = cluster[fill_pick*`KMR_CLUSTER_W+:`KMR_CLUSTER_W];
  assign m_fill_read_valid = fill_any;
  assign m_fill_read_index = fill_pick;
  assign m_fill_read_beat = fill_beat[fill_pick];
  assign m_fill_read_cluster = fill_cluster;
  assign m_fill_read_header = {
    core[fill_pick*`KMR_CORE_W+:`KMR_CORE_W],
    reqid[fill_pick*`KMR_REQID_W+:`KMR_REQID_W],
    fill_err[fill_pick] ? `KMR_CORE_I : fill_state[fill_pick*`KMR_CORE_ST_W+:`KMR_CORE_ST_W],
    fill_err[fill_pick],
    fill_beat[fill_pick],
    fill_err[fill_pick],
    {`KMR_BEAT_W{1'b0}}
  };

  // SnpRespData beats and writebacks share the second read port; the two beats of a writeback go
  // back to back because the writeback buffer allocates on beat 0
  wire [ENTRIES-1:0] out_request;
  wire out_any;
  wire [ENTRIES-1:0] out_grant;
  wire [INDEX_W-1:0] out_pick;
  wire out_is_wb;
  wire out_take;
  reg wb_lock_reg;
  reg [INDEX_W-1:0] wb_lock_index_reg;
  wire [INDEX_W-1:0] out_index;
  wire [INDEX_W-1:0] out_handler;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_out
      assign out_request[entry] = ldat_ready[entry] & s_ldat_space
          | mwb_ready[entry] & ~mwb_beat[entry] & s_wb_space;
    end
  endgenerate

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_out_arb (
      .clk(clk),
      .rst(rst),
      .s_request(out_request & {ENTRIES{~wb_lock_reg}}),
      .s_accept(out_take),
      .m_valid(out_any),
      .m_grant(out_grant),
      .m_index(out_pick)
  );

  assign out_index = wb_lock_reg ? wb_lock_index_reg : out_pick;
  assign out_is_wb = wb_lock_reg | mwb_ready[out_pick];
  assign out_take = wb_lock_reg | out_any;
  assign out_handler = out_index - FIRST_SNOOP;

  always @(posedge clk) begin
    if (rst) begin
      wb_lock_reg <= 1'b0;
    end else begin
      wb_lock_reg <= ~wb_lock_reg & out_any & mwb_ready[out_pick];
    end
    wb_lock_index_reg <= out_pick;
  end

  assign m_out_read_valid = out_take;
  assign m_out_read_index = out_index;
  assign m_out_read_beat = out_is_wb ? wb_lock_reg : ldat_beat[out_index];
  assign m_out_read_wb = out_is_wb;
  assign m_out_read_link = link[out_index*`KMR_LINK_W+:`KMR_LINK_W];
  assign m_out_read_line = line[out_index*LINE_W+:LINE_W];
  assign m_out_read_header = {
    1'b0,
    m_out_read_beat,
    1'b0,
    1'b0,
    `KMR_LST_I,
    `KMR_LOP_SNP_RESP_DATA,
    slice_id,
    out_handler[5:0],
    src_tag[out_index*`KMR_TAG_W+:`KMR_TAG_W]
  };

  // entries
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      wire [CLUSTERS-1:0] sent;
      wire is_new;
      wire is_snoop_alloc;
      genvar sent_port;

      for (sent_port = 0; sent_port < CLUSTERS; sent_port = sent_port + 1) begin : g_sent
        assign sent[sent_port] = snp_load[sent_port]
            & (snp_index[sent_port*INDEX_W+:INDEX_W] == entry);
      end

      assign is_new = s_new_valid & (s_new_index == entry);
      assign is_snoop_alloc = s_snoop_valid & (s_snoop_index == entry);

      kmr_ltt_entry #(
          .SNOOP  ((entry >= REQUESTS) && (entry < REQUESTS + SNOOPS)),
          .ENTRIES(ENTRIES)
      ) u_entry (
          .clk(clk),
          .rst(rst),
          .s_alloc(is_new | is_snoop_alloc),
          .s_alloc_line(is_new ? s_new_msg[`KMR_CREQ_LINE] : s_snoop_msg[`KMR_LMSG_LINE]),
          .s_alloc_cluster(s_new_cluster),
          .s_alloc_core(s_new_msg[`KMR_CREQ_CORE]),
          .s_alloc_reqid(s_new_msg[`KMR_CREQ_REQID]),
          .s_alloc_op(s_new_msg[`KMR_CREQ_OP]),
          .s_alloc_link(s_snoop_link),
          .s_alloc_src_tag(s_snoop_msg[`KMR_LMSG_SRC_TAG]),
          .s_alloc_lop(s_snoop_msg[`KMR_LMSG_OP]),
          .s_issue(s_retry_taken & (retry_index == entry)),
          .s_wake(s_wake_valid & (s_wake_index == entry)),
          .s_successor(decide_successor & (s_rec_cam_pred == entry)),
          .s_snoop_end_valid(snoop_end),
          .s_snoop_end_index(end_index[3:0]),
          .s_set_free_valid(set_free),
          .s_set_free_set(set[end_index*SET_W+:SET_W]),
          .s_blocking(blocking),
          .s_ended(end_grant & {ENTRIES{end_any}}),
          .s_line_end_valid(end_any),
          .s_line_end_line(line[end_index*LINE_W+:LINE_W]),
          .s_decide(decide & (s_rec_index == entry)),
          .d_phase(d_phase),
          .d_waitsnp_index(d_waitsnp_index),
          .d_ahead(d_ahead),
          .d_hold(d_hold),
          .d_way(d_way),
          .d_presence(d_presence),
          .d_busy(d_busy),
          .d_snoop(d_snoop),
          .d_spec_cluster(d_spec_cluster),
          .d_spec_core(d_spec_core),
          .d_spec_op(d_spec_op),
          .d_fwd_after(d_fwd_after),
          .d_escalated(d_escalated),
          .d_fill_need(d_fill_need),
          .d_data_need(d_data_need),
          .d_fill_state(d_fill_state),
          .d_rsp_pend(d_rsp_pend),
          .d_rsp_after_wait(d_rsp_after_wait),
          .d_rsp_op(d_rsp_op),
          .d_rsp_state(d_rsp_state),
          .d_ack_wait(d_ack_wait),
          .d_done_pend(d_done_pend),
          .d_wb_wait(d_wb_wait),
          .d_present(d_present),
          .d_evict_pend(d_evict_pend),
          .d_answer_now(d_answer_now),
          .d_answer_after(d_answer_after),
          .d_answer_state(d_answer_state),
          .d_answer_hit(d_answer_hit),
          .d_wbsnp_pend(d_wbsnp_pend),
          .s_wbq_valid(s_wbq_valid & (s_wbq_entry == entry)),
          .s_wbq_hit(s_wbq_hit),
          .s_wbq_index(s_wbq_index),
          .s_answer(answer_event & (rsp_index == entry)),
          .s_answer_cluster(answer_cluster),
          .s_answer_core(answer_core),
          .s_answer_op(rsp_op_in),
          .s_answer_state(answer_new_state),
          .s_answer_dirty(s_rsp_msg[`KMR_CRSPU_DIRTY]),
          .s_compack(compack_event & (rsp_index == entry)),
          .s_wbhdr(wbhdr_event & (rsp_index == entry)),
          .s_wbhdr_cancel(s_rsp_msg[`KMR_CRSPU_CANCEL]),
          .s_beat(s_beat_valid & (s_beat_index == entry)),
          .s_beat_index(s_beat_number),
          .s_grant(s_grant_valid & ({1'b0, s_grant_index} == entry)),
          .s_grant_beat(s_grant_beat),
          .s_grant_state(s_grant_state),
          .s_grant_err(s_grant_err),
          .s_snp_sent(sent),
          .s_snp_sent_core(snp_core),
          .s_rsp_sent(|(rsp_load & {
            rsp_index_pick[3*INDEX_W+:INDEX_W] == entry,
            rsp_index_pick[2*INDEX_W+:INDEX_W] == entry,
            rsp_index_pick[1*INDEX_W+:INDEX_W] == entry,
            rsp_index_pick[0*INDEX_W+:INDEX_W] == entry
          })),
          .s_fill_sent(fill_any & (fill_pick == entry)),
          .s_mwb_sent(out_take & out_is_wb & (out_index == entry)),
          .s_ldat_sent(out_take & ~out_is_wb & (out_index == entry)),
          .s_lrsp_sent(lrsp_load & (lrsp_pick == entry)),
          .s_esc_sent(esc_load & (esc_pick == entry)),
          .s_ack_sent(ack_load & (ack_pick == entry)),
          .s_evict_sent(evict_load & (evict_pick == entry)),
          .s_wbsnp_sent(wbsnp_load & (wbsnp_pick == entry)),
          .s_done_sent(|(done_any & {
            done_index[3*INDEX_W+:INDEX_W] == entry,
            done_index[2*INDEX_W+:INDEX_W] == entry,
            done_index[1*INDEX_W+:INDEX_W] == entry,
            done_index[0*INDEX_W+:INDEX_W] == entry
          })),
          .s_end(end_any & (end_index == entry)),
          .m_valid(valid[entry]),
          .m_phase(phase[entry*3+:3]),
          .m_first(first[entry]),
          .m_stale(stale[entry]),
          .m_woken(woken[entry]),
          .m_line(line[entry*LINE_W+:LINE_W]),
          .m_set(set[entry*SET_W+:SET_W]),
          .m_cluster(cluster[entry*`KMR_CLUSTER_W+:`KMR_CLUSTER_W]),
          .m_core(core[entry*`KMR_CORE_W+:`KMR_CORE_W]),
          .m_reqid(reqid[entry*`KMR_REQID_W+:`KMR_REQID_W]),
          .m_op(op[entry*`KMR_CREQ_OP_W+:`KMR_CREQ_OP_W]),
          .m_link(link[entry*`KMR_LINK_W+:`KMR_LINK_W]),
          .m_src_tag(src_tag[entry*`KMR_TAG_W+:`KMR_TAG_W]),
          .m_lop(lop[entry*`KMR_LOP_W+:`KMR_LOP_W]),
          .m_wbq_hit(wbq_hit[entry]),
          .m_wbq_index(wbq_index[entry*WB_W+:WB_W]),
          .m_hold(hold[entry*CLUSTERS+:CLUSTERS]),
          .m_way(way[entry*CLUSTERS*WAY_W+:CLUSTERS*WAY_W]),
          .m_presence(presence[entry*HOLDERS+:HOLDERS]),
          .m_busy(busy[entry*CLUSTERS+:CLUSTERS]),
          .m_snoop(snoop[entry*HOLDERS+:HOLDERS]),
          .m_spec_cluster(spec_cluster[entry*`KMR_CLUSTER_W+:`KMR_CLUSTER_W]),
          .m_spec_core(spec_core[entry*`KMR_CORE_W+:`KMR_CORE_W]),
          .m_spec_op(spec_op[entry*`KMR_CSNP_OP_W+:`KMR_CSNP_OP_W]),
          .m_blocking(blocking[entry]),
          .m_end_ready(end_ready[entry]),
          .m_retry(retry[entry]),
          .m_rsp_pend(rsp_pend[entry]),
          .m_rsp_op(rsp_op[entry*`KMR_CRSPD_OP_W+:`KMR_CRSPD_OP_W]),
          .m_rsp_state(rsp_state[entry*`KMR_CORE_ST_W+:`KMR_CORE_ST_W]),
          .m_fill_ready(fill_ready[entry]),
          .m_fill_beat(fill_beat[entry]),
          .m_fill_state(fill_state[entry*`KMR_CORE_ST_W+:`KMR_CORE_ST_W]),
          .m_fill_err(fill_err[entry]),
          .m_escalated(escalated[entry]),
          .m_esc_pend(esc_pend[entry]),
          .m_unique(unique_read[entry]),
          .m_grant_state(grant_state[entry*2+:2]),
          .m_grant_err(grant_err[entry]),
          .m_ack_pend(ack_pend[entry]),
          .m_evict_pend(evict_pend[entry]),
          .m_done_pend(done_pend[entry]),
          .m_mwb_ready(mwb_ready[entry]),
          .m_mwb_beat(mwb_beat[entry]),
          .m_present(present[entry]),
          .m_lrsp_pend(lrsp_pend[entry]),
          .m_ldat_ready(ldat_ready[entry]),
          .m_ldat_beat(ldat_beat[entry]),
          .m_answer_state(answer_state[entry*2+:2]),
          .m_answer_hit(answer_hit[entry]),
          .m_wbsnp_pend(wbsnp_pend[entry])
      );
    end
  endgenerate

  wire unused_picks;
  assign unused_picks = ^{
    snp_grant,
    esc_grant,
    ack_grant,
    evict_grant,
    wbsnp_grant,
    lrsp_grant,
    fill_grant,
    out_grant,
    retry_grant,
    end_grant,
    phase,
    woken,
    s_snoop_msg[63:60],
    s_snoop_msg[47:40],
    s_rsp_msg[`KMR_CRSPU_HIT],
    event_line[1:0],
    wbsnp_handler[6],
    lrsp_handler[6],
    out_handler[6]
  };

endmodule
