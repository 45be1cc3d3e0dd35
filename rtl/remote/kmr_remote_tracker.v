`include "kmr_defs.vh"

module kmr_remote_tracker #(
    parameter WAIT_W = 13
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_LINKS-1:0] link_down,

    // escalation, the destination link is worked out by the caller
    input s_esc_valid,
    output s_esc_ready,
    input [`KMR_ENTRY_W-1:0] s_esc_index,
    input [`KMR_LINE_W-1:0] s_esc_line,
    input s_esc_unique,
    input [`KMR_LINK_W-1:0] s_esc_link,

    // the op that the engine gives an escalation as requests join or leave its queue, and the
    // entries asked for RdUnique
    input s_upgrade_valid,
    input [`KMR_ENTRY_W-1:0] s_upgrade_index,
    input s_upgrade_unique,
    output [`KMR_RT_ENTRIES-1:0] m_unique,

    // request messages toward the per-home queues, links 0-2 and the loopback
    output [`KMR_LINKS:0] m_req_valid,
    input [`KMR_LINKS:0] m_req_ready,
    output [(`KMR_LINKS+1)*`KMR_LMSG_W-1:0] m_req_msg,

    // data from the home
    input s_dat_valid,
    output s_dat_ready,
    input [`KMR_LINK_W-1:0] s_dat_link,
    input [`KMR_LDAT_HDR_W-1:0] s_dat_hdr,
    input [`KMR_BEAT_W-1:0] s_dat_beat,

    output m_grant_valid,
    input m_grant_ready,
    output [`KMR_ENTRY_W-1:0] m_grant_index,
    output [1:0] m_grant_state,
    output m_grant_err,
    output m_grant_beat,
    output [`KMR_BEAT_W-1:0] m_grant_data,
    output m_grant_poison,

    input s_ack_valid,
    output s_ack_ready,
    input [`KMR_ENTRY_W-1:0] s_ack_index,

    // CompAck toward the home
    output m_rsp_valid,
    input m_rsp_ready,
    output [`KMR_LINK_W-1:0] m_rsp_link,
    output [`KMR_LMSG_W-1:0] m_rsp_msg,

    // request timeout, counted in ticks, zero limit disables it
    input s_tick,
    input [WAIT_W-1:0] s_wait_limit,
    output [`KMR_LINKS-1:0] m_contain_link,
    output m_timeout_valid,
    input m_timeout_ready,
    output [`KMR_LINK_W-1:0] m_timeout_link,
    output [`KMR_LINE_W-1:0] m_timeout_line,

    // bad Data, bad CompAck and an escalation for an active entry
    output [2:0] m_err_protocol
);

  localparam ENTRIES = `KMR_RT_ENTRIES;
  localparam ENTRY_W = `KMR_ENTRY_W;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam LTT_ENTRIES = `KMR_LTT_REQ_ENTRIES;
  localparam LTT_INDEX_W = $clog2(LTT_ENTRIES);
  localparam LINE_W = `KMR_LINE_W;
  localparam LINK_W = `KMR_LINK_W;
  localparam LINKS = `KMR_LINKS;
  localparam HOMES = LINKS + 1;
  localparam TAG_W = `KMR_TAG_W;
  localparam MSG_W = `KMR_LMSG_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam GRANT_W = ENTRY_W + 2 + 1 + 1 + BEAT_W + 1;
  localparam RSP_DEPTH = 4;
  localparam RSP_COUNT_W = $clog2(RSP_DEPTH + 1);
  localparam [RSP_COUNT_W-1:0] RSP_SLOTS = RSP_DEPTH;
  localparam [ENTRY_W-1:0] LAST_ENTRY = ENTRIES - 1;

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
  reg [ENTRIES-1:0] seen0_reg;
  reg [ENTRIES-1:0] seen0_next;
  reg [ENTRIES-1:0] seen1_reg;
  reg [ENTRIES-1:0] seen1_next;
  reg [LTT_ENTRIES-1:0] ltt_active_reg;
  reg [LTT_ENTRIES-1:0] ltt_active_next;
  reg [ENTRY_W-1:0] ltt_reg[0:ENTRIES-1];
  reg [LINE_W-1:0] line_reg[0:ENTRIES-1];
  reg [LINK_W-1:0] link_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] unique_reg;
  reg [TAG_W-1:0] home_tag_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] entry_of_ltt_reg[0:LTT_ENTRIES-1];
  reg [2:0] error_reg;

  // allocation
  wire any_free;
  wire [INDEX_W-1:0] free_entry;
  wire esc_link_down;
  wire allocate;

  assign any_free = |(~valid_reg);
  assign free_entry = lowest_index(~valid_reg);
  assign esc_link_down = (s_esc_link != `KMR_LINK_LOCAL) & link_down[s_esc_link];

  assign s_esc_ready = any_free & ~rst;
  assign allocate = s_esc_valid & s_esc_ready;

  // Each home has its own queue of entries whose request is still to be sent, deep enough for
  // every entry, so that an escalation never waits for the REQ credit of another home. A home
  // behind a down link gets no request, and the entry completes with an error grant.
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
          .s_valid(allocate & ~esc_link_down & (s_esc_link == THIS_LINK)),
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
        message[`KMR_LMSG_OP] = unique_reg[head] ? `KMR_LOP_RD_UNIQUE : `KMR_LOP_RD_SHARED;
      end

      assign m_req_msg[home*MSG_W+:MSG_W] = message;
    end
  endgenerate

  // data beats from the link or loopback
  wire [TAG_W-1:0] dat_tag;
  wire dat_known;
  wire [INDEX_W-1:0] dat_entry;
  wire dat_is_data;
  wire dat_beat;
  wire dat_good;
  wire dat_dropped;
  wire grant_ready;

  assign dat_tag = s_dat_hdr[`KMR_LDAT_TAG];
  assign dat_known = (dat_tag[TAG_W-1:ENTRY_W] == slice_id) & (dat_tag[ENTRY_W-1:0] <= LAST_ENTRY);
  assign dat_entry = dat_known ? dat_tag[INDEX_W-1:0] : {INDEX_W{1'b0}};
  assign dat_is_data = s_dat_hdr[`KMR_LDAT_OP] == `KMR_LOP_DATA;
  assign dat_beat = s_dat_hdr[`KMR_LDAT_BEAT];
  assign dat_good = dat_is_data & dat_known & valid_reg[dat_entry]
      & ~(dat_beat ? seen1_reg[dat_entry] : seen0_reg[dat_entry]) & ~dat_dropped;

  // beats from a down link are dropped without a report, they may still be on their way
  assign dat_dropped = (s_dat_link != `KMR_LINK_LOCAL) & link_down[s_dat_link];

  // error grants for entries whose home link is down
  reg [ENTRIES-1:0] failing;
  wire [INDEX_W-1:0] fail_entry;
  wire fail_push;

  always @* begin : b_failing
    integer entry;

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      failing[entry] = valid_reg[entry] & ~(seen0_reg[entry] & seen1_reg[entry])
          & (link_reg[entry] != `KMR_LINK_LOCAL) & link_down[link_reg[entry]];
    end
  end

  // error grants and good Data beats take turns, so neither can hold the other off
  reg  fail_turn_reg;
  wire fail_first;
  wire dat_waiting;

  assign fail_entry  = lowest_index(failing);
  assign fail_first  = |failing & fail_turn_reg;
  assign dat_waiting = s_dat_valid & dat_good;
  assign fail_push   = |failing & grant_ready & (fail_turn_reg | ~dat_waiting);

  // a bad beat is taken and dropped, so the channel keeps draining
  assign s_dat_ready = ~rst & ((grant_ready & ~fail_first) | ~dat_good);

  // grant stage
  wire dat_push;
  reg grant_push;
  reg [GRANT_W-1:0] grant_data;

  assign dat_push = s_dat_valid & s_dat_ready & dat_good;

  always @* begin
    grant_push = dat_push | fail_push;
    if (dat_push) begin
      grant_data = {
        ltt_reg[dat_entry],
        s_dat_hdr[`KMR_LDAT_STATE],
        s_dat_hdr[`KMR_LDAT_ERR],
        dat_beat,
        s_dat_beat,
        s_dat_hdr[`KMR_LDAT_POISON]
      };
    end else begin
      grant_data = {
        ltt_reg[fail_entry], `KMR_LST_I, 1'b1, seen0_reg[fail_entry], {BEAT_W{1'b0}}, 1'b1
      };
    end
  end

  wire [1:0] unused_grant_count;
  wire unused_grant_full;
  wire unused_grant_empty;

  kmr_fifo #(
      .WIDTH(GRANT_W),
      .DEPTH(2)
  ) u_grant (
      .clk(clk),
      .rst(rst),
      .s_valid(grant_push),
      .s_ready(grant_ready),
      .s_data(grant_data),
      .m_valid(m_grant_valid),
      .m_ready(m_grant_ready),
      .m_data({
        m_grant_index, m_grant_state, m_grant_err, m_grant_beat, m_grant_data, m_grant_poison
      }),
      .count(unused_grant_count),
      .full(unused_grant_full),
      .empty(unused_grant_empty)
  );

  // Core CompAck, then CompAck home unless the home link went down. A CompAck is registered and
  // applied in the next cycle, and is taken only while the home queue has a slot for it then.
  wire [RSP_COUNT_W-1:0] rsp_count;
  reg ack_valid_reg;
  reg [LTT_INDEX_W-1:0] ack_ltt_reg;
  wire [INDEX_W-1:0] ack_entry;
  wire ack_good;
  wire ack_take;
  wire ack_link_down;
  wire rsp_ready;
  wire rsp_push;
  reg [MSG_W-1:0] rsp_msg;

  assign s_ack_ready = ~rst & (rsp_count + {{(RSP_COUNT_W - 1) {1'b0}}, ack_valid_reg} < RSP_SLOTS);

  always @(posedge clk) begin
    if (rst) begin
      ack_valid_reg <= 1'b0;
    end else begin
      ack_valid_reg <= s_ack_valid & s_ack_ready;
    end
    ack_ltt_reg <= s_ack_index[LTT_INDEX_W-1:0];
  end

  assign ack_take = ack_valid_reg;
  assign ack_entry = entry_of_ltt_reg[ack_ltt_reg];
  assign ack_good = ltt_active_reg[ack_ltt_reg] & seen0_reg[ack_entry] & seen1_reg[ack_entry];
  assign ack_link_down = (link_reg[ack_entry] != `KMR_LINK_LOCAL) & link_down[link_reg[ack_entry]];
  assign rsp_push = ack_take & ack_good & ~ack_link_down;

  always @* begin
    rsp_msg = {MSG_W{1'b0}};
    rsp_msg[`KMR_LMSG_LINE] = line_reg[ack_entry];
    rsp_msg[`KMR_LMSG_TAG] = home_tag_reg[ack_entry];
    rsp_msg[`KMR_LMSG_SRC_TAG] = {slice_id, {(ENTRY_W - INDEX_W) {1'b0}}, ack_entry};
    rsp_msg[`KMR_LMSG_OP] = `KMR_LOP_COMP_ACK;
  end

  wire unused_rsp_full;
  wire unused_rsp_empty;

  kmr_fifo #(
      .WIDTH(LINK_W + MSG_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk(clk),
      .rst(rst),
      .s_valid(rsp_push),
      .s_ready(rsp_ready),
      .s_data({link_reg[ack_entry], rsp_msg}),
      .m_valid(m_rsp_valid),
      .m_ready(m_rsp_ready),
      .m_data({m_rsp_link, m_rsp_msg}),
      .count(rsp_count),
      .full(unused_rsp_full),
      .empty(unused_rsp_empty)
  );

  // entry and beat of the grant stage
  wire [INDEX_W-1:0] seen_entry;
  wire seen_beat;

  assign seen_entry = dat_push ? dat_entry : fail_entry;
  assign seen_beat  = dat_push ? dat_beat : seen0_reg[fail_entry];

  // request timeout of entries for a home behind a link
  wire [ENTRIES-1:0] wait_open;
  wire [ENTRIES*LINK_W-1:0] wait_link;
  wire [ENTRIES-1:0] restart;
  wire [ENTRIES-1:0] unused_report;
  wire [INDEX_W-1:0] report_entry;

  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_wait
      localparam [INDEX_W-1:0] SLOT = slot;

      assign wait_link[slot*LINK_W+:LINK_W] = link_reg[slot];
      assign restart[slot] = (allocate & (free_entry == SLOT)) | (grant_push & (seen_entry == SLOT));
    end
  endgenerate

  assign wait_open = valid_reg & ~(seen0_reg & seen1_reg);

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
      .s_valid_next(valid_next),
      .s_tick(s_tick),
      .s_wait_limit(s_wait_limit),
      .m_report(unused_report),
      .m_report_index(report_entry),
      .m_contain_link(m_contain_link),
      .m_timeout_valid(m_timeout_valid),
      .m_timeout_ready(m_timeout_ready)
  );

  assign m_timeout_link = link_reg[report_entry];
  assign m_timeout_line = line_reg[report_entry];

  // an LTT entry may escalate again in the cycle in which its CompAck is applied
  wire ack_frees_escalated;

  assign ack_frees_escalated = ack_take & ack_good & (ack_ltt_reg == s_esc_index[LTT_INDEX_W-1:0]);

  // state update
  always @* begin
    valid_next = valid_reg;
    seen0_next = seen0_reg;
    seen1_next = seen1_reg;
    ltt_active_next = ltt_active_reg;

    if (grant_push) begin
      if (seen_beat) begin
        seen1_next[seen_entry] = 1'b1;
      end else begin
        seen0_next[seen_entry] = 1'b1;
      end
    end

    if (ack_take & ack_good) begin
      valid_next[ack_entry] = 1'b0;
      ltt_active_next[ack_ltt_reg] = 1'b0;
    end

    if (allocate) begin
      valid_next[free_entry] = 1'b1;
      seen0_next[free_entry] = 1'b0;
      seen1_next[free_entry] = 1'b0;
      ltt_active_next[s_esc_index[LTT_INDEX_W-1:0]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ENTRIES{1'b0}};
      seen0_reg <= {ENTRIES{1'b0}};
      seen1_reg <= {ENTRIES{1'b0}};
      ltt_active_reg <= {LTT_ENTRIES{1'b0}};
      error_reg <= 3'b000;
      fail_turn_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      seen0_reg <= seen0_next;
      seen1_reg <= seen1_next;
      ltt_active_reg <= ltt_active_next;
      error_reg <= {
        allocate & ltt_active_reg[s_esc_index[LTT_INDEX_W-1:0]] & ~ack_frees_escalated,
        ack_take & ~ack_good,
        s_dat_valid & s_dat_ready & ~dat_good & ~dat_dropped
      };
      if (fail_push) begin
        fail_turn_reg <= 1'b0;
      end else if (dat_push & |failing) begin
        fail_turn_reg <= 1'b1;
      end
    end
  end

  // entry fields
  wire upgrade;
  wire [INDEX_W-1:0] upgrade_entry;

  assign upgrade = s_upgrade_valid & ltt_active_reg[s_upgrade_index[LTT_INDEX_W-1:0]];
  assign upgrade_entry = entry_of_ltt_reg[s_upgrade_index[LTT_INDEX_W-1:0]];

  always @(posedge clk) begin
    if (upgrade) begin
      unique_reg[upgrade_entry] <= s_upgrade_unique;
    end
    if (allocate) begin
      ltt_reg[free_entry] <= s_esc_index;
      line_reg[free_entry] <= s_esc_line;
      link_reg[free_entry] <= s_esc_link;
      unique_reg[free_entry] <= s_esc_unique;
      entry_of_ltt_reg[s_esc_index[LTT_INDEX_W-1:0]] <= free_entry;
    end
    if (dat_push) begin
      home_tag_reg[dat_entry] <= s_dat_hdr[`KMR_LDAT_SRC_TAG];
    end
  end

  assign m_err_protocol = error_reg;
  assign m_unique = unique_reg;

  wire unused_cancel;
  assign unused_cancel = ^{s_dat_hdr[`KMR_LDAT_CANCEL], s_ack_index, s_upgrade_index, rsp_ready};

endmodule
