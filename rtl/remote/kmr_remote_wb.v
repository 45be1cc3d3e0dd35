`include "kmr_defs.vh"

module kmr_remote_wb #(
    parameter WAIT_W = 13
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_LINKS-1:0] link_down,

    // dirty lines from the engine, the destination link is worked out by the caller
    input s_wb_valid,
    output s_wb_ready,
    input [`KMR_LINE_W-1:0] s_wb_line,
    input [`KMR_LINK_W-1:0] s_wb_link,
    input s_wb_beat,
    input [`KMR_BEAT_W-1:0] s_wb_data,
    input s_wb_poison,

    // a free entry, so that a line offered now is taken whatever the homes do
    output m_wb_room,

    // WriteBack toward the per-home queues, links 0-2 and the loopback
    output [`KMR_LINKS:0] m_req_valid,
    input [`KMR_LINKS:0] m_req_ready,
    output [(`KMR_LINKS+1)*`KMR_LMSG_W-1:0] m_req_msg,

    input [`KMR_LINE_W-1:0] s_wbq_line,
    output m_wbq_hit,
    output [$clog2(`KMR_WB_ENTRIES)-1:0] m_wbq_index,

    input s_wbsnp_valid,
    output s_wbsnp_ready,
    input [$clog2(`KMR_WB_ENTRIES)-1:0] s_wbsnp_index,
    input [`KMR_LINK_W-1:0] s_wbsnp_link,
    input [`KMR_TAG_W-1:0] s_wbsnp_tag,
    input [`KMR_TAG_W-1:0] s_wbsnp_src_tag,

    // WbGo from the home
    input s_rsp_valid,
    output s_rsp_ready,
    input [`KMR_LINK_W-1:0] s_rsp_link,
    input [`KMR_LMSG_W-1:0] s_rsp_msg,

    // WbData and SnpRespData beats
    output m_dat_valid,
    input m_dat_ready,
    output [`KMR_LINK_W-1:0] m_dat_link,
    output [`KMR_LDAT_HDR_W-1:0] m_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_dat_beat,

    // WbGo timeout, counted in ticks, zero limit disables it
    input s_tick,
    input [WAIT_W-1:0] s_wait_limit,
    output [`KMR_LINKS-1:0] m_contain_link,
    output m_timeout_valid,
    input m_timeout_ready,
    output [`KMR_LINK_W-1:0] m_timeout_link,
    output [`KMR_LINE_W-1:0] m_timeout_line,

    // dirty lines of a lost home, dropped one at a time
    output m_lost_valid,
    input m_lost_ready,
    output [`KMR_LINE_W-1:0] m_lost_line,

    // bad WbGo and a snoop of a writeback that is not waiting
    output [1:0] m_err_protocol
);

  localparam ENTRIES = `KMR_WB_ENTRIES;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam ENTRY_W = `KMR_ENTRY_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam LINK_W = `KMR_LINK_W;
  localparam LINKS = `KMR_LINKS;
  localparam HOMES = LINKS + 1;
  localparam TAG_W = `KMR_TAG_W;
  localparam MSG_W = `KMR_LMSG_W;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam OUT_DEPTH = 4;
  localparam COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [COUNT_W:0] OUT_SLOTS = OUT_DEPTH;
  // link, header, zero the data, end of a WriteBack entry, end of a snoop answer, entry
  localparam PENDING_W = LINK_W + HDR_W + 3 + INDEX_W;

  function [INDEX_W-1:0] lowest_index;
    input [ENTRIES-1:0] vector;
    integer index;
    begin
      lowest_index = {INDEX_W{1'b0}};
      for (index = ENTRIES - 1; index >= 0; index = index - 1) begin
        if (vector[index]) begin
          lowest_index = index[INDEX_W-1:0];
        end
      end
    end
  endfunction

  // entry state
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] valid_next;
  reg [ENTRIES-1:0] valid_kept;
  reg [ENTRIES-1:0] full_reg;
  reg [ENTRIES-1:0] full_next;
  reg [ENTRIES-1:0] go_reg;
  reg [ENTRIES-1:0] go_next;
  reg [ENTRIES-1:0] cancelled_reg;
  reg [ENTRIES-1:0] cancelled_next;
  reg [ENTRIES-1:0] snooping_reg;
  reg [ENTRIES-1:0] snooping_next;
  reg [ENTRIES-1:0] launched_reg;
  reg [ENTRIES-1:0] launched_next;
  reg [LINE_W-1:0] line_reg[0:ENTRIES-1];
  reg [LINK_W-1:0] link_reg[0:ENTRIES-1];
  reg [TAG_W-1:0] home_tag_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] open_entry_reg;
  reg drop_reg;
  reg drop_next;
  reg [1:0] error_reg;

  // Line intake, beat 0 allocates and beat 1 follows into the same entry. Ready is made of
  // registers alone, a free entry and a free lost-line report for beat 0, so it is the same for
  // every home and a line offered with room is taken.
  wire any_free;
  wire [INDEX_W-1:0] free_entry;
  wire wb_link_down;
  wire intake_room;
  wire intake;
  wire allocate;
  wire write_beat;
  wire lost_load;
  reg lost_valid_reg;
  reg second_reg;

  assign any_free = |(~valid_reg);
  assign intake_room = any_free & ~lost_valid_reg;
  assign m_wb_room = intake_room & ~rst;
  assign free_entry = lowest_index(~valid_reg);
  assign wb_link_down = (s_wb_link != `KMR_LINK_LOCAL) & link_down[s_wb_link];
  assign lost_load = ~lost_valid_reg | m_lost_ready;

  // a line for a home behind a down link is taken and dropped
  assign s_wb_ready = ~rst & (second_reg | intake_room);
  assign intake = s_wb_valid & s_wb_ready;
  assign allocate = intake & ~s_wb_beat & ~wb_link_down;
  assign write_beat = intake & (s_wb_beat ? ~drop_reg : ~wb_link_down);

  // Each home has its own queue of entries whose WriteBack is still to be sent, deep enough for
  // every entry, so that a line is taken whatever the REQ credit of its home. The WriteBacks of
  // a home behind a down link are never sent.
  genvar home;
  generate
    for (home = 0; home < HOMES; home = home + 1) begin : g_home
      localparam [LINK_W-1:0] THIS_LINK = home;

      wire clear;
      wire [INDEX_W-1:0] head;
      wire unused_ready;
      wire [$clog2(ENTRIES+1)-1:0] unused_count;
      wire unused_full;
      wire unused_empty;
      reg [MSG_W-1:0] message;

      if (home < LINKS) begin : g_link
        assign clear = rst | link_down[home];
      end else begin : g_loop
        assign clear = rst;
      end

      kmr_fifo #(
          .WIDTH(INDEX_W),
          .DEPTH(ENTRIES)
      ) u_unsent (
          .clk(clk),
          .rst(clear),
          .s_valid(allocate & (s_wb_link == THIS_LINK)),
          .s_ready(unused_ready),
          .s_data(free_entry),
          .m_valid(m_req_valid[home]),
          .m_ready(m_req_ready[home]),
          .m_data(head),
          .count(unused_count),
          .full(unused_full),
          .empty(unused_empty)
      );

      always @* begin
        message = {MSG_W{1'b0}};
        message[`KMR_LMSG_LINE] = line_reg[head];
        message[`KMR_LMSG_SRC_TAG] = {slice_id, {(ENTRY_W - INDEX_W) {1'b0}}, head};
        message[`KMR_LMSG_OP] = `KMR_LOP_WRITE_BACK;
      end

      assign m_req_msg[home*MSG_W+:MSG_W] = message;
    end
  endgenerate

  // entries of a lost home, which wait only to be dropped
  wire [ENTRIES-1:0] entry_down;

  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_down
      assign entry_down[slot] = (link_reg[slot] != `KMR_LINK_LOCAL) & link_down[link_reg[slot]];
    end
  endgenerate

  // Search by line, entries whose data has neither gone to a snoop nor started home. The hits are
  // registered and answered in the next cycle, as of the cycle of the search.
  reg [ENTRIES-1:0] search_hit;
  reg [ENTRIES-1:0] search_hit_reg;

  always @* begin : b_search
    integer entry;

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      search_hit[entry] = valid_reg[entry] & ~cancelled_reg[entry] & ~launched_reg[entry]
          & ~entry_down[entry] & (line_reg[entry] == s_wbq_line);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      search_hit_reg <= {ENTRIES{1'b0}};
    end else begin
      search_hit_reg <= search_hit;
    end
  end

  assign m_wbq_hit   = |search_hit_reg;
  assign m_wbq_index = lowest_index(search_hit_reg);

  // WbGo
  wire [TAG_W-1:0] go_tag;
  wire [INDEX_W-1:0] go_entry;
  wire go_good;
  wire go_dropped;
  wire go_take;

  assign go_tag = s_rsp_msg[`KMR_LMSG_TAG];
  assign go_entry = go_tag[INDEX_W-1:0];
  assign go_good = (s_rsp_msg[`KMR_LMSG_OP] == `KMR_LOP_WB_GO)
      & (go_tag[TAG_W-1:INDEX_W] == {slice_id, {(ENTRY_W - INDEX_W) {1'b0}}})
      & valid_reg[go_entry] & ~go_reg[go_entry] & ~go_dropped;
  assign s_rsp_ready = ~rst;

  // a WbGo from a down link is dropped without a report, its entry may be gone already
  assign go_dropped = (s_rsp_link != `KMR_LINK_LOCAL) & link_down[s_rsp_link];
  assign go_take = s_rsp_valid & s_rsp_ready;

  // beat sequencer, one job of one or two beats at a time
  wire [ENTRIES-1:0] launchable;
  wire [INDEX_W-1:0] launch_entry;
  wire room;
  wire issue;
  wire issue_last;
  wire job_free;
  wire snoop_load;
  wire launch_load;
  wire [COUNT_W-1:0] out_count;
  wire [COUNT_W-1:0] pending_count;
  wire [INDEX_W-1:0] job_entry;
  wire job_beat;
  wire [LINK_W-1:0] job_link;
  wire [HDR_W-1:0] issue_hdr;
  wire job_single;
  wire job_writeback;

  assign launchable = valid_reg & full_reg & go_reg & ~launched_reg & ~snooping_reg & ~entry_down;
  assign launch_entry = lowest_index(launchable);
  assign room = {1'b0, out_count} + {1'b0, pending_count} < OUT_SLOTS;

  // snoop answers first, as they hold a home transaction, and a lost home's are dropped
  assign s_wbsnp_ready = ~rst & job_free & (full_reg[s_wbsnp_index] | ~valid_reg[s_wbsnp_index]);
  assign snoop_load = s_wbsnp_valid & s_wbsnp_ready & ((s_wbsnp_link == `KMR_LINK_LOCAL) | ~link_down[s_wbsnp_link]);
  assign launch_load = job_free & ~snoop_load & |launchable & ~rst;

  kmr_remote_wb_job u_job (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_id),
      .s_snoop_load(snoop_load),
      .s_snoop_entry(s_wbsnp_index),
      .s_snoop_link(s_wbsnp_link),
      .s_snoop_tag(s_wbsnp_tag),
      .s_snoop_src_tag(s_wbsnp_src_tag),
      .s_launch_load(launch_load),
      .s_launch_entry(launch_entry),
      .s_launch_link(link_reg[launch_entry]),
      .s_launch_tag(home_tag_reg[launch_entry]),
      .s_launch_cancelled(cancelled_reg[launch_entry]),
      .s_room(room),
      .m_issue(issue),
      .m_issue_last(issue_last),
      .m_free(job_free),
      .m_entry(job_entry),
      .m_beat(job_beat),
      .m_link(job_link),
      .m_hdr(issue_hdr),
      .m_single(job_single),
      .m_writeback(job_writeback)
  );

  // line buffer reads return in order, so each read pushes its header and the data joins it
  wire read_valid;

  // line data, one word per beat, with the poison bits in flops beside it
  wire [INDEX_W:0] write_address;
  wire [INDEX_W:0] read_address;
  wire [BEAT_W-1:0] ram_data;
  reg [2*ENTRIES-1:0] poison_reg;
  reg ram_valid_reg;
  reg ram_poison_reg;
  reg read_valid_reg;
  reg [BEAT_W-1:0] read_data_reg;
  reg read_poison_reg;

  assign write_address = {s_wb_beat ? open_entry_reg : free_entry, s_wb_beat};
  assign read_address  = {job_entry, job_beat};

  kmr_ram_1r1w #(
      .DEPTH(2 * ENTRIES),
      .WIDTH(BEAT_W)
  ) u_data (
      .clk(clk),
      .rst(rst),
      .s_read(issue),
      .s_read_address(read_address),
      .m_read_data(ram_data),
      .s_write(write_beat),
      .s_write_address(write_address),
      .s_write_data(s_wb_data)
  );

  // the macro output is registered before the output queue, to keep its access time off that path
  always @(posedge clk) begin
    if (rst) begin
      ram_valid_reg  <= 1'b0;
      read_valid_reg <= 1'b0;
    end else begin
      ram_valid_reg  <= issue;
      read_valid_reg <= ram_valid_reg;
    end
    if (write_beat) begin
      poison_reg[write_address] <= s_wb_poison;
    end
    if (issue) begin
      ram_poison_reg <= poison_reg[read_address];
    end
    if (ram_valid_reg) begin
      read_data_reg   <= ram_data;
      read_poison_reg <= ram_poison_reg;
    end
  end

  assign read_valid = read_valid_reg;

  wire pending_valid;
  wire unused_pending_ready;
  wire [PENDING_W-1:0] pending_data;
  wire pending_zero;
  wire pending_writeback_end;
  wire pending_snoop_end;
  wire [INDEX_W-1:0] pending_entry;
  wire [LINK_W-1:0] pending_link;
  wire [HDR_W-1:0] pending_hdr;
  wire unused_pending_full;
  wire unused_pending_empty;

  kmr_fifo #(
      .WIDTH(PENDING_W),
      .DEPTH(OUT_DEPTH)
  ) u_pending (
      .clk(clk),
      .rst(rst),
      .s_valid(issue),
      .s_ready(unused_pending_ready),
      .s_data({
        job_link,
        issue_hdr,
        job_single,
        job_writeback & issue_last,
        ~job_writeback & issue_last,
        job_entry
      }),
      .m_valid(pending_valid),
      .m_ready(read_valid),
      .m_data(pending_data),
      .count(pending_count),
      .full(unused_pending_full),
      .empty(unused_pending_empty)
  );

  assign {pending_link, pending_hdr, pending_zero, pending_writeback_end, pending_snoop_end,
      pending_entry} = pending_data;

  reg [HDR_W-1:0] out_hdr;

  always @* begin
    out_hdr = pending_hdr;
    out_hdr[`KMR_LDAT_POISON] = read_poison_reg & ~pending_zero;
  end

  wire unused_out_ready;
  wire unused_out_full;
  wire unused_out_empty;
  wire out_writeback_end;
  wire [INDEX_W-1:0] out_entry;

  kmr_fifo #(
      .WIDTH(1 + INDEX_W + LINK_W + HDR_W + BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s_valid(read_valid),
      .s_ready(unused_out_ready),
      .s_data({
        pending_writeback_end,
        pending_entry,
        pending_link,
        out_hdr,
        read_data_reg & {BEAT_W{~pending_zero}}
      }),
      .m_valid(m_dat_valid),
      .m_ready(m_dat_ready),
      .m_data({out_writeback_end, out_entry, m_dat_link, m_dat_hdr, m_dat_beat}),
      .count(out_count),
      .full(unused_out_full),
      .empty(unused_out_empty)
  );

  // WbGo timeout of entries for a home behind a link
  wire [ENTRIES-1:0] wait_open;
  wire [ENTRIES*LINK_W-1:0] wait_link;
  wire [ENTRIES-1:0] restart;
  wire [ENTRIES-1:0] reporting;
  wire [INDEX_W-1:0] report_entry;

  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_wait
      localparam [INDEX_W-1:0] SLOT = slot;

      assign wait_link[slot*LINK_W+:LINK_W] = link_reg[slot];
      assign restart[slot] = allocate & (free_entry == SLOT);
    end
  endgenerate

  assign wait_open = valid_reg & ~go_reg;

  // reports are kept for the entries that stay, since a new entry has none, which keeps the
  // allocation off the report path

  kmr_remote_timeout #(
      .ENTRIES(ENTRIES),
      .WAIT_W (WAIT_W)
  ) u_timeout (
      .clk(clk),
      .rst(rst),
      .link_down(link_down),
      .s_open(wait_open),
      .s_link(wait_link),
      .s_restart(restart),
      .s_valid_next(valid_kept),
      .s_tick(s_tick),
      .s_wait_limit(s_wait_limit),
      .m_report(reporting),
      .m_report_index(report_entry),
      .m_contain_link(m_contain_link),
      .m_timeout_valid(m_timeout_valid),
      .m_timeout_ready(m_timeout_ready)
  );

  assign m_timeout_link = link_reg[report_entry];
  assign m_timeout_line = line_reg[report_entry];

  // lines for a home behind a down link are dropped unless their data is being read, one per
  // cycle so that each can be reported as lost
  wire [ENTRIES-1:0] drop_candidate;
  wire [INDEX_W-1:0] drop_entry;
  wire intake_lost;
  wire drop_lost;
  wire drop_take;
  reg [ENTRIES-1:0] dropping;
  reg [LINE_W-1:0] lost_line_reg;

  assign drop_candidate = valid_reg & full_reg & entry_down & ~launched_reg & ~snooping_reg
      & ~reporting;
  assign drop_entry = lowest_index(drop_candidate);
  assign intake_lost = intake & ~s_wb_beat & wb_link_down;

  // a snooped line already went home with the snoop answer and is not lost
  assign drop_lost = ~cancelled_reg[drop_entry];
  assign drop_take = |drop_candidate & ~intake_lost & (lost_load | ~drop_lost);

  always @* begin
    dropping = {ENTRIES{1'b0}};
    dropping[drop_entry] = drop_take;
  end

  always @(posedge clk) begin
    if (rst) begin
      lost_valid_reg <= 1'b0;
    end else if (lost_load) begin
      lost_valid_reg <= intake_lost | (drop_take & drop_lost);
    end
    if (lost_load) begin
      lost_line_reg <= intake_lost ? s_wb_line : line_reg[drop_entry];
    end
  end

  assign m_lost_valid = lost_valid_reg;
  assign m_lost_line  = lost_line_reg;

  // state update, a WriteBack entry ends when its last beat leaves
  wire retire;
  wire retire_lost;
  wire snoop_done;

  assign retire = m_dat_valid & m_dat_ready & out_writeback_end;
  assign snoop_done = read_valid & pending_snoop_end;

  // WbData that leaves after its home was lost went nowhere, so the entry stays for the drop and
  // its report
  assign retire_lost = entry_down[out_entry];

  always @* begin
    valid_next = valid_reg & ~dropping;
    full_next = full_reg;
    go_next = go_reg;
    cancelled_next = cancelled_reg;
    snooping_next = snooping_reg;
    launched_next = launched_reg;
    drop_next = drop_reg;

    if (intake & ~s_wb_beat) begin
      drop_next = wb_link_down;
    end
    if (write_beat & s_wb_beat) begin
      full_next[open_entry_reg] = 1'b1;
    end
    if (go_take & go_good) begin
      go_next[go_entry] = 1'b1;
    end
    if (snoop_load) begin
      cancelled_next[s_wbsnp_index] = 1'b1;
      snooping_next[s_wbsnp_index]  = 1'b1;
    end
    if (launch_load) begin
      launched_next[launch_entry] = 1'b1;
    end
    if (snoop_done) begin
      snooping_next[pending_entry] = 1'b0;
    end
    if (retire & retire_lost) begin
      launched_next[out_entry] = 1'b0;
    end else if (retire) begin
      valid_next[out_entry] = 1'b0;
    end
    valid_kept = valid_next;

    if (allocate) begin
      valid_next[free_entry] = 1'b1;
      full_next[free_entry] = 1'b0;
      go_next[free_entry] = 1'b0;
      cancelled_next[free_entry] = 1'b0;
      snooping_next[free_entry] = 1'b0;
      launched_next[free_entry] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ENTRIES{1'b0}};
      full_reg <= {ENTRIES{1'b0}};
      go_reg <= {ENTRIES{1'b0}};
      cancelled_reg <= {ENTRIES{1'b0}};
      snooping_reg <= {ENTRIES{1'b0}};
      launched_reg <= {ENTRIES{1'b0}};
      drop_reg <= 1'b0;
      second_reg <= 1'b0;
      error_reg <= 2'b00;
    end else begin
      valid_reg <= valid_next;
      full_reg <= full_next;
      go_reg <= go_next;
      cancelled_reg <= cancelled_next;
      snooping_reg <= snooping_next;
      launched_reg <= launched_next;
      drop_reg <= drop_next;
      second_reg <= intake ? ~s_wb_beat : second_reg;
      error_reg <= {
        snoop_load & (~valid_reg[s_wbsnp_index] | cancelled_reg[s_wbsnp_index]
            | launched_reg[s_wbsnp_index]),
        go_take & ~go_good & ~go_dropped
      };
    end
  end

  // Entry fields, written by every beat 0 taken, so that the link state stays off their enables.
  // A line dropped for a lost home leaves them in an entry that is still free.
  always @(posedge clk) begin
    if (intake & ~s_wb_beat) begin
      line_reg[free_entry] <= s_wb_line;
      link_reg[free_entry] <= s_wb_link;
      open_entry_reg <= free_entry;
    end
    if (go_take & go_good) begin
      home_tag_reg[go_entry] <= s_rsp_msg[`KMR_LMSG_SRC_TAG];
    end
  end

  assign m_err_protocol = error_reg;

  // the rest of WbGo is not needed
  wire unused_inputs;
  assign unused_inputs = ^{
    pending_valid,
    s_rsp_msg[`KMR_LMSG_LINE],
    s_rsp_msg[`KMR_LMSG_HIT],
    s_rsp_msg[`KMR_LMSG_ERR],
    s_rsp_msg[`KMR_LMSG_STATE]
  };

endmodule
