`include "kmr_defs.vh"

module kmr_ltt_streams #(
    parameter ENTRIES = `KMR_LTT_ENTRIES
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,

    // entries
    input [ENTRIES-1:0] s_esc_pend,
    input [`KMR_LTT_REQ_ENTRIES-1:0] s_unique,
    input [ENTRIES-1:0] s_ack_pend,
    input [ENTRIES-1:0] s_evict_pend,
    input [ENTRIES-1:0] s_wbsnp_pend,
    input [ENTRIES-1:0] s_lrsp_pend,
    input [ENTRIES*`KMR_LINE_W-1:0] s_line,
    input [ENTRIES*`KMR_LINK_W-1:0] s_link,
    input [ENTRIES*`KMR_TAG_W-1:0] s_src_tag,
    input [ENTRIES*$clog2(`KMR_WB_ENTRIES)-1:0] s_wbq_index,
    input [ENTRIES-1:0] s_answer_hit,
    input [ENTRIES*2-1:0] s_answer_state,

    // the entry whose message each stream took
    output m_esc_sent,
    output [$clog2(ENTRIES)-1:0] m_esc_pick,
    output m_ack_sent,
    output [$clog2(ENTRIES)-1:0] m_ack_pick,
    output [$clog2(ENTRIES)-1:0] m_ack_entry,
    output m_evict_sent,
    output [$clog2(ENTRIES)-1:0] m_evict_pick,
    output [$clog2(ENTRIES)-1:0] m_evict_entry,
    output m_wbsnp_sent,
    output [$clog2(ENTRIES)-1:0] m_wbsnp_pick,
    output m_lrsp_sent,
    output [$clog2(ENTRIES)-1:0] m_lrsp_pick,

    // streams toward the remote side and the link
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
    output m_ln_rsp_valid,
    input m_ln_rsp_ready,
    output [`KMR_LINK_W-1:0] m_ln_rsp_link,
    output [`KMR_LMSG_W-1:0] m_ln_rsp_msg
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam SNOOPS = `KMR_LTT_SNP_ENTRIES;
  localparam REQUEST_W = $clog2(REQUESTS);
  localparam SNOOP_W = $clog2(SNOOPS);
  localparam ID_PAD_W = `KMR_ENTRY_W - SNOOP_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam WB_W = $clog2(`KMR_WB_ENTRIES);
  localparam WBSNP_W = WB_W + `KMR_TAG_W + `KMR_LINK_W;
  localparam LRSP_W = 3 + `KMR_TAG_W + `KMR_LINK_W + LINE_W;

  localparam [INDEX_W-1:0] FIRST_SNOOP = REQUESTS;

  wire [ENTRIES*WBSNP_W-1:0] wbsnp_fields;
  wire [ ENTRIES*LRSP_W-1:0] lrsp_fields;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_stream_fields
      assign wbsnp_fields[entry*WBSNP_W+:WBSNP_W] = {
        s_wbq_index[entry*WB_W+:WB_W],
        s_src_tag[entry*`KMR_TAG_W+:`KMR_TAG_W],
        s_link[entry*`KMR_LINK_W+:`KMR_LINK_W]
      };
      assign lrsp_fields[entry*LRSP_W+:LRSP_W] = {
        s_answer_hit[entry],
        s_answer_state[entry*2+:2],
        s_src_tag[entry*`KMR_TAG_W+:`KMR_TAG_W],
        s_link[entry*`KMR_LINK_W+:`KMR_LINK_W],
        s_line[entry*LINE_W+:LINE_W]
      };
    end
  endgenerate

  // escalations
  wire [INDEX_W-1:0] esc_index;

  kmr_ltt_stream #(
      .ENTRIES(ENTRIES),
      .WIDTH  (LINE_W)
  ) u_esc (
      .clk(clk),
      .rst(rst),
      .s_request(s_esc_pend),
      .s_fields(s_line),
      .m_sent(m_esc_sent),
      .m_pick(m_esc_pick),
      .m_valid(m_esc_valid),
      .m_ready(m_esc_ready),
      .m_index(esc_index),
      .m_fields(m_esc_line)
  );

  // The op is read from the entry's queue while the message waits, because requests may join or
  // leave the queue until the remote side takes the message.
  assign m_esc_index  = {{(`KMR_ENTRY_W - REQUEST_W) {1'b0}}, esc_index[REQUEST_W-1:0]};
  assign m_esc_unique = s_unique[esc_index[REQUEST_W-1:0]];

  // CompAck toward the remote tracker
  wire [INDEX_W-1:0] ack_index;
  wire ack_message;

  kmr_ltt_stream #(
      .ENTRIES(ENTRIES),
      .WIDTH  (1)
  ) u_ack (
      .clk(clk),
      .rst(rst),
      .s_request(s_ack_pend),
      .s_fields({ENTRIES{1'b0}}),
      .m_sent(m_ack_sent),
      .m_pick(m_ack_pick),
      .m_valid(m_ack_valid),
      .m_ready(m_ack_ready),
      .m_index(ack_index),
      .m_fields(ack_message)
  );

  assign m_ack_index = {{(`KMR_ENTRY_W - REQUEST_W) {1'b0}}, ack_index[REQUEST_W-1:0]};
  assign m_ack_entry = ack_index;

  // Evict toward the home
  kmr_ltt_stream #(
      .ENTRIES(ENTRIES),
      .WIDTH  (LINE_W)
  ) u_evict (
      .clk(clk),
      .rst(rst),
      .s_request(s_evict_pend),
      .s_fields(s_line),
      .m_sent(m_evict_sent),
      .m_pick(m_evict_pick),
      .m_valid(m_evict_valid),
      .m_ready(m_evict_ready),
      .m_index(m_evict_entry),
      .m_fields(m_evict_line)
  );

  // home snoops answered from the writeback buffer
  wire [INDEX_W-1:0] wbsnp_index;
  wire [WBSNP_W-1:0] wbsnp_message;
  wire [INDEX_W-1:0] wbsnp_handler;

  kmr_ltt_stream #(
      .ENTRIES(ENTRIES),
      .WIDTH  (WBSNP_W)
  ) u_wbsnp (
      .clk(clk),
      .rst(rst),
      .s_request(s_wbsnp_pend),
      .s_fields(wbsnp_fields),
      .m_sent(m_wbsnp_sent),
      .m_pick(m_wbsnp_pick),
      .m_valid(m_wbsnp_valid),
      .m_ready(m_wbsnp_ready),
      .m_index(wbsnp_index),
      .m_fields(wbsnp_message)
  );

  assign wbsnp_handler = wbsnp_index - FIRST_SNOOP;
  assign m_wbsnp_index = wbsnp_message[WBSNP_W-1-:WB_W];
  assign m_wbsnp_link = wbsnp_message[0+:`KMR_LINK_W];
  assign m_wbsnp_tag = wbsnp_message[`KMR_LINK_W+:`KMR_TAG_W];
  assign m_wbsnp_src_tag = {slice_id, {ID_PAD_W{1'b0}}, wbsnp_handler[SNOOP_W-1:0]};

  // SnpResp of home snoops toward the link
  wire [INDEX_W-1:0] lrsp_index;
  wire [ LRSP_W-1:0] lrsp_message;
  wire [INDEX_W-1:0] lrsp_handler;

  kmr_ltt_stream #(
      .ENTRIES(ENTRIES),
      .WIDTH  (LRSP_W)
  ) u_lrsp (
      .clk(clk),
      .rst(rst),
      .s_request(s_lrsp_pend),
      .s_fields(lrsp_fields),
      .m_sent(m_lrsp_sent),
      .m_pick(m_lrsp_pick),
      .m_valid(m_ln_rsp_valid),
      .m_ready(m_ln_rsp_ready),
      .m_index(lrsp_index),
      .m_fields(lrsp_message)
  );

  assign lrsp_handler = lrsp_index - FIRST_SNOOP;
  assign m_ln_rsp_link = lrsp_message[LINE_W+:`KMR_LINK_W];
  assign m_ln_rsp_msg = {
    lrsp_message[LRSP_W-1],
    1'b0,
    lrsp_message[LRSP_W-2-:2],
    `KMR_LOP_SNP_RESP,
    slice_id,
    {ID_PAD_W{1'b0}},
    lrsp_handler[SNOOP_W-1:0],
    lrsp_message[LINE_W+`KMR_LINK_W+:`KMR_TAG_W],
    lrsp_message[0+:LINE_W]
  };

  wire unused_streams;
  assign unused_streams = ^{
    ack_message,
    esc_index[INDEX_W-1:REQUEST_W],
    wbsnp_handler[INDEX_W-1:SNOOP_W],
    lrsp_handler[INDEX_W-1:SNOOP_W]
  };

endmodule
