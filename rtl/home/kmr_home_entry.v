`include "kmr_defs.vh"

module kmr_home_entry #(
    parameter RESERVED_ENTRY = 0,
    parameter WAIT_W = 13
) (
    input clk,
    input rst,
    input [`KMR_LINKS-1:0] link_down,
    input [`KMR_LINKS-1:0] link_cleaning,

    // allocation and chain
    input s_insert,
    input s_insert_read,
    input [`KMR_LINE_W-1:0] s_insert_line,
    input [`KMR_LINK_W-1:0] s_insert_link,
    input [`KMR_LOP_W-1:0] s_insert_op,
    input [`KMR_TAG_W-1:0] s_insert_src_tag,
    input [`KMR_ENTRY_W-1:0] s_insert_index,
    input s_has_predecessor,
    input s_victim,
    input [`KMR_LINE_W-1:0] s_victim_line,
    input [`KMR_DIR_WAY_W-1:0] s_victim_way,
    input [`KMR_LINKS-1:0] s_victim_sharers,
    input s_victim_owned,
    input [`KMR_ENTRY_W-1:0] s_victim_waiter,
    input s_clean,
    input [`KMR_LINE_W-1:0] s_clean_line,
    input s_clean_predecessor,
    input [`KMR_ENTRY_W-1:0] s_reserved_index,
    input s_chain_insert,
    input s_chain_clean,
    input s_wake,
    input s_done,
    input s_done_failed,

    // directory lookup and result
    input s_lookup,
    input s_lookup_release,
    input s_result,
    input s_result_retry,
    input s_result_park,
    input s_result_held,
    input [`KMR_DIR_WAY_W-1:0] s_result_way,
    input [`KMR_LINKS-1:0] s_result_sharers,
    input s_result_owned,
    input [`KMR_LINKS:0] s_result_snoop,
    input [2*(`KMR_LINKS+1)-1:0] s_result_snoop_op,
    input s_result_bcast,
    input s_result_wb_owner,
    input s_result_victim_wait,

    // stream picks
    input s_snoop,
    input [`KMR_LINK_W-1:0] s_snoop_link,
    input s_wbgo,
    input s_read,
    input s_write,
    input s_grant,
    input s_end,

    // answers addressed to this entry
    input s_rsp,
    input s_rsp_ack,
    input [`KMR_LINK_W-1:0] s_rsp_link,
    input s_rsp_keep,
    input s_rsp_hit,
    input s_data,
    input s_data_wb,
    input s_data_cancel,
    input s_data_beat,
    input [`KMR_LINK_W-1:0] s_data_link,
    input s_rdata,
    input s_rdata_beat,
    input s_wresp,

    // way queue of the set: a way write or release lookup, the queue's tail search, and links
    // from the table
    input s_way_written,
    input [`KMR_DIR_SET_W-1:0] s_way_written_set,
    input s_count_written,
    input [`KMR_DIR_SET_W-1:0] s_count_written_set,
    input [`KMR_DIR_SET_W-1:0] s_result_set,
    input s_queue_empty,
    input s_queue_link,
    input [`KMR_ENTRY_W-1:0] s_queue_link_index,
    input s_queue_promote,

    input [`KMR_DIR_SET_W-1:0] s_busy_set,
    input s_tick,
    input [WAIT_W-1:0] s_wait_limit,
    input s_timeout_taken,
    input s_lost_taken,

    // chain and search
    output m_valid,
    output m_tail,
    output m_same_line,
    output m_victim_match,
    output m_clean_match,
    output m_next_valid,
    output [`KMR_ENTRY_W-1:0] m_next_index,
    output [`KMR_ENTRY_W-1:0] m_waiter_index,
    output m_victim_entry,
    output m_failed,
    output m_cleaning,
    output [`KMR_DIR_WAYS-1:0] m_busy_ways,
    output m_queued,
    output m_queue_head,
    output m_queue_tail_match,
    output m_queue_next_valid,
    output [`KMR_ENTRY_W-1:0] m_queue_next,

    // state toward the arbiters
    output m_active,
    output m_open_write,
    output m_open_ack,
    output m_want_lookup,
    output m_want_release,
    output m_want_snoop,
    output m_want_wbgo,
    output m_want_read,
    output m_want_write,
    output m_want_grant,
    output m_want_end,
    output [`KMR_LINE_W-1:0] m_line,
    output [`KMR_LINK_W-1:0] m_link,
    output [`KMR_LOP_W-1:0] m_op,
    output [`KMR_TAG_W-1:0] m_src_tag,
    output m_contended,
    output [`KMR_LINKS:0] m_snoop_mask,
    output [2*(`KMR_LINKS+1)-1:0] m_snoop_op,
    output m_grant_owned,
    output m_held,
    output [`KMR_DIR_WAY_W-1:0] m_way,
    output [`KMR_DIR_DATA_W-1:0] m_update_entry,
    output m_grant_err,
    output m_poison,

    // timeout and lost-line reports
    output [`KMR_LINKS-1:0] m_wait_links,
    output m_timeout_pending,
    output [`KMR_LINK_W-1:0] m_timeout_link,
    output m_lost_pending,
    // unexpected answer and unexpected data
    output [1:0] m_err_protocol
);

  localparam LINKS = `KMR_LINKS;
  localparam TARGETS = `KMR_LINKS + 1;
  localparam LINE_W = `KMR_LINE_W;
  localparam INDEX_W = `KMR_ENTRY_W;
  localparam WAYS = `KMR_DIR_WAYS;
  localparam WAY_W = `KMR_DIR_WAY_W;
  localparam SET_W = `KMR_DIR_SET_W;
  localparam DATA_W = `KMR_DIR_DATA_W;

  localparam [2:0] PHASE_WAIT = 3'd0;
  localparam [2:0] PHASE_LOOKUP = 3'd1;
  localparam [2:0] PHASE_PENDING = 3'd2;
  localparam [2:0] PHASE_RUN = 3'd3;
  localparam [2:0] PHASE_END = 3'd4;
  localparam [2:0] PHASE_PARK = 3'd5;

  function automatic is_read;
    input [`KMR_LOP_W-1:0] op;
    begin
      is_read = (op == `KMR_LOP_RD_SHARED) | (op == `KMR_LOP_RD_UNIQUE);
    end
  endfunction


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
  reg found_reg;
  reg release_reg;
  reg [1:0] error_reg;
  reg clean_reg;
  reg failed_reg;
  reg grant_err_reg;
  reg poison_reg;
  reg [WAIT_W-1:0] wait_count_reg;
  reg expired_reg;
  reg timeout_report_reg;
  reg lost_report_reg;
  reg [`KMR_LINK_W-1:0] timeout_link_reg;
  reg queued_reg;
  reg queue_head_reg;
  reg queue_tail_reg;
  reg queue_next_valid_reg;
  reg [INDEX_W-1:0] queue_next_reg;
  reg missed_reg;

  // this entry's share of the table's strobes
  wire same_line = valid_reg & (line_reg == s_insert_line);
  wire contend = s_insert_read & same_line & ~s_end & (link_reg != s_insert_link)
      & (phase_reg == PHASE_WAIT);
  wire rsp_in = s_rsp & valid_reg;
  wire data_in = s_data & valid_reg;
  wire rdata_in = s_rdata & valid_reg;
  wire wresp_in = s_wresp & valid_reg;
  wire release_down = s_lookup & s_lookup_release;
  wire wait_enable = |s_wait_limit;

  wire read_op = is_read(op_reg);
  wire remote = link_reg != `KMR_LINK_LOCAL;
  wire [LINKS-1:0] requester = remote ? ({{(LINKS - 1) {1'b0}}, 1'b1} << link_reg) : {LINKS{1'b0}};
  wire [TARGETS-1:0] rsp_target = {{(TARGETS - 1) {1'b0}}, 1'b1} << s_rsp_link;
  wire [TARGETS-1:0] data_target = {{(TARGETS - 1) {1'b0}}, 1'b1} << s_data_link;
  wire [LINKS-1:0] rsp_sharer = rsp_target[LINKS-1:0];
  wire [LINKS-1:0] data_sharer = data_target[LINKS-1:0];
  wire [TARGETS-1:0] snoop_target = {{(TARGETS - 1) {1'b0}}, 1'b1} << s_snoop_link;
  wire [TARGETS-1:0] down_target = {1'b0, link_down};
  wire requester_down = remote & link_down[link_reg];
  wire way_retry = s_done & s_done_failed & ~failed_reg & ~requester_down;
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
  wire clean_lost = s_result & clean_poison;

  // socket timeout of the answers still awaited from live links
  wire [LINKS-1:0] wait_links = ((snoop_wait_reg[LINKS-1:0] & ~snoop_send_reg[LINKS-1:0])
      | (requester & {LINKS{(ack_wait_reg & ~grant_send_reg)
      | (wbdata_wait_reg & ~wbgo_send_reg)}})) & ~link_down;
  wire waiting = valid_reg & |wait_links;
  wire wait_restart = rsp_in | data_in | ~waiting;
  wire expire = waiting & ~wait_restart & ~expired_reg & wait_enable
      & (wait_count_reg >= s_wait_limit);
  wire answered = ~|snoop_send_reg & ~|snoop_wait_reg;
  wire [LINKS-1:0] others = sharers_reg & ~requester;
  wire grant_owned = ~|others & ~home_keep_reg;
  wire data_last = data_in & ~s_data_cancel & beats_reg[~s_data_beat];
  wire rdata_last = rdata_in & beats_reg[~s_rdata_beat];
  wire snoop_data = data_in & ~s_data_wb;
  wire wb_data = data_in & s_data_wb;
  wire rsp_remote = s_rsp_link != `KMR_LINK_LOCAL;
  wire data_remote = s_data_link != `KMR_LINK_LOCAL;
  wire decide = (phase_reg == PHASE_RUN) & ~decided_reg & (answered | (read_op & failed_reg));
  wire run_done = answered & decided_reg & ~read_send_reg & ~read_wait_reg
      & ~write_send_reg & ~write_wait_reg & ~grant_send_reg & ~ack_wait_reg
      & ~wbgo_send_reg & ~wbdata_wait_reg & ~victim_wait_reg & ~release_reg;
  wire rsp_expected = s_rsp_ack ? ack_wait_reg & ~grant_send_reg : |(snoop_wait_reg & rsp_target);
  wire data_expected = s_data_wb ? wbdata_wait_reg & (s_data_link == link_reg)
      : |(snoop_wait_reg & data_target);
  wire [DATA_W-1:0] update_entry;
  wire rsp_answer = rsp_in & ~s_rsp_ack & rsp_expected;
  wire data_answer = snoop_data & data_expected & data_last;
  wire wb_leave = wb_data & data_expected & data_last & wb_owner_reg & remote;
  wire [TARGETS-1:0] answer_clear = (rsp_target & {TARGETS{rsp_answer}})
      | (data_target & {TARGETS{data_answer}});
  wire [LINKS-1:0] sharer_clear = (rsp_sharer & {LINKS{rsp_answer & ~s_rsp_keep}})
      | (data_sharer & {LINKS{data_answer}}) | (requester & {LINKS{wb_leave}});
  wire owned_clear = (rsp_answer & |(sharers_reg & rsp_sharer))
      | (data_answer & |(sharers_reg & data_sharer)) | wb_leave;

  // A broadcast transaction lowers the count once, when it finds its line in another socket or
  // its WriteBack brings data. The count does not cover the home's own clusters.
  wire found = (rsp_answer & s_rsp_hit & rsp_remote) | (data_answer & data_remote)
      | (wb_data & data_expected & data_last);
  wire release_up = bcast_reg & ~found_reg & found;

  // A parked head looks up again when a way of its set is written, a release lookup of its set
  // lowers the broadcast count, or the head before it takes a way. A write that lands while its own
  // lookup is in flight may be missing from the result, so a head that would park then looks up
  // again instead.
  wire way_written = (s_way_written & (s_way_written_set == set_reg))
      | (s_count_written & (s_count_written_set == set_reg));
  wire queue_join = s_result & s_result_park & ~queued_reg;
  wire queue_leave = s_result & ~s_result_retry & queued_reg;
  wire queue_head = queue_join ? s_queue_empty : queue_head_reg;
  wire missed = missed_reg | way_written;
  wire park_wake = (phase_reg == PHASE_PARK) & ((queue_head_reg & way_written) | s_queue_promote);
  wire park = s_result_park & ~(queue_head & missed);

  // phase and chain
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      tail_reg <= 1'b0;
      next_valid_reg <= 1'b0;
      phase_reg <= PHASE_WAIT;
    end else begin
      if (s_insert) begin
        valid_reg <= 1'b1;
        tail_reg <= 1'b1;
        next_valid_reg <= 1'b0;
        phase_reg <= s_has_predecessor ? PHASE_WAIT : PHASE_LOOKUP;
      end else if (s_victim) begin
        valid_reg <= 1'b1;
        tail_reg <= 1'b1;
        next_valid_reg <= 1'b0;
        phase_reg <= PHASE_RUN;
      end else if (s_clean) begin
        valid_reg <= 1'b1;
        tail_reg <= 1'b1;
        next_valid_reg <= 1'b0;
        phase_reg <= s_clean_predecessor ? PHASE_WAIT : PHASE_LOOKUP;
      end else if (s_end) begin
        valid_reg <= 1'b0;
        tail_reg  <= 1'b0;
        phase_reg <= PHASE_WAIT;
      end else begin
        if (s_chain_insert | s_chain_clean) begin
          tail_reg <= 1'b0;
          next_valid_reg <= 1'b1;
        end
        if (s_wake | way_retry | park_wake) begin
          phase_reg <= PHASE_LOOKUP;
        end else if (s_lookup & ~s_lookup_release) begin
          phase_reg <= PHASE_PENDING;
        end else if (s_result) begin
          phase_reg <= ~s_result_retry ? PHASE_RUN : (park ? PHASE_PARK : PHASE_LOOKUP);
        end else if ((phase_reg == PHASE_RUN) & run_done) begin
          phase_reg <= PHASE_END;
        end
      end
    end
    if (s_chain_insert) begin
      next_reg <= s_insert_index;
    end else if (s_chain_clean) begin
      next_reg <= s_reserved_index;
    end
  end

  // way queue
  always @(posedge clk) begin
    if (rst | s_insert | s_victim | s_clean) begin
      queued_reg <= 1'b0;
      queue_head_reg <= 1'b0;
      queue_tail_reg <= 1'b0;
      queue_next_valid_reg <= 1'b0;
      missed_reg <= 1'b0;
    end else begin
      if (queue_join) begin
        queued_reg <= 1'b1;
        queue_head_reg <= s_queue_empty;
        queue_tail_reg <= 1'b1;
        queue_next_valid_reg <= 1'b0;
      end else if (queue_leave) begin
        queued_reg <= 1'b0;
        queue_head_reg <= 1'b0;
        queue_tail_reg <= 1'b0;
        queue_next_valid_reg <= 1'b0;
      end else if (s_queue_promote) begin
        queue_head_reg <= 1'b1;
      end
      if (s_queue_link) begin
        queue_tail_reg <= 1'b0;
        queue_next_valid_reg <= 1'b1;
      end
      missed_reg <= ~s_result & (missed_reg | (way_written & (phase_reg == PHASE_PENDING)));
    end
    if (s_queue_link) begin
      queue_next_reg <= s_queue_link_index;
    end
  end

  // request fields
  always @(posedge clk) begin
    if (rst) begin
      contended_reg <= 1'b0;
    end else if (s_insert | s_victim) begin
      contended_reg <= 1'b0;
    end else if (contend) begin
      contended_reg <= 1'b1;
    end
    if (s_insert) begin
      line_reg <= s_insert_line;
      set_reg <= `KMR_DIR_SET_OF(s_insert_line);
      link_reg <= s_insert_link;
      op_reg <= s_insert_op;
      src_tag_reg <= s_insert_src_tag;
    end else if (s_victim) begin
      line_reg <= s_victim_line;
      set_reg <= `KMR_DIR_SET_OF(s_victim_line);
      link_reg <= `KMR_LINK_LOCAL;
      op_reg <= `KMR_LOP_SNP_INV;
      src_tag_reg <= {`KMR_TAG_W{1'b0}};
      waiter_reg <= s_victim_waiter;
    end else if (s_clean) begin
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
      found_reg <= 1'b0;
      release_reg <= 1'b0;
      error_reg <= 2'b00;
      clean_reg <= 1'b0;
      failed_reg <= 1'b0;
      grant_err_reg <= 1'b0;
      poison_reg <= 1'b0;
      way_retry_reg <= 1'b0;
    end else begin
      error_reg <= {
        (data_in & ~data_expected) | (wb_data & data_last & ~wb_owner_reg & ~bcast_reg),
        rsp_in & ~rsp_expected
      };

      if (s_victim) begin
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
        found_reg <= 1'b0;
        release_reg <= 1'b0;
        clean_reg <= 1'b0;
        failed_reg <= 1'b0;
        grant_err_reg <= 1'b0;
        poison_reg <= 1'b0;
      end else if (s_clean) begin
        held_reg <= 1'b0;
        decided_reg <= 1'b0;
        victim_wait_reg <= 1'b0;
        found_reg <= 1'b0;
        release_reg <= 1'b0;
        clean_reg <= 1'b1;
        way_retry_reg <= 1'b0;
      end else if (s_insert) begin
        held_reg <= 1'b0;
        found_reg <= 1'b0;
        decided_reg <= 1'b0;
        victim_wait_reg <= 1'b0;
        way_retry_reg <= 1'b0;
      end else if (s_result & ~s_result_retry & ~way_retry_reg) begin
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
        found_reg <= 1'b0;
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
        snoop_send_reg <= snoop_send_reg & ~(snoop_target &{TARGETS{s_snoop}}) & ~down_target;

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
        if (s_read) begin
          read_send_reg <= 1'b0;
          read_wait_reg <= 1'b1;
        end
        if (rdata_in & read_wait_reg) begin
          beats_reg <= beats_reg | (2'b01 << s_rdata_beat);
          if (rdata_last) begin
            read_wait_reg  <= 1'b0;
            grant_send_reg <= 1'b1;
          end
        end
        if (s_write) begin
          write_send_reg <= 1'b0;
          write_wait_reg <= 1'b1;
        end
        if (wresp_in) begin
          write_wait_reg <= 1'b0;
        end
        if (s_grant) begin
          grant_send_reg <= 1'b0;
        end
        if (rsp_in & s_rsp_ack & rsp_expected) begin
          ack_wait_reg <= 1'b0;
        end
        if (s_wbgo) begin
          wbgo_send_reg <= 1'b0;
        end
        if (s_done) begin
          victim_wait_reg <= 1'b0;
        end

        // a waiter whose back-invalidation failed looks for a way again, and only for a way
        if (s_done & s_done_failed) begin
          held_reg <= 1'b0;
          way_retry_reg <= way_retry;
        end
        if (s_result & ~s_result_retry & way_retry_reg) begin
          held_reg <= s_result_held;
          way_reg <= s_result_way;
          victim_wait_reg <= s_result_victim_wait;
          way_retry_reg <= 1'b0;
        end
        found_reg   <= found_reg | release_up;
        release_reg <= (release_reg | release_up) & ~release_down;
        if (requester_down) begin
          grant_send_reg <= 1'b0;
          ack_wait_reg <= 1'b0;
          wbgo_send_reg <= 1'b0;
          wbdata_wait_reg <= 1'b0;
        end
        if (s_end) begin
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
      timeout_report_reg <= (timeout_report_reg | expire) & ~s_timeout_taken & ~s_end;
      lost_report_reg <= (lost_report_reg | clean_lost) & ~s_lost_taken;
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

  assign m_same_line = same_line;
  assign m_tail = tail_reg;
  assign m_victim_match = valid_reg & (line_reg == s_victim_line);
  assign m_next_valid = next_valid_reg;
  assign m_next_index = next_reg;
  assign m_waiter_index = waiter_reg;
  assign m_victim_entry = victim;
  assign m_failed = failed_reg;
  assign m_cleaning = valid_reg & clean_reg;
  assign m_err_protocol = error_reg;
  assign m_busy_ways = {{(WAYS - 1) {1'b0}}, held_reg & valid_reg
      & (set_reg == s_busy_set)} << way_reg;
  assign m_queued = queued_reg;
  assign m_queue_head = queued_reg & queue_head_reg;
  assign m_queue_tail_match = queued_reg & queue_tail_reg & (set_reg == s_result_set);
  assign m_queue_next_valid = queue_next_valid_reg;
  assign m_queue_next = queue_next_reg;

  assign m_valid = valid_reg;
  assign m_active = valid_reg & (phase_reg != PHASE_WAIT);
  assign m_open_write = write_send_reg | write_wait_reg;
  assign m_open_ack = ack_wait_reg | grant_send_reg;
  assign m_want_lookup = valid_reg & (phase_reg == PHASE_LOOKUP);
  assign m_want_release = valid_reg & release_reg;
  assign m_want_snoop = valid_reg & (phase_reg == PHASE_RUN) & |snoop_send_reg;
  assign m_want_wbgo = valid_reg & (phase_reg == PHASE_RUN) & wbgo_send_reg;
  assign m_want_read = valid_reg & read_send_reg;
  assign m_want_write = valid_reg & write_send_reg;
  assign m_want_grant = valid_reg & grant_send_reg;
  assign m_want_end = valid_reg & (phase_reg == PHASE_END);
  assign m_line = line_reg;
  assign m_link = link_reg;
  assign m_op = op_reg;
  assign m_src_tag = src_tag_reg;
  assign m_contended = contended_reg;
  assign m_snoop_mask = snoop_send_reg;
  assign m_snoop_op = snoop_op_reg;
  assign m_grant_owned = grant_owned_reg;
  assign m_held = held_reg;
  assign m_way = way_reg;
  assign m_update_entry = update_entry;
  assign m_grant_err = grant_err_reg;
  assign m_poison = poison_reg;
  assign m_clean_match = valid_reg & (line_reg == s_clean_line);
  assign m_wait_links = wait_links & {LINKS{expire}};
  assign m_timeout_pending = timeout_report_reg;
  assign m_timeout_link = timeout_link_reg;
  assign m_lost_pending = lost_report_reg;

endmodule
