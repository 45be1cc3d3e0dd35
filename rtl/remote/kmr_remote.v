`include "kmr_defs.vh"

module kmr_remote (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_SOCKET_W-1:0] socket_id,
    input [`KMR_LINKS-1:0] link_down,
    input [19:0] cfg_timeout_req,

    // engine side, mirror of kmr_engine
    input s_esc_valid,
    output s_esc_ready,
    input [`KMR_ENTRY_W-1:0] s_esc_index,
    input [`KMR_LINE_W-1:0] s_esc_line,
    input s_esc_unique,
    input s_upgrade_valid,
    input [`KMR_ENTRY_W-1:0] s_upgrade_index,
    input s_upgrade_unique,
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
    input s_wb_valid,
    output s_wb_ready,
    input [`KMR_LINE_W-1:0] s_wb_line,
    input s_wb_beat,
    input [`KMR_BEAT_W-1:0] s_wb_data,
    input s_wb_poison,
    output m_wb_room,
    input s_evict_valid,
    output s_evict_ready,
    input [`KMR_LINE_W-1:0] s_evict_line,
    input [`KMR_LINE_W-1:0] s_wbq_line,
    output m_wbq_hit,
    output [$clog2(`KMR_WB_ENTRIES)-1:0] m_wbq_index,
    input s_wbsnp_valid,
    output s_wbsnp_ready,
    input [$clog2(`KMR_WB_ENTRIES)-1:0] s_wbsnp_index,
    input [`KMR_LINK_W-1:0] s_wbsnp_link,
    input [`KMR_TAG_W-1:0] s_wbsnp_tag,
    input [`KMR_TAG_W-1:0] s_wbsnp_src_tag,

    // link side out: RdShared, RdUnique, WriteBack and Evict on one stream per home (links 0-2
    // and the loopback); CompAck; WbData and SnpRespData
    output [`KMR_LINKS:0] m_ln_req_valid,
    input [`KMR_LINKS:0] m_ln_req_ready,
    output [(`KMR_LINKS+1)*`KMR_LMSG_W-1:0] m_ln_req_msg,
    output m_ln_rsp_valid,
    input m_ln_rsp_ready,
    output [`KMR_LINK_W-1:0] m_ln_rsp_link,
    output [`KMR_LMSG_W-1:0] m_ln_rsp_msg,
    output m_ln_dat_valid,
    input m_ln_dat_ready,
    output [`KMR_LINK_W-1:0] m_ln_dat_link,
    output [`KMR_LDAT_HDR_W-1:0] m_ln_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_ln_dat_beat,
    // link side in: WbGo on RSP, Data on DAT
    input s_ln_rsp_valid,
    output s_ln_rsp_ready,
    input [`KMR_LINK_W-1:0] s_ln_rsp_link,
    input [`KMR_LMSG_W-1:0] s_ln_rsp_msg,
    input s_ln_dat_valid,
    output s_ln_dat_ready,
    input [`KMR_LINK_W-1:0] s_ln_dat_link,
    input [`KMR_LDAT_HDR_W-1:0] s_ln_dat_hdr,
    input [`KMR_BEAT_W-1:0] s_ln_dat_beat,

    // request timeouts and dirty lines dropped for a lost home
    output [`KMR_LINKS-1:0] m_contain_link,
    output m_timeout_valid,
    input m_timeout_ready,
    output [`KMR_LINK_W-1:0] m_timeout_link,
    output [`KMR_LINE_W-1:0] m_timeout_line,
    output m_lost_valid,
    input m_lost_ready,
    output [`KMR_LINE_W-1:0] m_lost_line,

    output [`KMR_REMOTE_ERR_SOURCES-1:0] m_err_protocol
);

  localparam LINK_W = `KMR_LINK_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam MSG_W = `KMR_LMSG_W;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam TAG_W = `KMR_TAG_W;
  localparam WB_INDEX_W = $clog2(`KMR_WB_ENTRIES);
  localparam LINKS = `KMR_LINKS;
  localparam WAIT_W = 13;

  // link toward the home of a line, the loopback for this socket's own lines
  function [LINK_W-1:0] home_link;
    input [`KMR_SOCKET_W-1:0] line_home;
    input [`KMR_SOCKET_W-1:0] socket;
    begin
      home_link = line_home == socket ? `KMR_LINK_LOCAL : line_home - socket - 1'b1;
    end
  endfunction

  // Waits are counted in steps of 256 cycles against ceil(TO_REQ / 256) + 1 steps, so an entry
  // times out between TO_REQ and TO_REQ + 512 cycles after its wait began.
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
      wait_limit_reg <= |cfg_timeout_req ? {1'b0, cfg_timeout_req[19:8]} + {12'd0, |cfg_timeout_req[7:0]}
          + 1'b1 : {WAIT_W{1'b0}};
    end
  end

  // Link state and the slice number are taken through registers, so that no input reaches an
  // output in the same cycle and the tag compares start from a register. They are loaded in reset
  // too, and are known from the first cycle after reset.
  reg [LINKS-1:0] link_down_reg;
  reg [`KMR_SLICE_W-1:0] slice_reg;

  always @(posedge clk) begin
    link_down_reg <= link_down;
    slice_reg <= slice_id;
  end

  wire [LINK_W-1:0] esc_link;
  wire [LINK_W-1:0] wb_link;
  wire [LINK_W-1:0] evict_link;

  assign esc_link = home_link(s_esc_line[`KMR_LINE_HOME], socket_id);
  assign wb_link = home_link(s_wb_line[`KMR_LINE_HOME], socket_id);
  assign evict_link = home_link(s_evict_line[`KMR_LINE_HOME], socket_id);

  // remote tracker
  wire [LINKS:0] esc_req_valid;
  wire [LINKS:0] esc_req_ready;
  wire [(LINKS+1)*MSG_W-1:0] esc_req_msg;
  wire [`KMR_RT_ENTRIES-1:0] tracker_unique;
  wire [2:0] tracker_error;
  wire [LINKS-1:0] tracker_contain;
  wire tracker_timeout_valid;
  wire [LINK_W-1:0] tracker_timeout_link;
  wire [`KMR_LINE_W-1:0] tracker_timeout_line;

  // Data beats through a two-entry queue, so that the tag select of the tracker starts from a
  // register. It takes a beat while it is not full, which keeps one beat per cycle moving.
  wire dat_full;
  wire dat_valid;
  wire dat_ready;
  wire [LINK_W-1:0] dat_link;
  wire [HDR_W-1:0] dat_hdr;
  wire [BEAT_W-1:0] dat_beat;
  wire unused_dat_ready;
  wire [1:0] unused_dat_count;
  wire unused_dat_empty;

  assign s_ln_dat_ready = ~rst & ~dat_full;

  kmr_fifo #(
      .WIDTH(LINK_W + HDR_W + BEAT_W),
      .DEPTH(2)
  ) u_dat_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_ln_dat_valid & ~dat_full),
      .s_ready(unused_dat_ready),
      .s_data({s_ln_dat_link, s_ln_dat_hdr, s_ln_dat_beat}),
      .m_valid(dat_valid),
      .m_ready(dat_ready),
      .m_data({dat_link, dat_hdr, dat_beat}),
      .count(unused_dat_count),
      .full(dat_full),
      .empty(unused_dat_empty)
  );

  wire timeout_load;

  kmr_remote_tracker u_tracker (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_reg),
      .link_down(link_down_reg),
      .s_esc_valid(s_esc_valid),
      .s_esc_ready(s_esc_ready),
      .s_esc_index(s_esc_index),
      .s_esc_line(s_esc_line),
      .s_esc_unique(s_esc_unique),
      .s_esc_link(esc_link),
      .s_upgrade_valid(s_upgrade_valid),
      .s_upgrade_index(s_upgrade_index),
      .s_upgrade_unique(s_upgrade_unique),
      .m_unique(tracker_unique),
      .m_req_valid(esc_req_valid),
      .m_req_ready(esc_req_ready),
      .m_req_msg(esc_req_msg),
      .s_dat_valid(dat_valid),
      .s_dat_ready(dat_ready),
      .s_dat_link(dat_link),
      .s_dat_hdr(dat_hdr),
      .s_dat_beat(dat_beat),
      .m_grant_valid(m_grant_valid),
      .m_grant_ready(m_grant_ready),
      .m_grant_index(m_grant_index),
      .m_grant_state(m_grant_state),
      .m_grant_err(m_grant_err),
      .m_grant_beat(m_grant_beat),
      .m_grant_data(m_grant_data),
      .m_grant_poison(m_grant_poison),
      .s_ack_valid(s_ack_valid),
      .s_ack_ready(s_ack_ready),
      .s_ack_index(s_ack_index),
      .m_rsp_valid(m_ln_rsp_valid),
      .m_rsp_ready(m_ln_rsp_ready),
      .m_rsp_link(m_ln_rsp_link),
      .m_rsp_msg(m_ln_rsp_msg),
      .s_tick(tick_reg),
      .s_wait_limit(wait_limit_reg),
      .m_contain_link(tracker_contain),
      .m_timeout_valid(tracker_timeout_valid),
      .m_timeout_ready(timeout_load),
      .m_timeout_link(tracker_timeout_link),
      .m_timeout_line(tracker_timeout_line),
      .m_err_protocol(tracker_error)
  );

  // writeback buffer
  wire [LINKS:0] wb_req_valid;
  wire [LINKS:0] wb_req_ready;
  wire [(LINKS+1)*MSG_W-1:0] wb_req_msg;
  wire [1:0] wb_error;
  wire [LINKS-1:0] wb_contain;
  wire wb_timeout_valid;
  wire [LINK_W-1:0] wb_timeout_link;
  wire [`KMR_LINE_W-1:0] wb_timeout_line;

  // buffer snoops through a skid
  wire wbsnp_valid;
  wire wbsnp_ready;
  wire [WB_INDEX_W-1:0] wbsnp_index;
  wire [LINK_W-1:0] wbsnp_link;
  wire [TAG_W-1:0] wbsnp_tag;
  wire [TAG_W-1:0] wbsnp_src_tag;

  kmr_skid #(
      .WIDTH(WB_INDEX_W + LINK_W + 2 * TAG_W)
  ) u_wbsnp_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(s_wbsnp_valid),
      .s_ready(s_wbsnp_ready),
      .s_data({s_wbsnp_index, s_wbsnp_link, s_wbsnp_tag, s_wbsnp_src_tag}),
      .m_valid(wbsnp_valid),
      .m_ready(wbsnp_ready),
      .m_data({wbsnp_index, wbsnp_link, wbsnp_tag, wbsnp_src_tag})
  );

  kmr_remote_wb u_wb (
      .clk(clk),
      .rst(rst),
      .slice_id(slice_reg),
      .link_down(link_down_reg),
      .s_wb_valid(s_wb_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_line(s_wb_line),
      .s_wb_link(wb_link),
      .s_wb_beat(s_wb_beat),
      .s_wb_data(s_wb_data),
      .s_wb_poison(s_wb_poison),
      .m_wb_room(m_wb_room),
      .m_req_valid(wb_req_valid),
      .m_req_ready(wb_req_ready),
      .m_req_msg(wb_req_msg),
      .s_wbq_line(s_wbq_line),
      .m_wbq_hit(m_wbq_hit),
      .m_wbq_index(m_wbq_index),
      .s_wbsnp_valid(wbsnp_valid),
      .s_wbsnp_ready(wbsnp_ready),
      .s_wbsnp_index(wbsnp_index),
      .s_wbsnp_link(wbsnp_link),
      .s_wbsnp_tag(wbsnp_tag),
      .s_wbsnp_src_tag(wbsnp_src_tag),
      .s_rsp_valid(s_ln_rsp_valid),
      .s_rsp_ready(s_ln_rsp_ready),
      .s_rsp_link(s_ln_rsp_link),
      .s_rsp_msg(s_ln_rsp_msg),
      .m_dat_valid(m_ln_dat_valid),
      .m_dat_ready(m_ln_dat_ready),
      .m_dat_link(m_ln_dat_link),
      .m_dat_hdr(m_ln_dat_hdr),
      .m_dat_beat(m_ln_dat_beat),
      .s_tick(tick_reg),
      .s_wait_limit(wait_limit_reg),
      .m_contain_link(wb_contain),
      .m_timeout_valid(wb_timeout_valid),
      .m_timeout_ready(timeout_load & ~tracker_timeout_valid),
      .m_timeout_link(wb_timeout_link),
      .m_timeout_line(wb_timeout_line),
      .m_lost_valid(m_lost_valid),
      .m_lost_ready(m_lost_ready),
      .m_lost_line(m_lost_line),
      .m_err_protocol(wb_error)
  );

  // posted Evict, taken in every cycle and dropped when its home is behind a down link
  wire evict_link_down;
  wire evict_req_valid;

  assign evict_link_down = (evict_link != `KMR_LINK_LOCAL) & link_down_reg[evict_link];
  assign s_evict_ready   = ~rst;
  assign evict_req_valid = s_evict_valid & s_evict_ready & ~evict_link_down;

  // one queue and one outgoing stream per home
  wire [(LINKS+1)*MSG_W-1:0] queue_msg;

  kmr_remote_reqq u_reqq (
      .clk(clk),
      .rst(rst),
      .s_wb_valid(wb_req_valid),
      .s_wb_ready(wb_req_ready),
      .s_wb_msg(wb_req_msg),
      .s_esc_valid(esc_req_valid),
      .s_esc_ready(esc_req_ready),
      .s_esc_msg(esc_req_msg),
      .s_evict_valid(evict_req_valid),
      .s_evict_link(evict_link),
      .s_evict_line(s_evict_line),
      .m_valid(m_ln_req_valid),
      .m_ready(m_ln_req_ready),
      .m_msg(queue_msg)
  );

  // An escalation is offered as RdUnique when its tracker entry has meanwhile been asked for it,
  // so that a request queued behind it while the message waited is served by the same grant. The
  // op is kept from the cycle the message is first offered until it is taken.
  localparam TRACKER_W = $clog2(`KMR_RT_ENTRIES);

  wire [(1<<TRACKER_W)-1:0] unique_entry;

  assign unique_entry = {{((1 << TRACKER_W) - `KMR_RT_ENTRIES) {1'b0}}, tracker_unique};

  genvar home;
  generate
    for (home = 0; home <= LINKS; home = home + 1) begin : g_req_op
      wire [MSG_W-1:0] message;
      wire [`KMR_TAG_W-1:0] source;
      wire unused_source;
      wire fresh;
      wire upgrade;
      reg offered_reg;
      reg offered_upgrade_reg;
      reg [MSG_W-1:0] sent;

      assign message = queue_msg[home*MSG_W+:MSG_W];
      assign source = message[`KMR_LMSG_SRC_TAG];
      assign unused_source = ^source[`KMR_TAG_W-1:TRACKER_W];
      assign fresh = (message[`KMR_LMSG_OP] == `KMR_LOP_RD_SHARED)
          & unique_entry[source[TRACKER_W-1:0]];
      assign upgrade = offered_reg ? offered_upgrade_reg : fresh;

      always @(posedge clk) begin
        if (rst) begin
          offered_reg <= 1'b0;
        end else begin
          offered_reg <= m_ln_req_valid[home] & ~m_ln_req_ready[home];
        end
        offered_upgrade_reg <= upgrade;
      end

      always @* begin
        sent = message;
        if (upgrade) begin
          sent[`KMR_LMSG_OP] = `KMR_LOP_RD_UNIQUE;
        end
      end

      assign m_ln_req_msg[home*MSG_W+:MSG_W] = sent;
    end
  endgenerate

  assign m_err_protocol = {wb_error, tracker_error};

  // timeout reports, the tracker's first
  reg [LINKS-1:0] contain_link_reg;

  always @(posedge clk) begin
    if (rst) begin
      contain_link_reg <= {LINKS{1'b0}};
    end else begin
      contain_link_reg <= tracker_contain | wb_contain;
    end
  end

  assign m_contain_link = contain_link_reg;

  // timeout report register
  reg timeout_valid_reg;
  reg [LINK_W-1:0] timeout_link_reg;
  reg [LINE_W-1:0] timeout_line_reg;

  assign timeout_load = ~timeout_valid_reg | m_timeout_ready;

  always @(posedge clk) begin
    if (rst) begin
      timeout_valid_reg <= 1'b0;
    end else if (timeout_load) begin
      timeout_valid_reg <= tracker_timeout_valid | wb_timeout_valid;
    end
    if (timeout_load) begin
      timeout_link_reg <= tracker_timeout_valid ? tracker_timeout_link : wb_timeout_link;
      timeout_line_reg <= tracker_timeout_valid ? tracker_timeout_line : wb_timeout_line;
    end
  end

  assign m_timeout_valid = timeout_valid_reg;
  assign m_timeout_link  = timeout_link_reg;
  assign m_timeout_line  = timeout_line_reg;

endmodule
