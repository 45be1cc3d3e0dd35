`include "kmr_defs.vh"

module kmr_home_table #(
    parameter ENTRIES  = `KMR_HT_ENTRIES,
    parameter RESERVED = `KMR_HT_RESERVED,
    parameter WAIT_W   = 13
) (
    input clk,
    input rst,
    input [`KMR_LINKS-1:0] link_down,
    input [`KMR_LINKS-1:0] link_cleaning,

    // new request
    input s_insert_valid,
    output s_insert_ready,
    input s_insert_block,
    input [`KMR_LINE_W-1:0] s_insert_line,
    input [`KMR_LINK_W-1:0] s_insert_link,
    input [`KMR_LOP_W-1:0] s_insert_op,
    input [`KMR_TAG_W-1:0] s_insert_src_tag,

    // victim search and reserved entry allocation
    input [`KMR_LINE_W-1:0] s_victim_line,
    output m_victim_present,
    output m_reserved_free,
    input s_victim_alloc,
    input [`KMR_DIR_WAY_W-1:0] s_victim_way,
    input [`KMR_LINKS-1:0] s_victim_sharers,
    input s_victim_owned,
    input [`KMR_ENTRY_W-1:0] s_victim_waiter,

    // clean-up of a contained link's directory entry in a reserved entry, queued behind its line
    input [`KMR_LINE_W-1:0] s_clean_line,
    input s_clean_alloc,
    output m_clean_busy,

    // directory lookups and results
    input s_lookup_take,
    input [`KMR_ENTRY_W-1:0] s_lookup_index,
    input s_lookup_release,
    input s_result_valid,
    input [`KMR_ENTRY_W-1:0] s_result_index,
    input s_result_retry,
    input s_result_park,
    input [`KMR_DIR_SET_W-1:0] s_result_set,
    input s_result_held,
    input [`KMR_DIR_WAY_W-1:0] s_result_way,
    input [`KMR_LINKS-1:0] s_result_sharers,
    input s_result_owned,
    input [`KMR_LINKS:0] s_result_snoop,
    input [2*(`KMR_LINKS+1)-1:0] s_result_snoop_op,
    input s_result_bcast,
    input s_result_wb_owner,
    input s_result_victim_wait,

    // way queues, one per set in arrival order, and the directory writes that wake their heads
    input s_way_written,
    input [`KMR_DIR_SET_W-1:0] s_way_written_set,
    input s_count_written,
    input [`KMR_DIR_SET_W-1:0] s_count_written_set,
    output m_result_queued,
    output m_result_queue_head,
    output m_queue_waiting,

    // picks of the output streams
    input s_snoop_take,
    input [`KMR_ENTRY_W-1:0] s_snoop_index,
    input [`KMR_LINK_W-1:0] s_snoop_link,
    input s_wbgo_take,
    input [`KMR_ENTRY_W-1:0] s_wbgo_index,
    input s_read_take,
    input [`KMR_ENTRY_W-1:0] s_read_index,
    input s_write_take,
    input [`KMR_ENTRY_W-1:0] s_write_index,
    input s_grant_take,
    input [`KMR_ENTRY_W-1:0] s_grant_index,
    input s_end_take,
    input [`KMR_ENTRY_W-1:0] s_end_index,

    // answers
    input s_rsp_valid,
    input [`KMR_ENTRY_W-1:0] s_rsp_index,
    input s_rsp_ack,
    input [`KMR_LINK_W-1:0] s_rsp_link,
    input s_rsp_keep,
    input s_rsp_hit,
    input s_data_valid,
    input [`KMR_ENTRY_W-1:0] s_data_index,
    input s_data_wb,
    input s_data_cancel,
    input s_data_beat,
    input [`KMR_LINK_W-1:0] s_data_link,
    input s_rdata_valid,
    input [`KMR_ENTRY_W-1:0] s_rdata_index,
    input s_rdata_beat,
    input s_wresp_valid,
    input [`KMR_ENTRY_W-1:0] s_wresp_index,

    // directory busy query
    input  [`KMR_DIR_SET_W-1:0] s_busy_set,
    output [ `KMR_DIR_WAYS-1:0] m_busy_ways,

    // entry state toward the arbiters
    output [ENTRIES-1:0] m_valid,
    output [ENTRIES-1:0] m_active,
    output [ENTRIES-1:0] m_open_write,
    output [ENTRIES-1:0] m_open_ack,
    output [ENTRIES-1:0] m_want_lookup,
    output [ENTRIES-1:0] m_want_release,
    output [ENTRIES-1:0] m_want_snoop,
    output [ENTRIES-1:0] m_want_wbgo,
    output [ENTRIES-1:0] m_want_read,
    output [ENTRIES-1:0] m_want_write,
    output [ENTRIES-1:0] m_want_grant,
    output [ENTRIES-1:0] m_want_end,
    output [ENTRIES*`KMR_LINE_W-1:0] m_line,
    output [ENTRIES*`KMR_LINK_W-1:0] m_link,
    output [ENTRIES*`KMR_LOP_W-1:0] m_op,
    output [ENTRIES*`KMR_TAG_W-1:0] m_src_tag,
    output [ENTRIES-1:0] m_contended,
    output [ENTRIES*(`KMR_LINKS+1)-1:0] m_snoop_mask,
    output [ENTRIES*2*(`KMR_LINKS+1)-1:0] m_snoop_op,
    output [ENTRIES-1:0] m_grant_owned,
    output [ENTRIES-1:0] m_held,
    output [ENTRIES*`KMR_DIR_WAY_W-1:0] m_way,
    output [ENTRIES*`KMR_DIR_DATA_W-1:0] m_update_entry,
    output [ENTRIES-1:0] m_grant_err,
    output [ENTRIES-1:0] m_poison,

    // socket timeout, counted in ticks, zero limit disables it
    input s_tick,
    input [WAIT_W-1:0] s_wait_limit,
    output [`KMR_LINKS-1:0] m_contain_link,
    output m_timeout_valid,
    input m_timeout_ready,
    output [`KMR_LINK_W-1:0] m_timeout_link,
    output [`KMR_LINE_W-1:0] m_timeout_line,

    // a line that a lost socket owned, poisoned in memory by its clean-up
    output m_lost_valid,
    input m_lost_ready,
    output [`KMR_LINE_W-1:0] m_lost_line,

    // unexpected answer and unexpected data, one entry each at most
    output [1:0] m_err_protocol
);

  localparam LINKS = `KMR_LINKS;
  localparam TARGETS = `KMR_LINKS + 1;
  localparam LINE_W = `KMR_LINE_W;
  localparam INDEX_W = `KMR_ENTRY_W;
  localparam ENTRY_INDEX_W = $clog2(ENTRIES);
  localparam WAYS = `KMR_DIR_WAYS;
  localparam WAY_W = `KMR_DIR_WAY_W;
  localparam DATA_W = `KMR_DIR_DATA_W;
  localparam NORMAL = ENTRIES - RESERVED;


  function automatic [ENTRIES-1:0] lowest_one;
    input [ENTRIES-1:0] vector;
    integer shift;
    reg [ENTRIES-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < ENTRIES; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_one = vector & ~below;
    end
  endfunction

  function automatic [INDEX_W-1:0] encode;
    input [ENTRIES-1:0] one_hot;
    integer index;
    begin
      encode = {INDEX_W{1'b0}};
      for (index = 0; index < ENTRIES; index = index + 1) begin
        encode = encode | (index[INDEX_W-1:0] & {INDEX_W{one_hot[index]}});
      end
    end
  endfunction

  function automatic is_read;
    input [`KMR_LOP_W-1:0] op;
    begin
      is_read = (op == `KMR_LOP_RD_SHARED) | (op == `KMR_LOP_RD_UNIQUE);
    end
  endfunction

  // chain search of the new request and the victim line
  wire [ENTRIES-1:0] free;
  wire [ENTRIES-1:0] same_line;
  wire [ENTRIES-1:0] tail;
  wire [ENTRIES-1:0] victim_match;
  wire [ENTRIES-1:0] clean_match;
  wire [ENTRIES-1:0] clean_predecessor;
  wire [ENTRIES-1:0] cleaning_entry;
  wire [ENTRIES-1:0] insert_one_hot;
  wire [ENTRIES-1:0] reserved_one_hot;
  wire [ENTRIES-1:0] predecessor;
  wire [ENTRIES-1:0] ending;
  wire [ENTRIES-1:0] rsp_addressed;
  wire [ENTRIES-1:0] data_addressed;
  wire insert_accept;
  wire [INDEX_W-1:0] insert_index;
  wire [INDEX_W-1:0] reserved_index;
  wire has_predecessor;
  wire insert_read;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_match
      assign ending[entry] = s_end_take & (s_end_index == entry);
      assign rsp_addressed[entry] = s_rsp_index == entry;
      assign data_addressed[entry] = s_data_index == entry;
    end
  endgenerate

  assign insert_one_hot = lowest_one(free & {{RESERVED{1'b0}}, {NORMAL{1'b1}}});
  assign reserved_one_hot = lowest_one(free & {{RESERVED{1'b1}}, {NORMAL{1'b0}}});
  assign insert_index = encode(insert_one_hot);
  assign reserved_index = encode(reserved_one_hot);
  assign s_insert_ready = (|insert_one_hot) & ~s_insert_block & ~rst;
  assign insert_accept = s_insert_valid & s_insert_ready;
  assign predecessor = same_line & tail & ~ending;
  assign has_predecessor = |predecessor;
  assign insert_read = is_read(s_insert_op);
  assign m_victim_present = |victim_match;
  assign clean_predecessor = clean_match & tail & ~ending;
  assign m_clean_busy = |cleaning_entry;
  assign m_reserved_free = |reserved_one_hot;

  wire [ENTRIES-1:0] next_valid;
  wire [ENTRIES*INDEX_W-1:0] next_index;
  wire [ENTRIES*INDEX_W-1:0] waiter_index;
  wire [ENTRIES-1:0] is_victim;
  wire [ENTRIES-1:0] is_failed;
  wire wake_valid;
  wire [INDEX_W-1:0] wake_index;
  wire done_valid;
  wire done_failed;
  wire [INDEX_W-1:0] done_index;

  // The ending entry wakes its successor, and a reserved entry also frees the way of its waiter. A
  // back-invalidation that lost a socket frees nothing, so its waiter looks for another way.
  assign wake_valid  = s_end_take & next_valid[s_end_index[ENTRY_INDEX_W-1:0]];
  assign wake_index  = next_index[s_end_index*INDEX_W+:INDEX_W];
  assign done_valid  = s_end_take & is_victim[s_end_index[ENTRY_INDEX_W-1:0]];
  assign done_failed = is_failed[s_end_index[ENTRY_INDEX_W-1:0]];
  assign done_index  = waiter_index[s_end_index*INDEX_W+:INDEX_W];

  // timeout and lost-line reports, lowest entry first
  wire [ENTRIES*LINKS-1:0] wait_vector;
  wire [ENTRIES-1:0] timeout_pending;
  wire [ENTRIES*`KMR_LINK_W-1:0] timeout_link_vector;
  wire [ENTRIES-1:0] timeout_first = lowest_one(timeout_pending);
  wire [ENTRIES-1:0] timeout_taken = timeout_first & {ENTRIES{m_timeout_ready}};
  wire [INDEX_W-1:0] timeout_index = encode(timeout_first);
  wire [ENTRIES-1:0] lost_pending;
  wire [ENTRIES-1:0] lost_first = lowest_one(lost_pending);
  wire [ENTRIES-1:0] lost_taken = lost_first & {ENTRIES{m_lost_ready}};
  wire [INDEX_W-1:0] lost_index = encode(lost_first);

  // A parking transaction joins behind the tail of its set's queue, and a head that takes a way
  // hands the head to the next one.
  wire [ENTRIES-1:0] queued;
  wire [ENTRIES-1:0] queue_head;
  wire [ENTRIES-1:0] queue_tail_match;
  wire [ENTRIES-1:0] queue_next_valid;
  wire [ENTRIES*INDEX_W-1:0] queue_next;
  wire result_queued = queued[s_result_index[ENTRY_INDEX_W-1:0]];
  wire queue_join = s_result_valid & s_result_park & ~result_queued;
  wire promote_valid = s_result_valid & ~s_result_retry & result_queued
      & queue_next_valid[s_result_index[ENTRY_INDEX_W-1:0]];
  wire [INDEX_W-1:0] promote_index = queue_next[s_result_index*INDEX_W+:INDEX_W];

  assign m_result_queued = result_queued;
  assign m_result_queue_head = queue_head[s_result_index[ENTRY_INDEX_W-1:0]];
  assign m_queue_waiting = |queue_tail_match;

  wire [ENTRIES-1:0] rsp_error;
  wire [ENTRIES-1:0] data_error;
  wire [ENTRIES*WAYS-1:0] busy_vector;

  assign free = ~m_valid;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      kmr_home_entry #(
          .RESERVED_ENTRY(entry >= NORMAL),
          .WAIT_W(WAIT_W)
      ) u_entry (
          .clk(clk),
          .rst(rst),
          .link_down(link_down),
          .link_cleaning(link_cleaning),
          .s_insert(insert_accept & insert_one_hot[entry]),
          .s_insert_read(insert_accept & insert_read),
          .s_insert_line(s_insert_line),
          .s_insert_link(s_insert_link),
          .s_insert_op(s_insert_op),
          .s_insert_src_tag(s_insert_src_tag),
          .s_insert_index(insert_index),
          .s_has_predecessor(has_predecessor),
          .s_victim(s_victim_alloc & reserved_one_hot[entry]),
          .s_victim_line(s_victim_line),
          .s_victim_way(s_victim_way),
          .s_victim_sharers(s_victim_sharers),
          .s_victim_owned(s_victim_owned),
          .s_victim_waiter(s_victim_waiter),
          .s_clean(s_clean_alloc & reserved_one_hot[entry]),
          .s_clean_line(s_clean_line),
          .s_clean_predecessor(|clean_predecessor),
          .s_reserved_index(reserved_index),
          .s_chain_insert(insert_accept & predecessor[entry]),
          .s_chain_clean(s_clean_alloc & clean_predecessor[entry]),
          .s_wake(wake_valid & (wake_index == entry)),
          .s_done(done_valid & (done_index == entry)),
          .s_done_failed(done_failed),
          .s_lookup(s_lookup_take & (s_lookup_index == entry)),
          .s_lookup_release(s_lookup_release),
          .s_result(s_result_valid & (s_result_index == entry)),
          .s_result_retry(s_result_retry),
          .s_result_park(s_result_park),
          .s_result_held(s_result_held),
          .s_result_way(s_result_way),
          .s_result_sharers(s_result_sharers),
          .s_result_owned(s_result_owned),
          .s_result_snoop(s_result_snoop),
          .s_result_snoop_op(s_result_snoop_op),
          .s_result_bcast(s_result_bcast),
          .s_result_wb_owner(s_result_wb_owner),
          .s_result_victim_wait(s_result_victim_wait),
          .s_snoop(s_snoop_take & (s_snoop_index == entry)),
          .s_snoop_link(s_snoop_link),
          .s_wbgo(s_wbgo_take & (s_wbgo_index == entry)),
          .s_read(s_read_take & (s_read_index == entry)),
          .s_write(s_write_take & (s_write_index == entry)),
          .s_grant(s_grant_take & (s_grant_index == entry)),
          .s_end(ending[entry]),
          .s_rsp(s_rsp_valid & rsp_addressed[entry]),
          .s_rsp_ack(s_rsp_ack),
          .s_rsp_link(s_rsp_link),
          .s_rsp_keep(s_rsp_keep),
          .s_rsp_hit(s_rsp_hit),
          .s_data(s_data_valid & data_addressed[entry]),
          .s_data_wb(s_data_wb),
          .s_data_cancel(s_data_cancel),
          .s_data_beat(s_data_beat),
          .s_data_link(s_data_link),
          .s_rdata(s_rdata_valid & (s_rdata_index == entry)),
          .s_rdata_beat(s_rdata_beat),
          .s_wresp(s_wresp_valid & (s_wresp_index == entry)),
          .s_way_written(s_way_written),
          .s_way_written_set(s_way_written_set),
          .s_count_written(s_count_written),
          .s_count_written_set(s_count_written_set),
          .s_result_set(s_result_set),
          .s_queue_empty(~|queue_tail_match),
          .s_queue_link(queue_join & queue_tail_match[entry]),
          .s_queue_link_index(s_result_index),
          .s_queue_promote(promote_valid & (promote_index == entry)),
          .s_busy_set(s_busy_set),
          .s_tick(s_tick),
          .s_wait_limit(s_wait_limit),
          .s_timeout_taken(timeout_taken[entry]),
          .s_lost_taken(lost_taken[entry]),
          .m_valid(m_valid[entry]),
          .m_tail(tail[entry]),
          .m_same_line(same_line[entry]),
          .m_victim_match(victim_match[entry]),
          .m_clean_match(clean_match[entry]),
          .m_next_valid(next_valid[entry]),
          .m_next_index(next_index[entry*INDEX_W+:INDEX_W]),
          .m_waiter_index(waiter_index[entry*INDEX_W+:INDEX_W]),
          .m_victim_entry(is_victim[entry]),
          .m_failed(is_failed[entry]),
          .m_cleaning(cleaning_entry[entry]),
          .m_busy_ways(busy_vector[entry*WAYS+:WAYS]),
          .m_queued(queued[entry]),
          .m_queue_head(queue_head[entry]),
          .m_queue_tail_match(queue_tail_match[entry]),
          .m_queue_next_valid(queue_next_valid[entry]),
          .m_queue_next(queue_next[entry*INDEX_W+:INDEX_W]),
          .m_active(m_active[entry]),
          .m_open_write(m_open_write[entry]),
          .m_open_ack(m_open_ack[entry]),
          .m_want_lookup(m_want_lookup[entry]),
          .m_want_release(m_want_release[entry]),
          .m_want_snoop(m_want_snoop[entry]),
          .m_want_wbgo(m_want_wbgo[entry]),
          .m_want_read(m_want_read[entry]),
          .m_want_write(m_want_write[entry]),
          .m_want_grant(m_want_grant[entry]),
          .m_want_end(m_want_end[entry]),
          .m_line(m_line[entry*LINE_W+:LINE_W]),
          .m_link(m_link[entry*`KMR_LINK_W+:`KMR_LINK_W]),
          .m_op(m_op[entry*`KMR_LOP_W+:`KMR_LOP_W]),
          .m_src_tag(m_src_tag[entry*`KMR_TAG_W+:`KMR_TAG_W]),
          .m_contended(m_contended[entry]),
          .m_snoop_mask(m_snoop_mask[entry*TARGETS+:TARGETS]),
          .m_snoop_op(m_snoop_op[entry*2*TARGETS+:2*TARGETS]),
          .m_grant_owned(m_grant_owned[entry]),
          .m_held(m_held[entry]),
          .m_way(m_way[entry*WAY_W+:WAY_W]),
          .m_update_entry(m_update_entry[entry*DATA_W+:DATA_W]),
          .m_grant_err(m_grant_err[entry]),
          .m_poison(m_poison[entry]),
          .m_wait_links(wait_vector[entry*LINKS+:LINKS]),
          .m_timeout_pending(timeout_pending[entry]),
          .m_timeout_link(timeout_link_vector[entry*`KMR_LINK_W+:`KMR_LINK_W]),
          .m_lost_pending(lost_pending[entry]),
          .m_err_protocol({data_error[entry], rsp_error[entry]})
      );
    end
  endgenerate

  // busy ways of the queried set
  reg [WAYS-1:0] busy_ways;

  always @* begin : b_busy
    integer index;
    busy_ways = {WAYS{1'b0}};
    for (index = 0; index < ENTRIES; index = index + 1) begin
      busy_ways = busy_ways | busy_vector[index*WAYS+:WAYS];
    end
  end

  assign m_busy_ways = busy_ways;

  kmr_or_merge #(
      .COUNT(ENTRIES),
      .WIDTH(LINKS)
  ) u_contain (
      .clk(clk),
      .rst(rst),
      .s_fields(wait_vector),
      .m_merged(m_contain_link)
  );

  assign m_timeout_valid = |timeout_pending;
  assign m_timeout_link = timeout_link_vector[timeout_index*`KMR_LINK_W+:`KMR_LINK_W];
  assign m_timeout_line = m_line[timeout_index*LINE_W+:LINE_W];
  assign m_lost_valid = |lost_pending;
  assign m_lost_line = m_line[lost_index*LINE_W+:LINE_W];

  // An answer or data beat for an entry that is not in use, or beyond the table, is dropped and
  // counted with those that a valid entry does not expect. At most one answer and one beat arrive
  // in a cycle, so neither count can meet an entry's own error of the same kind.
  reg idle_rsp_reg;
  reg idle_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      idle_rsp_reg  <= 1'b0;
      idle_data_reg <= 1'b0;
    end else begin
      idle_rsp_reg  <= s_rsp_valid & ~|(rsp_addressed & m_valid);
      idle_data_reg <= s_data_valid & ~|(data_addressed & m_valid);
    end
  end

  assign m_err_protocol = {|data_error | idle_data_reg, |rsp_error | idle_rsp_reg};

endmodule
