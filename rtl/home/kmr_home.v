`include "kmr_defs.vh"

module kmr_home (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_SOCKET_W-1:0] socket_id,
    input [15:0] cfg_hold,
    input [`KMR_LINKS-1:0] link_up,
    input [`KMR_LINKS-1:0] link_down,
    input [19:0] cfg_timeout_snoop,
    output m_init_done,
    output m_home_open,

    // link side in: RdShared, RdUnique, WriteBack, Evict (links 0-2 and local 3)
    input s_ln_req_valid,
    output s_ln_req_ready,
    input [`KMR_LINK_W-1:0] s_ln_req_link,
    input [`KMR_LMSG_W-1:0] s_ln_req_msg,
    // CompAck and SnpResp
    input s_ln_rsp_valid,
    output s_ln_rsp_ready,
    input [`KMR_LINK_W-1:0] s_ln_rsp_link,
    input [`KMR_LMSG_W-1:0] s_ln_rsp_msg,
    // SnpRespData and WbData beats
    input s_ln_dat_valid,
    output s_ln_dat_ready,
    input [`KMR_LINK_W-1:0] s_ln_dat_link,
    input [`KMR_LDAT_HDR_W-1:0] s_ln_dat_hdr,
    input [`KMR_BEAT_W-1:0] s_ln_dat_beat,
    // link side out: snoops (link 3 = this socket's own clusters), WbGo, Data
    output m_ln_snp_valid,
    input m_ln_snp_ready,
    output [`KMR_LINK_W-1:0] m_ln_snp_link,
    output [`KMR_LMSG_W-1:0] m_ln_snp_msg,
    output m_ln_rsp_valid,
    input m_ln_rsp_ready,
    output [`KMR_LINK_W-1:0] m_ln_rsp_link,
    output [`KMR_LMSG_W-1:0] m_ln_rsp_msg,
    output m_ln_dat_valid,
    input m_ln_dat_ready,
    output [`KMR_LINK_W-1:0] m_ln_dat_link,
    output [`KMR_LDAT_HDR_W-1:0] m_ln_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_ln_dat_beat,

    // memory, this slice's share of kmr_mem (tag = {slice, entry})
    output m_mem_rd_valid,
    input m_mem_rd_ready,
    output [`KMR_TAG_W-1:0] m_mem_rd_tag,
    output [`KMR_LINE_W-1:0] m_mem_rd_line,
    output m_mem_wr_valid,
    input m_mem_wr_ready,
    output [`KMR_TAG_W-1:0] m_mem_wr_tag,
    output [`KMR_LINE_W-1:0] m_mem_wr_line,
    output [2*`KMR_BEAT_W-1:0] m_mem_wr_data,
    output [1:0] m_mem_wr_poison,
    input s_mem_rdata_valid,
    input [`KMR_TAG_W-1:0] s_mem_rdata_tag,
    input s_mem_rdata_beat,
    input [`KMR_BEAT_W-1:0] s_mem_rdata_data,
    input s_mem_rdata_poison,
    input s_mem_wresp_valid,
    input [`KMR_TAG_W-1:0] s_mem_wresp_tag,
    input s_mem_wresp_err,

    // directory scrub walk from the engine's scrubber
    input s_dir_scrub_valid,
    input [`KMR_DIR_SET_W-1:0] s_dir_scrub_set,

    // INJECT for this slice's directory, ARM already decoded
    input cfg_inject_arm,
    input [5:0] cfg_inject_bit,
    input cfg_inject_double,
    output m_inject_done,

    // RAS events
    output [`KMR_DIR_ERR_W-1:0] m_err_dir_ce,
    output [`KMR_DIR_ERR_W-1:0] m_err_dir_ue,
    output [`KMR_LINE_W-1:0] m_err_dir_ce_line,
    output [`KMR_LINE_W-1:0] m_err_dir_ue_line,
    output [`KMR_HOME_ERR_SOURCES-1:0] m_err_protocol,
    output m_err_poison,
    output [`KMR_LINK_W-1:0] m_err_poison_link,
    output [`KMR_LINE_W-1:0] m_err_poison_line,

    // socket timeouts, lines lost with a contained link, and the end of its clean-up
    output [`KMR_LINKS-1:0] m_contain_link,
    output m_timeout_valid,
    input m_timeout_ready,
    output [`KMR_LINK_W-1:0] m_timeout_link,
    output [`KMR_LINE_W-1:0] m_timeout_line,
    output m_lost_valid,
    output [`KMR_LINE_W-1:0] m_lost_line,
    output [`KMR_LINKS-1:0] m_cleanup_done
);

  localparam ENTRIES = `KMR_HT_ENTRIES;
  localparam RESERVED = `KMR_HT_RESERVED;
  localparam INDEX_W = `KMR_ENTRY_W;
  localparam ENTRY_INDEX_W = $clog2(ENTRIES);
  localparam LINKS = `KMR_LINKS;
  localparam TARGETS = `KMR_LINKS + 1;
  localparam LINE_W = `KMR_LINE_W;
  localparam TAG_W = `KMR_TAG_W;
  localparam LINK_W = `KMR_LINK_W;
  localparam WAYS = `KMR_DIR_WAYS;
  localparam WAY_W = `KMR_DIR_WAY_W;
  localparam SET_W = `KMR_DIR_SET_W;
  localparam DATA_W = `KMR_DIR_DATA_W;
  // as KMR_DIR_E_STATE
  localparam STATE_LSB = DATA_W - 2;
  localparam LATENCY = 7;
  localparam [1:0] OP_LOOKUP = 2'd0;
  localparam WAIT_W = 13;

  // The entries, their decisions and the walks see a contained link from the cycle after the
  // intake does, because link_down reaches every entry. The intake drops the link's messages at
  // once, so no entry takes an answer from a link after it is contained.
  reg [LINKS-1:0] link_down_reg;

  always @(posedge clk) begin
    if (rst) begin
      link_down_reg <= {LINKS{1'b0}};
    end else begin
      link_down_reg <= link_down;
    end
  end

  // directory
  wire dir_init_done;
  wire lookup_valid;
  wire lookup_ready;
  wire lookup_release;
  wire [LINE_W-1:0] lookup_line;
  wire walk_ready;
  wire busy_valid;
  wire [SET_W-1:0] busy_set;
  wire [WAYS-1:0] busy_ways;
  wire result_valid;
  wire [1:0] result_op;
  wire [LINE_W-1:0] result_line;
  wire [SET_W-1:0] result_set;
  wire result_hit;
  wire [WAY_W-1:0] result_hit_way;
  wire [LINKS-1:0] result_sharers;
  wire result_owned;
  wire result_bcast;
  wire result_victim_valid;
  wire result_victim_free;
  wire [WAY_W-1:0] result_victim_way;
  wire [LINE_W-1:0] result_victim_line;
  wire [LINKS-1:0] result_victim_sharers;
  wire result_victim_owned;
  wire update_valid;
  wire update_ready;
  wire [SET_W-1:0] update_set;
  wire [WAY_W-1:0] update_way;
  wire [DATA_W-1:0] update_entry;
  wire dir_ce_valid;
  wire [`KMR_DIR_ERR_W-1:0] dir_ce_count;
  wire [LINE_W-1:0] dir_ce_line;
  wire dir_ue_valid;
  wire [`KMR_DIR_ERR_W-1:0] dir_ue_count;
  wire [LINE_W-1:0] dir_ue_line;
  wire [WAYS*DATA_W-1:0] dir_result_entries;
  wire [WAYS-1:0] dir_result_busy;
  wire [WAY_W-1:0] dir_err_ce_way;
  wire [WAY_W-1:0] dir_err_ue_way;
  wire walk_valid;
  wire [SET_W-1:0] walk_set;
  wire scrub_valid;
  wire scrub_ready;
  wire [SET_W-1:0] scrub_set;

  kmr_dir u_dir (
      .clk(clk),
      .rst(rst),
      .socket_id(socket_id),
      .slice_id(slice_id),
      .m_init_done(dir_init_done),
      .s_lookup_valid(lookup_valid),
      .s_lookup_ready(lookup_ready),
      .s_lookup_release(lookup_release),
      .s_lookup_line(lookup_line),
      .s_walk_valid(walk_valid),
      .s_walk_ready(walk_ready),
      .s_walk_set(walk_set),
      .s_scrub_valid(scrub_valid),
      .s_scrub_ready(scrub_ready),
      .s_scrub_set(scrub_set),
      .m_busy_valid(busy_valid),
      .m_busy_set(busy_set),
      .s_busy_ways(busy_ways),
      .m_result_valid(result_valid),
      .m_result_op(result_op),
      .m_result_line(result_line),
      .m_result_set(result_set),
      .m_result_hit(result_hit),
      .m_result_hit_way(result_hit_way),
      .m_result_sharers(result_sharers),
      .m_result_owned(result_owned),
      .m_result_bcast(result_bcast),
      .m_result_victim_valid(result_victim_valid),
      .m_result_victim_free(result_victim_free),
      .m_result_victim_way(result_victim_way),
      .m_result_victim_line(result_victim_line),
      .m_result_victim_sharers(result_victim_sharers),
      .m_result_victim_owned(result_victim_owned),
      .m_result_entries(dir_result_entries),
      .m_result_busy(dir_result_busy),
      .s_update_valid(update_valid),
      .s_update_ready(update_ready),
      .s_update_set(update_set),
      .s_update_way(update_way),
      .s_update_entry(update_entry),
      .m_err_ce_valid(dir_ce_valid),
      .m_err_ce_count(dir_ce_count),
      .m_err_ce_way(dir_err_ce_way),
      .m_err_ce_line(dir_ce_line),
      .m_err_ue_valid(dir_ue_valid),
      .m_err_ue_count(dir_ue_count),
      .m_err_ue_way(dir_err_ue_way),
      .m_err_ue_line(dir_ue_line),
      .s_inject_arm(cfg_inject_arm),
      .s_inject_bit(cfg_inject_bit),
      .s_inject_double(cfg_inject_double),
      .m_inject_done(m_inject_done)
  );

  // scrub walk and the clean-up walk of contained links
  wire [LINE_W-1:0] clean_line;
  wire clean_alloc;
  wire clean_wait;
  wire clean_busy;
  wire [LINKS-1:0] link_cleaning;
  wire [LINKS-1:0] cleanup_done;
  wire reserved_free;
  wire victim_alloc;

  kmr_home_walk u_walk (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .socket_id(socket_id),
      .cfg_hold(cfg_hold),
      .link_down(link_down_reg),
      .s_scrub_valid(s_dir_scrub_valid),
      .s_scrub_set(s_dir_scrub_set),
      .m_walk_valid(walk_valid),
      .s_walk_ready(walk_ready),
      .m_walk_set(walk_set),
      .m_scrub_valid(scrub_valid),
      .s_scrub_ready(scrub_ready),
      .m_scrub_set(scrub_set),
      .s_result_valid(result_valid),
      .s_result_op(result_op),
      .s_result_entries(dir_result_entries),
      .m_clean_line(clean_line),
      .s_reserved_free(reserved_free),
      .s_victim_alloc(victim_alloc),
      .s_clean_busy(clean_busy),
      .m_clean_alloc(clean_alloc),
      .m_clean_wait(clean_wait),
      .m_cleaning(link_cleaning),
      .m_cleanup_done(cleanup_done)
  );

  assign m_cleanup_done = cleanup_done;

  // registered requests and answers, and the opening after reset
  wire insert_valid;
  wire insert_ready;
  wire insert_block;
  wire [LINE_W-1:0] insert_line;
  wire [LINK_W-1:0] insert_link;
  wire [`KMR_LOP_W-1:0] insert_op;
  wire [TAG_W-1:0] insert_src_tag;
  wire rsp_valid;
  wire [INDEX_W-1:0] rsp_index;
  wire rsp_ack;
  wire [LINK_W-1:0] rsp_link;
  wire rsp_keep;
  wire rsp_hit;
  wire [1:0] ingress_error;

  kmr_home_ingress u_ingress (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .cfg_hold(cfg_hold),
      .link_up(link_up),
      .link_down(link_down),
      .s_init_done(dir_init_done),
      .m_home_open(m_home_open),
      .s_ln_req_valid(s_ln_req_valid),
      .s_ln_req_ready(s_ln_req_ready),
      .s_ln_req_link(s_ln_req_link),
      .s_ln_req_msg(s_ln_req_msg),
      .m_insert_valid(insert_valid),
      .m_insert_ready(insert_ready),
      .m_insert_line(insert_line),
      .m_insert_link(insert_link),
      .m_insert_op(insert_op),
      .m_insert_src_tag(insert_src_tag),
      .s_ln_rsp_valid(s_ln_rsp_valid),
      .s_ln_rsp_ready(s_ln_rsp_ready),
      .s_ln_rsp_link(s_ln_rsp_link),
      .s_ln_rsp_msg(s_ln_rsp_msg),
      .m_rsp_valid(rsp_valid),
      .m_rsp_index(rsp_index),
      .m_rsp_ack(rsp_ack),
      .m_rsp_link(rsp_link),
      .m_rsp_keep(rsp_keep),
      .m_rsp_hit(rsp_hit),
      .m_err_protocol(ingress_error)
  );

  assign m_init_done = dir_init_done;

  // a live victim takes its line's chain this cycle, so a request for that line waits
  assign insert_block = (result_valid & result_victim_valid & ~result_victim_free
      & (result_victim_line == insert_line)) | (clean_alloc & (clean_line == insert_line));

  // entry table
  wire [ENTRIES-1:0] entry_valid;
  wire [ENTRIES-1:0] entry_active;
  wire [ENTRIES-1:0] entry_open_write;
  wire [ENTRIES-1:0] entry_open_ack;
  wire [ENTRIES-1:0] want_lookup;
  wire [ENTRIES-1:0] want_release;
  wire [ENTRIES-1:0] want_snoop;
  wire [ENTRIES-1:0] want_wbgo;
  wire [ENTRIES-1:0] want_read;
  wire [ENTRIES-1:0] want_write;
  wire [ENTRIES-1:0] want_grant;
  wire [ENTRIES-1:0] want_end;
  wire [ENTRIES*LINE_W-1:0] entry_line;
  wire [ENTRIES*LINK_W-1:0] entry_link;
  wire [ENTRIES*`KMR_LOP_W-1:0] entry_op;
  wire [ENTRIES*TAG_W-1:0] entry_src_tag;
  wire [ENTRIES-1:0] entry_contended;
  wire [ENTRIES*TARGETS-1:0] entry_snoop_mask;
  wire [ENTRIES*2*TARGETS-1:0] entry_snoop_op;
  wire [ENTRIES-1:0] entry_grant_owned;
  wire [ENTRIES-1:0] entry_held;
  wire [ENTRIES*WAY_W-1:0] entry_way;
  wire [ENTRIES*DATA_W-1:0] entry_update;
  wire victim_present;
  wire table_timeout_valid;
  wire table_timeout_ready;
  wire [LINK_W-1:0] table_timeout_link;
  wire [LINE_W-1:0] table_timeout_line;
  wire table_lost_valid;
  wire [LINE_W-1:0] table_lost_line;
  wire [ENTRIES-1:0] entry_grant_err;
  wire [ENTRIES-1:0] entry_poison;
  wire [1:0] table_error;

  // Waits are counted in steps of 256 cycles against ceil(TO_SNOOP / 256) + 1 steps, so an entry
  // times out between TO_SNOOP and TO_SNOOP + 512 cycles after its wait began.
  reg [7:0] tick_count_reg;
  reg tick_reg;
  reg [WAIT_W-1:0] wait_limit_reg;

  always @(posedge clk) begin
    if (rst) begin
      tick_count_reg <= 8'd0;
      tick_reg <= 1'b0;
      wait_limit_reg <= {WAIT_W{1'b0}};
    end else begin
      tick_count_reg <= tick_count_reg + 1'b1;
      tick_reg <= &tick_count_reg;
      wait_limit_reg <= |cfg_timeout_snoop ? {1'b0, cfg_timeout_snoop[19:8]}
          + {12'd0, |cfg_timeout_snoop[7:0]} + 1'b1 : {WAIT_W{1'b0}};
    end
  end


  // lookup issue and result tracking
  wire lookup_take;
  wire [INDEX_W-1:0] lookup_index;
  wire lookup_pick_release;
  wire flight_valid;
  wire [INDEX_W-1:0] result_index;
  wire result_mine = result_valid & (result_op == OP_LOOKUP) & flight_valid;

  // A broadcast way is freed only by a release lookup, so a set whose other ways are all held is
  // as full as one whose every way is held, and its reads park.
  wire [WAYS-1:0] result_bcast_ways;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_bcast_way
      assign result_bcast_ways[way] =
          dir_result_entries[way*DATA_W+STATE_LSB+:2] == `KMR_DIR_ST_BCAST;
    end
  endgenerate

  // result decision
  wire decide_retry;
  wire decide_park;
  wire result_queued;
  wire result_queue_head;
  wire queue_waiting;
  wire decide_held;
  wire [WAY_W-1:0] decide_way;
  wire [LINKS-1:0] decide_sharers;
  wire decide_owned;
  wire [TARGETS-1:0] decide_snoop;
  wire [2*TARGETS-1:0] decide_snoop_op;
  wire decide_bcast;
  wire decide_wb_owner;
  wire decide_victim;

  kmr_home_decide u_decide (
      .s_op(entry_op[result_index*`KMR_LOP_W+:`KMR_LOP_W]),
      .s_link(entry_link[result_index*LINK_W+:LINK_W]),
      .s_contended(entry_contended[result_index[ENTRY_INDEX_W-1:0]]),
      .s_lost(link_down_reg),
      .s_cleaned(cleanup_done),
      .s_hit(result_hit),
      .s_hit_way(result_hit_way),
      .s_sharers(result_sharers),
      .s_owned(result_owned),
      .s_bcast(result_bcast),
      .s_victim_valid(result_victim_valid),
      .s_victim_free(result_victim_free),
      .s_victim_way(result_victim_way),
      .s_victim_sharers(result_victim_sharers),
      .s_victim_present(victim_present),
      .s_reserved_free(reserved_free & ~clean_wait),
      .s_set_full(&(dir_result_busy | result_bcast_ways)),
      .s_queued(result_queued),
      .s_queue_head(result_queue_head),
      .s_queue_waiting(queue_waiting),
      .m_retry(decide_retry),
      .m_park(decide_park),
      .m_held(decide_held),
      .m_way(decide_way),
      .m_sharers(decide_sharers),
      .m_owned(decide_owned),
      .m_snoop(decide_snoop),
      .m_snoop_op(decide_snoop_op),
      .m_bcast(decide_bcast),
      .m_wb_owner(decide_wb_owner),
      .m_victim_alloc(decide_victim)
  );

  assign victim_alloc = result_mine & decide_victim;

  // directory writes of the end stream and release lookups, which wake the head of their set's way
  // queue
  reg way_written_reg;
  reg [SET_W-1:0] way_written_set_reg;
  reg count_written_reg;
  reg [SET_W-1:0] count_written_set_reg;

  always @(posedge clk) begin
    if (rst) begin
      way_written_reg   <= 1'b0;
      count_written_reg <= 1'b0;
    end else begin
      way_written_reg   <= update_valid & update_ready;
      count_written_reg <= lookup_valid & lookup_ready & lookup_release;
    end
    way_written_set_reg   <= update_set;
    count_written_set_reg <= `KMR_DIR_SET_OF(lookup_line);
  end

  // stream picks
  wire snoop_take;
  wire [INDEX_W-1:0] snoop_index;
  wire [LINK_W-1:0] snoop_link;
  wire wbgo_take;
  wire [INDEX_W-1:0] wbgo_index;
  wire read_take;
  wire [INDEX_W-1:0] read_index;
  wire write_take;
  wire [INDEX_W-1:0] write_index;
  wire grant_take;
  wire [INDEX_W-1:0] grant_index;
  wire end_take;
  wire [INDEX_W-1:0] end_index;

  // answers
  wire data_valid;
  wire [INDEX_W-1:0] data_index;
  wire data_wb;
  wire data_cancel;
  wire data_beat;
  wire [LINK_W-1:0] data_link;
  wire rdata_valid;
  wire [INDEX_W-1:0] rdata_index;
  wire rdata_beat;
  wire wresp_valid = s_mem_wresp_valid & (s_mem_wresp_tag[TAG_W-1:INDEX_W] == slice_id);

  kmr_home_table #(
      .ENTRIES (ENTRIES),
      .RESERVED(RESERVED)
  ) u_table (
      .clk(clk),
      .rst(rst),
      .link_down(link_down_reg),
      .link_cleaning(link_cleaning),
      .s_insert_valid(insert_valid),
      .s_insert_ready(insert_ready),
      .s_insert_block(insert_block),
      .s_insert_line(insert_line),
      .s_insert_link(insert_link),
      .s_insert_op(insert_op),
      .s_insert_src_tag(insert_src_tag),
      .s_victim_line(result_victim_line),
      .m_victim_present(victim_present),
      .m_reserved_free(reserved_free),
      .s_victim_alloc(victim_alloc),
      .s_victim_way(result_victim_way),
      .s_victim_sharers(result_victim_sharers),
      .s_victim_owned(result_victim_owned),
      .s_victim_waiter(result_index),
      .s_clean_line(clean_line),
      .s_clean_alloc(clean_alloc),
      .m_clean_busy(clean_busy),
      .s_lookup_take(lookup_take),
      .s_lookup_index(lookup_index),
      .s_lookup_release(lookup_pick_release),
      .s_result_valid(result_mine),
      .s_result_index(result_index),
      .s_result_retry(decide_retry),
      .s_result_park(decide_park),
      .s_result_set(result_set),
      .s_result_held(decide_held),
      .s_result_way(decide_way),
      .s_result_sharers(decide_sharers),
      .s_result_owned(decide_owned),
      .s_result_snoop(decide_snoop),
      .s_result_snoop_op(decide_snoop_op),
      .s_result_bcast(decide_bcast),
      .s_result_wb_owner(decide_wb_owner),
      .s_result_victim_wait(decide_victim),
      .s_way_written(way_written_reg),
      .s_way_written_set(way_written_set_reg),
      .s_count_written(count_written_reg),
      .s_count_written_set(count_written_set_reg),
      .m_result_queued(result_queued),
      .m_result_queue_head(result_queue_head),
      .m_queue_waiting(queue_waiting),
      .s_snoop_take(snoop_take),
      .s_snoop_index(snoop_index),
      .s_snoop_link(snoop_link),
      .s_wbgo_take(wbgo_take),
      .s_wbgo_index(wbgo_index),
      .s_read_take(read_take),
      .s_read_index(read_index),
      .s_write_take(write_take),
      .s_write_index(write_index),
      .s_grant_take(grant_take),
      .s_grant_index(grant_index),
      .s_end_take(end_take),
      .s_end_index(end_index),
      .s_rsp_valid(rsp_valid),
      .s_rsp_index(rsp_index),
      .s_rsp_ack(rsp_ack),
      .s_rsp_link(rsp_link),
      .s_rsp_keep(rsp_keep),
      .s_rsp_hit(rsp_hit),
      .s_data_valid(data_valid),
      .s_data_index(data_index),
      .s_data_wb(data_wb),
      .s_data_cancel(data_cancel),
      .s_data_beat(data_beat),
      .s_data_link(data_link),
      .s_rdata_valid(rdata_valid),
      .s_rdata_index(rdata_index),
      .s_rdata_beat(rdata_beat),
      .s_wresp_valid(wresp_valid),
      .s_wresp_index(s_mem_wresp_tag[INDEX_W-1:0]),
      .s_busy_set(busy_set),
      .m_busy_ways(busy_ways),
      .m_valid(entry_valid),
      .m_active(entry_active),
      .m_open_write(entry_open_write),
      .m_open_ack(entry_open_ack),
      .m_want_lookup(want_lookup),
      .m_want_release(want_release),
      .m_want_snoop(want_snoop),
      .m_want_wbgo(want_wbgo),
      .m_want_read(want_read),
      .m_want_write(want_write),
      .m_want_grant(want_grant),
      .m_want_end(want_end),
      .m_line(entry_line),
      .m_link(entry_link),
      .m_op(entry_op),
      .m_src_tag(entry_src_tag),
      .m_contended(entry_contended),
      .m_snoop_mask(entry_snoop_mask),
      .m_snoop_op(entry_snoop_op),
      .m_grant_owned(entry_grant_owned),
      .m_held(entry_held),
      .m_way(entry_way),
      .m_update_entry(entry_update),
      .m_grant_err(entry_grant_err),
      .m_poison(entry_poison),
      .s_tick(tick_reg),
      .s_wait_limit(wait_limit_reg),
      .m_contain_link(m_contain_link),
      .m_timeout_valid(table_timeout_valid),
      .m_timeout_ready(table_timeout_ready),
      .m_timeout_link(table_timeout_link),
      .m_timeout_line(table_timeout_line),
      .m_lost_valid(table_lost_valid),
      .m_lost_ready(1'b1),
      .m_lost_line(table_lost_line),
      .m_err_protocol(table_error)
  );

  kmr_home_issue #(
      .ENTRIES(ENTRIES),
      .LATENCY(LATENCY)
  ) u_issue (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .s_want_lookup(want_lookup),
      .s_want_release(want_release),
      .s_want_snoop(want_snoop),
      .s_want_wbgo(want_wbgo),
      .s_want_read(want_read),
      .s_want_end(want_end),
      .s_line(entry_line),
      .s_link(entry_link),
      .s_src_tag(entry_src_tag),
      .s_snoop_mask(entry_snoop_mask),
      .s_snoop_op(entry_snoop_op),
      .s_held(entry_held),
      .s_way(entry_way),
      .s_update_entry(entry_update),
      .m_lookup_take(lookup_take),
      .m_lookup_index(lookup_index),
      .m_lookup_release(lookup_pick_release),
      .m_lookup_valid(lookup_valid),
      .s_lookup_ready(lookup_ready),
      .m_lookup_line(lookup_line),
      .m_lookup_release_op(lookup_release),
      .m_result_valid(flight_valid),
      .m_result_index(result_index),
      .m_snoop_take(snoop_take),
      .m_snoop_index(snoop_index),
      .m_snoop_link(snoop_link),
      .m_ln_snp_valid(m_ln_snp_valid),
      .m_ln_snp_ready(m_ln_snp_ready),
      .m_ln_snp_link(m_ln_snp_link),
      .m_ln_snp_msg(m_ln_snp_msg),
      .m_wbgo_take(wbgo_take),
      .m_wbgo_index(wbgo_index),
      .m_ln_rsp_valid(m_ln_rsp_valid),
      .m_ln_rsp_ready(m_ln_rsp_ready),
      .m_ln_rsp_link(m_ln_rsp_link),
      .m_ln_rsp_msg(m_ln_rsp_msg),
      .m_read_take(read_take),
      .m_read_index(read_index),
      .m_mem_rd_valid(m_mem_rd_valid),
      .m_mem_rd_ready(m_mem_rd_ready),
      .m_mem_rd_tag(m_mem_rd_tag),
      .m_mem_rd_line(m_mem_rd_line),
      .m_end_take(end_take),
      .m_end_index(end_index),
      .m_update_valid(update_valid),
      .s_update_ready(update_ready),
      .m_update_set(update_set),
      .m_update_way(update_way),
      .m_update_entry(update_entry)
  );

  wire data_error;
  wire [2:0] data_overflow;

  kmr_home_data #(
      .ENTRIES(ENTRIES)
  ) u_data (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .link_down(link_down),
      .s_ln_dat_valid(s_ln_dat_valid),
      .s_ln_dat_ready(s_ln_dat_ready),
      .s_ln_dat_link(s_ln_dat_link),
      .s_ln_dat_hdr(s_ln_dat_hdr),
      .s_ln_dat_beat(s_ln_dat_beat),
      .m_data_valid(data_valid),
      .m_data_index(data_index),
      .m_data_wb(data_wb),
      .m_data_cancel(data_cancel),
      .m_data_beat(data_beat),
      .m_data_link(data_link),
      .s_mem_rdata_valid(s_mem_rdata_valid & (s_mem_rdata_tag[TAG_W-1:INDEX_W] == slice_id)),
      .s_mem_rdata_tag(s_mem_rdata_tag),
      .s_mem_rdata_beat(s_mem_rdata_beat),
      .s_mem_rdata_data(s_mem_rdata_data),
      .s_mem_rdata_poison(s_mem_rdata_poison),
      .m_rdata_valid(rdata_valid),
      .m_rdata_index(rdata_index),
      .m_rdata_beat(rdata_beat),
      .s_want_grant(want_grant),
      .s_link(entry_link),
      .s_src_tag(entry_src_tag),
      .s_grant_owned(entry_grant_owned),
      .s_grant_err(entry_grant_err),
      .m_grant_take(grant_take),
      .m_grant_index(grant_index),
      .m_ln_dat_valid(m_ln_dat_valid),
      .m_ln_dat_ready(m_ln_dat_ready),
      .m_ln_dat_link(m_ln_dat_link),
      .m_ln_dat_hdr(m_ln_dat_hdr),
      .m_ln_dat_beat(m_ln_dat_beat),
      .s_want_write(want_write),
      .s_line(entry_line),
      .s_poison(entry_poison),
      .m_write_take(write_take),
      .m_write_index(write_index),
      .m_mem_wr_valid(m_mem_wr_valid),
      .m_mem_wr_ready(m_mem_wr_ready),
      .m_mem_wr_tag(m_mem_wr_tag),
      .m_mem_wr_line(m_mem_wr_line),
      .m_mem_wr_data(m_mem_wr_data),
      .m_mem_wr_poison(m_mem_wr_poison),
      .m_err_protocol(data_error),
      .m_err_overflow(data_overflow),
      .m_err_poison(m_err_poison),
      .m_err_poison_link(m_err_poison_link),
      .m_err_poison_line(m_err_poison_line)
  );

  // timeout and lost-line reports leave through registers, because the table picks them from all
  // entries
  reg timeout_valid_reg;
  reg [LINK_W-1:0] timeout_link_reg;
  reg [LINE_W-1:0] timeout_line_reg;
  reg lost_valid_reg;
  reg [LINE_W-1:0] lost_line_reg;

  assign table_timeout_ready = ~timeout_valid_reg | m_timeout_ready;

  always @(posedge clk) begin
    if (rst) begin
      timeout_valid_reg <= 1'b0;
      lost_valid_reg <= 1'b0;
    end else begin
      if (table_timeout_ready) begin
        timeout_valid_reg <= table_timeout_valid;
      end
      lost_valid_reg <= table_lost_valid;
    end
    if (table_timeout_ready) begin
      timeout_link_reg <= table_timeout_link;
      timeout_line_reg <= table_timeout_line;
    end
    lost_line_reg <= table_lost_line;
  end

  assign m_timeout_valid = timeout_valid_reg;
  assign m_timeout_link = timeout_link_reg;
  assign m_timeout_line = timeout_line_reg;
  assign m_lost_valid = lost_valid_reg;
  assign m_lost_line = lost_line_reg;

  // events, one protocol error bit per source
  reg [`KMR_HOME_ERR_SOURCES-1:0] protocol_reg;

  always @(posedge clk) begin
    if (rst) begin
      protocol_reg <= {`KMR_HOME_ERR_SOURCES{1'b0}};
    end else begin
      protocol_reg <= {table_error, data_overflow, data_error, ingress_error};
    end
  end

  assign m_err_dir_ce = dir_ce_count;
  assign m_err_dir_ue = dir_ue_count;
  assign m_err_dir_ce_line = dir_ce_valid ? dir_ce_line : {LINE_W{1'b0}};
  assign m_err_dir_ue_line = dir_ue_valid ? dir_ue_line : {LINE_W{1'b0}};
  assign m_err_protocol = protocol_reg;

  wire unused = ^{busy_valid, result_line, result_victim_owned, entry_valid, entry_active,
                  entry_open_write, entry_open_ack,
                  s_mem_wresp_err, dir_result_entries,
                  dir_err_ce_way, dir_err_ue_way};

endmodule
