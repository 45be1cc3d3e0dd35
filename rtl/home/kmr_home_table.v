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
    input s_result_held,
    input [`KMR_DIR_WAY_W-1:0] s_result_way,
    input [`KMR_LINKS-1:0] s_result_sharers,
    input s_result_owned,
    input [`KMR_LINKS:0] s_result_snoop,
    input [2*(`KMR_LINKS+1)-1:0] s_result_snoop_op,
    input s_result_bcast,
    input s_result_wb_owner,
    input s_result_victim_wait,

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

    output m_err_protocol
);

  localparam LINKS = `KMR_LINKS;
  localparam TARGETS = `KMR_LINKS + 1;
  localparam LINE_W = `KMR_LINE_W;
  localparam INDEX_W = `KMR_ENTRY_W;
  localparam ENTRY_INDEX_W = $clog2(ENTRIES);
  localparam WAYS = `KMR_DIR_WAYS;
  localparam WAY_W = `KMR_DIR_WAY_W;
  localparam SET_W = `KMR_DIR_SET_W;
  localparam DATA_W = `KMR_DIR_DATA_W;
  localparam NORMAL = ENTRIES - RESERVED;
  localparam COUNT_W = 3;

  localparam [2:0] PHASE_WAIT = 3'd0;
  localparam [2:0] PHASE_LOOKUP = 3'd1;
  localparam [2:0] PHASE_PENDING = 3'd2;
  localparam [2:0] PHASE_RUN = 3'd3;
  localparam [2:0] PHASE_END = 3'd4;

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
  wire insert_accept;
  wire [INDEX_W-1:0] insert_index;
  wire [INDEX_W-1:0] reserved_index;
  wire has_predecessor;
  wire insert_read;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_match
      assign ending[entry] = s_end_take & (s_end_index == entry);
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
  wire wait_enable = |s_wait_limit;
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

  wire [ENTRIES-1:0] protocol_error;
  wire [ENTRIES*WAYS-1:0] busy_vector;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam RESERVED_ENTRY = entry >= NORMAL;

      reg valid_reg;
      reg tail_reg;
      reg next_valid_reg;
      reg [INDEX_W-1:0] next_reg;
      reg [2:0] phase_reg;
      reg [LINE_W-1:0] line_reg;
      reg [SET_W-1:0] set_reg;
      reg [`KMR_LINK_W-1:0] link_reg;
      reg [`KMR_LOP_W-1:0] op_reg;
      reg [`KMR_TAG_W-1:0] src_tag_reg;
      reg contended_reg;
      reg held_reg;
      reg [WAY_W-1:0] way_reg;
      reg [LINKS-1:0] sharers_reg;
      reg owned_reg;
      reg [LINKS-1:0] read_sharers_reg;
      reg read_owned_reg;
      reg way_retry_reg;
      reg home_keep_reg;
      reg [TARGETS-1:0] snoop_send_reg;
      reg [TARGETS-1:0] snoop_wait_reg;
      reg [2*TARGETS-1:0] snoop_op_reg;
      reg bcast_reg;
      reg wb_owner_reg;
      reg decided_reg;
      reg dirty_reg;
      reg [1:0] beats_reg;
      reg read_send_reg;
      reg read_wait_reg;
      reg write_send_reg;
      reg write_wait_reg;
      reg grant_send_reg;
      reg grant_owned_reg;
      reg ack_wait_reg;
      reg wbgo_send_reg;
      reg wbdata_wait_reg;
      reg victim_wait_reg;
      reg [INDEX_W-1:0] waiter_reg;
      reg [COUNT_W-1:0] release_reg;
      reg error_reg;
      reg clean_reg;
      reg failed_reg;
      reg grant_err_reg;
      reg poison_reg;
      reg [WAIT_W-1:0] wait_count_reg;
      reg expired_reg;
      reg timeout_report_reg;
      reg lost_report_reg;
      reg [`KMR_LINK_W-1:0] timeout_link_reg;

      wire me_insert = insert_accept & insert_one_hot[entry];
      wire me_victim = s_victim_alloc & reserved_one_hot[entry];
      wire me_clean = s_clean_alloc & reserved_one_hot[entry];
      wire me_link = insert_accept & predecessor[entry];
      wire me_clean_link = s_clean_alloc & clean_predecessor[entry];
      wire me_contend = insert_accept & insert_read & same_line[entry] & ~ending[entry]
          & (link_reg != s_insert_link) & (phase_reg == PHASE_WAIT);
      wire me_wake = wake_valid & (wake_index == entry);
      wire me_done = done_valid & (done_index == entry);
      wire me_lookup = s_lookup_take & (s_lookup_index == entry);
      wire me_result = s_result_valid & (s_result_index == entry);
      wire me_snoop = s_snoop_take & (s_snoop_index == entry);
      wire me_wbgo = s_wbgo_take & (s_wbgo_index == entry);
      wire me_read = s_read_take & (s_read_index == entry);
      wire me_write = s_write_take & (s_write_index == entry);
      wire me_grant = s_grant_take & (s_grant_index == entry);
      wire me_end = ending[entry];
      wire me_rsp = s_rsp_valid & (s_rsp_index == entry) & valid_reg;
      wire me_data = s_data_valid & (s_data_index == entry) & valid_reg;
      wire me_rdata = s_rdata_valid & (s_rdata_index == entry) & valid_reg;
      wire me_wresp = s_wresp_valid & (s_wresp_index == entry) & valid_reg;
      wire read_op = is_read(op_reg);
      wire remote = link_reg != `KMR_LINK_LOCAL;
      wire [LINKS-1:0] requester = remote ? ({{(LINKS - 1) {1'b0}}, 1'b1} << link_reg)
          : {LINKS{1'b0}};
      wire [TARGETS-1:0] rsp_target = {{(TARGETS - 1) {1'b0}}, 1'b1} << s_rsp_link;
      wire [TARGETS-1:0] data_target = {{(TARGETS - 1) {1'b0}}, 1'b1} << s_data_link;
      wire [LINKS-1:0] rsp_sharer = rsp_target[LINKS-1:0];
      wire [LINKS-1:0] data_sharer = data_target[LINKS-1:0];
      wire [TARGETS-1:0] snoop_target = {{(TARGETS - 1) {1'b0}}, 1'b1} << s_snoop_link;
      wire [TARGETS-1:0] down_target = {1'b0, link_down};
      wire requester_down = remote & link_down[link_reg];
      wire me_way_retry = me_done & done_failed & ~failed_reg & ~requester_down;
      wire victim = RESERVED_ENTRY & ~clean_reg;

      // A transaction that needs an answer from a lost socket stops waiting for it and leaves the
      // directory entry as it read it, so the clean-up walk still finds the lost socket there. A
      // grant that has left for a lost requester is kept in the entry even without its CompAck,
      // because the requester may have written the line, which the clean-up must then poison. A
      // read still waiting for memory has sent nothing, so it fails.
      wire gone_answer = |((snoop_send_reg | snoop_wait_reg) & down_target);
      wire needs_requester = (read_op & (~decided_reg | read_send_reg | read_wait_reg
          | grant_send_reg)) | wbgo_send_reg | wbdata_wait_reg;
      wire fail = gone_answer | (requester_down & needs_requester);

      // a clean-up drops the lost links, and a lost owner's line goes to memory poisoned
      wire [LINKS-1:0] clean_sharers = s_result_sharers & ~link_cleaning;
      wire clean_poison = clean_reg & s_result_owned & |(s_result_sharers & link_cleaning);
      wire clean_lost = me_result & clean_poison;

      // socket timeout of the answers still awaited from live links
      wire [LINKS-1:0] wait_links = ((snoop_wait_reg[LINKS-1:0] & ~snoop_send_reg[LINKS-1:0])
          | (requester & {LINKS{(ack_wait_reg & ~grant_send_reg)
          | (wbdata_wait_reg & ~wbgo_send_reg)}})) & ~link_down;
      wire waiting = valid_reg & |wait_links;
      wire wait_restart = me_rsp | me_data | ~waiting;
      wire expire = waiting & ~wait_restart & ~expired_reg & wait_enable
          & (wait_count_reg >= s_wait_limit);
      wire answered = ~|snoop_send_reg & ~|snoop_wait_reg;
      wire [LINKS-1:0] others = sharers_reg & ~requester;
      wire grant_owned = ~|others & ~home_keep_reg;
      wire data_last = me_data & ~s_data_cancel & beats_reg[~s_data_beat];
      wire rdata_last = me_rdata & beats_reg[~s_rdata_beat];
      wire snoop_data = me_data & ~s_data_wb;
      wire wb_data = me_data & s_data_wb;
      wire release_up_rsp = me_rsp & ~s_rsp_ack & bcast_reg & s_rsp_hit;
      wire release_up_data = (snoop_data & data_last & bcast_reg)
          | (wb_data & data_last & bcast_reg);
      wire release_down = s_lookup_take & s_lookup_release & (s_lookup_index == entry);
      wire decide = (phase_reg == PHASE_RUN) & ~decided_reg & (answered | (read_op & failed_reg));
      wire run_done = answered & decided_reg & ~read_send_reg & ~read_wait_reg
          & ~write_send_reg & ~write_wait_reg & ~grant_send_reg & ~ack_wait_reg
          & ~wbgo_send_reg & ~wbdata_wait_reg & ~victim_wait_reg & (release_reg == 0);
      wire rsp_expected = s_rsp_ack ? ack_wait_reg & ~grant_send_reg
          : |(snoop_wait_reg & rsp_target);
      wire data_expected = s_data_wb ? wbdata_wait_reg & (s_data_link == link_reg)
          : |(snoop_wait_reg & data_target);
      wire [DATA_W-1:0] update_entry;
      wire rsp_answer = me_rsp & ~s_rsp_ack & rsp_expected;
      wire data_answer = snoop_data & data_expected & data_last;
      wire wb_leave = wb_data & data_expected & data_last & wb_owner_reg & remote;
      wire [TARGETS-1:0] answer_clear = (rsp_target & {TARGETS{rsp_answer}})
          | (data_target & {TARGETS{data_answer}});
      wire [LINKS-1:0] sharer_clear = (rsp_sharer & {LINKS{rsp_answer & ~s_rsp_keep}})
          | (data_sharer & {LINKS{data_answer}}) | (requester & {LINKS{wb_leave}});
      wire owned_clear = (rsp_answer & |(sharers_reg & rsp_sharer))
          | (data_answer & |(sharers_reg & data_sharer)) | wb_leave;

      // phase and chain
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
          tail_reg <= 1'b0;
          next_valid_reg <= 1'b0;
          phase_reg <= PHASE_WAIT;
        end else begin
          if (me_insert) begin
            valid_reg <= 1'b1;
            tail_reg <= 1'b1;
            next_valid_reg <= 1'b0;
            phase_reg <= has_predecessor ? PHASE_WAIT : PHASE_LOOKUP;
          end else if (me_victim) begin
            valid_reg <= 1'b1;
            tail_reg <= 1'b1;
            next_valid_reg <= 1'b0;
            phase_reg <= PHASE_RUN;
          end else if (me_clean) begin
            valid_reg <= 1'b1;
            tail_reg <= 1'b1;
            next_valid_reg <= 1'b0;
            phase_reg <= |clean_predecessor ? PHASE_WAIT : PHASE_LOOKUP;
          end else if (me_end) begin
            valid_reg <= 1'b0;
            tail_reg  <= 1'b0;
            phase_reg <= PHASE_WAIT;
          end else begin
            if (me_link | me_clean_link) begin
              tail_reg <= 1'b0;
              next_valid_reg <= 1'b1;
            end
            if (me_wake | me_way_retry) begin
              phase_reg <= PHASE_LOOKUP;
            end else if (me_lookup & ~s_lookup_release) begin
              phase_reg <= PHASE_PENDING;
            end else if (me_result) begin
              phase_reg <= s_result_retry ? PHASE_LOOKUP : PHASE_RUN;
            end else if ((phase_reg == PHASE_RUN) & run_done) begin
              phase_reg <= PHASE_END;
            end
          end
        end
        if (me_link) begin
          next_reg <= insert_index;
        end else if (me_clean_link) begin
          next_reg <= reserved_index;
        end
      end

      // request fields
      always @(posedge clk) begin
        if (rst) begin
          contended_reg <= 1'b0;
        end else if (me_insert | me_victim) begin
          contended_reg <= 1'b0;
        end else if (me_contend) begin
          contended_reg <= 1'b1;
        end
        if (me_insert) begin
          line_reg <= s_insert_line;
          set_reg <= `KMR_DIR_SET_OF(s_insert_line);
          link_reg <= s_insert_link;
          op_reg <= s_insert_op;
          src_tag_reg <= s_insert_src_tag;
        end else if (me_victim) begin
          line_reg <= s_victim_line;
          set_reg <= `KMR_DIR_SET_OF(s_victim_line);
          link_reg <= `KMR_LINK_LOCAL;
          op_reg <= `KMR_LOP_SNP_INV;
          src_tag_reg <= {`KMR_TAG_W{1'b0}};
          waiter_reg <= s_victim_waiter;
        end else if (me_clean) begin
          line_reg <= s_clean_line;
          set_reg <= `KMR_DIR_SET_OF(s_clean_line);
          link_reg <= `KMR_LINK_LOCAL;
          op_reg <= `KMR_LOP_SNP_INV;
          src_tag_reg <= {`KMR_TAG_W{1'b0}};
        end
      end

      // transaction progress
      always @(posedge clk) begin
        if (rst) begin
          held_reg <= 1'b0;
          snoop_send_reg <= {TARGETS{1'b0}};
          snoop_wait_reg <= {TARGETS{1'b0}};
          decided_reg <= 1'b0;
          read_send_reg <= 1'b0;
          read_wait_reg <= 1'b0;
          write_send_reg <= 1'b0;
          write_wait_reg <= 1'b0;
          grant_send_reg <= 1'b0;
          ack_wait_reg <= 1'b0;
          wbgo_send_reg <= 1'b0;
          wbdata_wait_reg <= 1'b0;
          victim_wait_reg <= 1'b0;
          release_reg <= {COUNT_W{1'b0}};
          error_reg <= 1'b0;
          clean_reg <= 1'b0;
          failed_reg <= 1'b0;
          grant_err_reg <= 1'b0;
          poison_reg <= 1'b0;
          way_retry_reg <= 1'b0;
        end else begin
          error_reg <= (me_rsp & ~rsp_expected) | (me_data & ~data_expected)
              | (wb_data & data_last & ~wb_owner_reg & ~bcast_reg);

          if (me_victim) begin
            held_reg <= 1'b1;
            way_reg <= s_victim_way;
            sharers_reg <= s_victim_sharers;
            owned_reg <= s_victim_owned;
            read_sharers_reg <= s_victim_sharers;
            read_owned_reg <= s_victim_owned;
            way_retry_reg <= 1'b0;
            home_keep_reg <= 1'b0;
            snoop_send_reg <= {1'b0, s_victim_sharers & ~link_down};
            snoop_wait_reg <= {1'b0, s_victim_sharers & ~link_down};
            snoop_op_reg <= {TARGETS{2'd2}};
            bcast_reg <= 1'b0;
            wb_owner_reg <= 1'b0;
            decided_reg <= 1'b0;
            dirty_reg <= 1'b0;
            beats_reg <= 2'b00;
            victim_wait_reg <= 1'b0;
            release_reg <= {COUNT_W{1'b0}};
            clean_reg <= 1'b0;
            failed_reg <= 1'b0;
            grant_err_reg <= 1'b0;
            poison_reg <= 1'b0;
          end else if (me_clean) begin
            held_reg <= 1'b0;
            decided_reg <= 1'b0;
            victim_wait_reg <= 1'b0;
            release_reg <= {COUNT_W{1'b0}};
            clean_reg <= 1'b1;
            way_retry_reg <= 1'b0;
          end else if (me_insert) begin
            held_reg <= 1'b0;
            decided_reg <= 1'b0;
            victim_wait_reg <= 1'b0;
            way_retry_reg <= 1'b0;
          end else if (me_result & ~s_result_retry & ~way_retry_reg) begin
            held_reg <= s_result_held;
            way_reg <= s_result_way;
            sharers_reg <= clean_reg ? (clean_poison ? {LINKS{1'b0}} : clean_sharers)
                : s_result_sharers;
            owned_reg <= s_result_owned & ~clean_poison;
            read_sharers_reg <= s_result_sharers;
            read_owned_reg <= s_result_owned;
            home_keep_reg <= 1'b0;
            snoop_send_reg <= s_result_snoop & ~down_target;
            snoop_wait_reg <= s_result_snoop & ~down_target;
            snoop_op_reg <= s_result_snoop_op;
            bcast_reg <= s_result_bcast;
            wb_owner_reg <= s_result_wb_owner;
            decided_reg <= 1'b0;
            dirty_reg <= clean_poison;
            beats_reg <= 2'b00;
            wbgo_send_reg <= op_reg == `KMR_LOP_WRITE_BACK;
            wbdata_wait_reg <= op_reg == `KMR_LOP_WRITE_BACK;
            victim_wait_reg <= s_result_victim_wait;
            failed_reg <= |(s_result_snoop & down_target);
            grant_err_reg <= 1'b0;
            poison_reg <= clean_poison;
          end else begin
            snoop_send_reg <= snoop_send_reg & ~(snoop_target &{TARGETS{me_snoop}}) & ~down_target;

            // snoop answers, a SnpResp and the last beat of a SnpRespData can meet in one cycle
            snoop_wait_reg <= snoop_wait_reg & ~answer_clear & ~down_target;
            sharers_reg <= sharers_reg & ~sharer_clear;
            owned_reg <= owned_reg & ~owned_clear;
            failed_reg <= failed_reg | fail;
            if (rsp_answer & (s_rsp_link == `KMR_LINK_LOCAL)) begin
              home_keep_reg <= s_rsp_keep;
            end
            if (snoop_data & data_expected) begin
              beats_reg <= beats_reg | (2'b01 << s_data_beat);
              if (data_last) begin
                dirty_reg <= 1'b1;
              end
            end

            // writeback data, cancelled or two beats
            if (wb_data & data_expected) begin
              if (s_data_cancel) begin
                wbdata_wait_reg <= 1'b0;
              end else begin
                beats_reg <= beats_reg | (2'b01 << s_data_beat);
                if (data_last) begin
                  wbdata_wait_reg <= 1'b0;
                  write_send_reg  <= wb_owner_reg | bcast_reg;
                end
              end
            end

            // A failed read decides at once and grants the error without waiting for the answers
            // of live sockets. The entry stays until those answers have come and their dirty data
            // has been written, so the line stays blocked and no answer reaches a reused entry.
            if (decide) begin
              decided_reg <= 1'b1;
              if (read_op & (failed_reg | requester_down)) begin
                ack_wait_reg   <= 1'b1;
                grant_send_reg <= 1'b1;
                grant_err_reg  <= 1'b1;
                write_send_reg <= dirty_reg | data_answer;
              end else if (read_op) begin
                ack_wait_reg <= 1'b1;
                grant_owned_reg <= grant_owned;
                sharers_reg <= sharers_reg | requester;
                owned_reg <= grant_owned & remote;
                if (dirty_reg) begin
                  write_send_reg <= 1'b1;
                  grant_send_reg <= 1'b1;
                end else begin
                  read_send_reg <= 1'b1;
                  beats_reg <= 2'b00;
                end
              end else if (RESERVED_ENTRY & dirty_reg) begin
                write_send_reg <= 1'b1;
              end
            end
            if (decided_reg & data_answer) begin
              write_send_reg <= 1'b1;
            end

            // memory and grant
            if (me_read) begin
              read_send_reg <= 1'b0;
              read_wait_reg <= 1'b1;
            end
            if (me_rdata & read_wait_reg) begin
              beats_reg <= beats_reg | (2'b01 << s_rdata_beat);
              if (rdata_last) begin
                read_wait_reg  <= 1'b0;
                grant_send_reg <= 1'b1;
              end
            end
            if (me_write) begin
              write_send_reg <= 1'b0;
              write_wait_reg <= 1'b1;
            end
            if (me_wresp) begin
              write_wait_reg <= 1'b0;
            end
            if (me_grant) begin
              grant_send_reg <= 1'b0;
            end
            if (me_rsp & s_rsp_ack & rsp_expected) begin
              ack_wait_reg <= 1'b0;
            end
            if (me_wbgo) begin
              wbgo_send_reg <= 1'b0;
            end
            if (me_done) begin
              victim_wait_reg <= 1'b0;
            end

            // a waiter whose back-invalidation failed looks for a way again, and only for a way
            if (me_done & done_failed) begin
              held_reg <= 1'b0;
              way_retry_reg <= me_way_retry;
            end
            if (me_result & ~s_result_retry & way_retry_reg) begin
              held_reg <= s_result_held;
              way_reg <= s_result_way;
              victim_wait_reg <= s_result_victim_wait;
              way_retry_reg <= 1'b0;
            end
            release_reg <= release_reg + {{(COUNT_W - 1) {1'b0}}, release_up_rsp}
                + {{(COUNT_W - 1) {1'b0}}, release_up_data}
                - {{(COUNT_W - 1) {1'b0}}, release_down};
            if (requester_down) begin
              grant_send_reg <= 1'b0;
              ack_wait_reg <= 1'b0;
              wbgo_send_reg <= 1'b0;
              wbdata_wait_reg <= 1'b0;
            end
            if (me_end) begin
              held_reg <= 1'b0;
            end
          end
        end
      end

      // socket timeout, and reports of timeouts and of lost lines
      always @(posedge clk) begin
        if (rst | wait_restart) begin
          wait_count_reg <= {WAIT_W{1'b0}};
        end else if (s_tick & ~expired_reg) begin
          wait_count_reg <= wait_count_reg + 1'b1;
        end
        if (rst) begin
          expired_reg <= 1'b0;
          timeout_report_reg <= 1'b0;
          lost_report_reg <= 1'b0;
        end else begin
          expired_reg <= (expired_reg | expire) & ~wait_restart;
          timeout_report_reg <= (timeout_report_reg | expire) & ~timeout_taken[entry] & ~me_end;
          lost_report_reg <= (lost_report_reg | clean_lost) & ~lost_taken[entry];
        end
        if (expire) begin
          timeout_link_reg <= wait_links[0] ? 2'd0 : wait_links[1] ? 2'd1 : 2'd2;
        end
      end

      // a back-invalidation frees its way, others write what is left, and a failed transaction
      // writes back what it read
      wire [DATA_W-1:0] read_entry = {
        `KMR_DIR_ST_VALID, read_owned_reg, read_sharers_reg, `KMR_DIR_TAG_OF(line_reg)
      };
      wire [DATA_W-1:0] left_entry = {
        `KMR_DIR_ST_VALID, owned_reg, sharers_reg, `KMR_DIR_TAG_OF(line_reg)
      };

      assign update_entry = failed_reg ? (|read_sharers_reg ? read_entry : {DATA_W{1'b0}})
          : (victim | ~|sharers_reg) ? {DATA_W{1'b0}} : left_entry;

      assign free[entry] = ~valid_reg;
      assign same_line[entry] = valid_reg & (line_reg == s_insert_line);
      assign tail[entry] = tail_reg;
      assign victim_match[entry] = valid_reg & (line_reg == s_victim_line);
      assign next_valid[entry] = next_valid_reg;
      assign next_index[entry*INDEX_W+:INDEX_W] = next_reg;
      assign waiter_index[entry*INDEX_W+:INDEX_W] = waiter_reg;
      assign is_victim[entry] = RESERVED_ENTRY & ~clean_reg;
      assign is_failed[entry] = failed_reg;
      assign cleaning_entry[entry] = valid_reg & clean_reg;
      assign protocol_error[entry] = error_reg;
      assign busy_vector[entry*WAYS+:WAYS] = {{(WAYS - 1) {1'b0}}, held_reg & valid_reg
          & (set_reg == s_busy_set)} << way_reg;

      assign m_valid[entry] = valid_reg;
      assign m_active[entry] = valid_reg & (phase_reg != PHASE_WAIT);
      assign m_open_write[entry] = write_send_reg | write_wait_reg;
      assign m_open_ack[entry] = ack_wait_reg | grant_send_reg;
      assign m_want_lookup[entry] = valid_reg & (phase_reg == PHASE_LOOKUP);
      assign m_want_release[entry] = valid_reg & (release_reg != 0);
      assign m_want_snoop[entry] = valid_reg & (phase_reg == PHASE_RUN) & |snoop_send_reg;
      assign m_want_wbgo[entry] = valid_reg & (phase_reg == PHASE_RUN) & wbgo_send_reg;
      assign m_want_read[entry] = valid_reg & read_send_reg;
      assign m_want_write[entry] = valid_reg & write_send_reg;
      assign m_want_grant[entry] = valid_reg & grant_send_reg;
      assign m_want_end[entry] = valid_reg & (phase_reg == PHASE_END);
      assign m_line[entry*LINE_W+:LINE_W] = line_reg;
      assign m_link[entry*`KMR_LINK_W+:`KMR_LINK_W] = link_reg;
      assign m_op[entry*`KMR_LOP_W+:`KMR_LOP_W] = op_reg;
      assign m_src_tag[entry*`KMR_TAG_W+:`KMR_TAG_W] = src_tag_reg;
      assign m_contended[entry] = contended_reg;
      assign m_snoop_mask[entry*TARGETS+:TARGETS] = snoop_send_reg;
      assign m_snoop_op[entry*2*TARGETS+:2*TARGETS] = snoop_op_reg;
      assign m_grant_owned[entry] = grant_owned_reg;
      assign m_held[entry] = held_reg;
      assign m_way[entry*WAY_W+:WAY_W] = way_reg;
      assign m_update_entry[entry*DATA_W+:DATA_W] = update_entry;
      assign m_grant_err[entry] = grant_err_reg;
      assign m_poison[entry] = poison_reg;
      assign clean_match[entry] = valid_reg & (line_reg == s_clean_line);
      assign wait_vector[entry*LINKS+:LINKS] = wait_links & {LINKS{expire}};
      assign timeout_pending[entry] = timeout_report_reg;
      assign timeout_link_vector[entry*`KMR_LINK_W+:`KMR_LINK_W] = timeout_link_reg;
      assign lost_pending[entry] = lost_report_reg;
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

  reg [LINKS-1:0] contain_next;
  reg [LINKS-1:0] contain_reg;

  always @* begin : b_contain
    integer index;
    contain_next = {LINKS{1'b0}};
    for (index = 0; index < ENTRIES; index = index + 1) begin
      contain_next = contain_next | wait_vector[index*LINKS+:LINKS];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      contain_reg <= {LINKS{1'b0}};
    end else begin
      contain_reg <= contain_next;
    end
  end

  assign m_contain_link = contain_reg;
  assign m_timeout_valid = |timeout_pending;
  assign m_timeout_link = timeout_link_vector[timeout_index*`KMR_LINK_W+:`KMR_LINK_W];
  assign m_timeout_line = m_line[timeout_index*LINE_W+:LINE_W];
  assign m_lost_valid = |lost_pending;
  assign m_lost_line = m_line[lost_index*LINE_W+:LINE_W];
  assign m_err_protocol = |protocol_error;

endmodule
