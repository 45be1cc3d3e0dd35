`include "kmr_defs.vh"

module kmr_ltt_read #(
    parameter ENTRIES  = `KMR_LTT_ENTRIES,
    parameter COMMON_W = 1
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,

    // entries with fill beats due, and their {beat, err, state, common} fields
    input [ENTRIES-1:0] s_fill_ready,
    input [`KMR_CLUSTERS-1:0] s_fill_space,
    input [ENTRIES*(COMMON_W+`KMR_CORE_ST_W+2)-1:0] s_common_fill,

    // entries filled from the line that another entry keeps, and that entry
    input [ENTRIES-1:0] s_fill_borrow,
    input [ENTRIES*$clog2(ENTRIES)-1:0] s_fill_source,

    // entries with SnpRespData or writeback beats due, and their {ldat beat, writeback, common}
    input [ENTRIES-1:0] s_ldat_ready,
    input s_ldat_space,
    input [ENTRIES-1:0] s_mwb_ready,
    input [ENTRIES-1:0] s_mwb_beat,
    input s_wb_space,
    input [ENTRIES-1:0] s_mwb_hold,
    input [ENTRIES*(COMMON_W+2)-1:0] s_common_out,

    // a home snoop's decision, and the eviction or WriteBack whose buffer it reads
    input s_lend_valid,
    input [$clog2(`KMR_LTT_SNP_ENTRIES)-1:0] s_lend_slot,
    input s_lend_taken,
    input [$clog2(ENTRIES)-1:0] s_lend_index,

    output m_fill_read_valid,
    output [$clog2(ENTRIES)-1:0] m_fill_read_index,
    output m_fill_read_beat,
    output [`KMR_CLUSTER_W-1:0] m_fill_read_cluster,
    output [`KMR_CDATD_W-1:0] m_fill_read_header,
    output m_out_read_valid,
    output [$clog2(ENTRIES)-1:0] m_out_read_index,
    output m_out_read_beat,
    output m_out_read_wb,
    output [`KMR_LINK_W-1:0] m_out_read_link,
    output [`KMR_LDAT_HDR_W-1:0] m_out_read_header,
    output [`KMR_LINE_W-1:0] m_out_read_line,

    // beats read, for the entries
    output m_fill_sent,
    output [$clog2(ENTRIES)-1:0] m_fill_pick,
    output m_out_sent,
    output m_out_is_wb,
    output [$clog2(ENTRIES)-1:0] m_out_index
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam SNOOPS = `KMR_LTT_SNP_ENTRIES;
  localparam SNOOP_W = $clog2(SNOOPS);
  localparam FIRST_SNOOP = REQUESTS;
  localparam FIRST_EVICT = REQUESTS + SNOOPS;
  localparam LINE_W = `KMR_LINE_W;
  localparam C_CLUSTER = LINE_W;
  localparam C_CORE = C_CLUSTER + `KMR_CLUSTER_W;
  localparam C_REQID = C_CORE + `KMR_CORE_W;
  localparam C_LINK = C_REQID + `KMR_REQID_W;
  localparam C_TAG = C_LINK + `KMR_LINK_W;
  localparam FILL_W = COMMON_W + `KMR_CORE_ST_W + 2;

  // fill beats, one read per cycle for all four ports
  wire [ENTRIES-1:0] fill_request;
  wire fill_any;
  wire [ENTRIES-1:0] fill_grant;
  wire [INDEX_W-1:0] fill_pick;
  wire [`KMR_CLUSTER_W-1:0] fill_cluster;

  wire [ENTRIES*(INDEX_W+1)-1:0] fill_source_vector;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_fill
      assign fill_source_vector[entry*(INDEX_W+1)+:INDEX_W+1] = {
        s_fill_borrow[entry], s_fill_source[entry*INDEX_W+:INDEX_W]
      };
      assign fill_request[entry] = s_fill_ready[entry]
          & s_fill_space[s_common_fill[entry*FILL_W+C_CLUSTER+:`KMR_CLUSTER_W]];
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

  wire [COMMON_W-1:0] fill_common;
  wire [`KMR_CORE_ST_W+1:0] fill_fields;
  wire fill_pick_beat;
  wire fill_pick_err;
  wire [`KMR_CORE_ST_W-1:0] fill_pick_state;

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W + `KMR_CORE_ST_W + 2)
  ) u_fill_select (
      .s_one_hot(fill_grant),
      .s_vector (s_common_fill),
      .m_value  ({fill_fields, fill_common})
  );

  wire [INDEX_W:0] fill_buffer;

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (INDEX_W + 1)
  ) u_fill_buffer (
      .s_one_hot(fill_grant),
      .s_vector (fill_source_vector),
      .m_value  (fill_buffer)
  );

  assign {fill_pick_beat, fill_pick_err, fill_pick_state} = fill_fields;
  assign fill_cluster = fill_common[C_CLUSTER+:`KMR_CLUSTER_W];
  assign m_fill_read_valid = fill_any;
  assign m_fill_read_index = fill_buffer[INDEX_W] ? fill_buffer[INDEX_W-1:0] : fill_pick;
  assign m_fill_read_beat = fill_pick_beat;
  assign m_fill_read_cluster = fill_cluster;
  assign m_fill_read_header = {
    fill_common[C_CORE+:`KMR_CORE_W],
    fill_common[C_REQID+:`KMR_REQID_W],
    fill_pick_err ? `KMR_CORE_I : fill_pick_state,
    fill_pick_err,
    fill_pick_beat,
    fill_pick_err,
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
  reg ldat_open_reg;
  reg [ENTRIES-1:0] ldat_open_hot_reg;
  reg [INDEX_W-1:0] wb_lock_index_reg;
  wire [INDEX_W-1:0] out_index;
  wire [INDEX_W-1:0] out_handler;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_out
      // a writeback does not start while a home snoop of its line decides, which may take its data
      assign out_request[entry] = s_ldat_ready[entry] & s_ldat_space
          & (~ldat_open_reg | ldat_open_hot_reg[entry])
          | s_mwb_ready[entry] & ~s_mwb_beat[entry] & s_wb_space & ~s_mwb_hold[entry];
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

  wire [ENTRIES-1:0] out_hot;
  wire [COMMON_W-1:0] out_common;
  wire [1:0] out_fields;
  reg [ENTRIES-1:0] wb_lock_hot_reg;

  assign out_hot = wb_lock_reg ? wb_lock_hot_reg : out_grant;

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W + 2)
  ) u_out_select (
      .s_one_hot(out_hot),
      .s_vector (s_common_out),
      .m_value  ({out_fields, out_common})
  );

  assign out_index = wb_lock_reg ? wb_lock_index_reg : out_pick;
  assign out_is_wb = wb_lock_reg | out_fields[0];
  assign out_take = wb_lock_reg | out_any;
  assign out_handler = out_index - FIRST_SNOOP;

  always @(posedge clk) begin
    if (rst) begin
      wb_lock_reg <= 1'b0;
    end else begin
      wb_lock_reg <= ~wb_lock_reg & out_any & out_fields[0];
    end
    wb_lock_index_reg <= out_pick;
    wb_lock_hot_reg   <= out_grant;
  end

  // The link side keeps a link for the sender of beat 0 until its beat 1, so SnpRespData beats of
  // another entry wait until the open message has sent its beat 1.
  always @(posedge clk) begin
    if (rst) begin
      ldat_open_reg <= 1'b0;
    end else if (out_any & ~out_fields[0] & ~wb_lock_reg) begin
      ldat_open_reg <= ~out_fields[1];
    end
    if (out_any & ~out_fields[0] & ~wb_lock_reg & ~out_fields[1]) begin
      ldat_open_hot_reg <= out_grant;
    end
  end

  // a home snoop answered from another entry's line buffer reads that buffer
  reg [ SNOOPS-1:0] lend_valid_reg;
  reg [INDEX_W-1:0] lend_index_reg [0:SNOOPS-1];

  genvar slot;
  generate
    for (slot = 0; slot < SNOOPS; slot = slot + 1) begin : g_lend
      always @(posedge clk) begin
        if (rst) begin
          lend_valid_reg[slot] <= 1'b0;
        end else if (s_lend_valid & (s_lend_slot == slot)) begin
          lend_valid_reg[slot] <= s_lend_taken;
        end
        if (s_lend_valid & (s_lend_slot == slot)) begin
          lend_index_reg[slot] <= s_lend_index;
        end
      end
    end
  endgenerate

  wire out_lent;
  wire [SNOOP_W-1:0] out_slot;

  assign out_slot = out_index[SNOOP_W-1:0];
  assign out_lent = (out_index >= REQUESTS) & (out_index < FIRST_EVICT) & lend_valid_reg[out_slot];

  assign m_out_read_valid = out_take;
  assign m_out_read_index = out_lent ? lend_index_reg[out_slot] : out_index;
  assign m_out_read_beat = out_is_wb ? wb_lock_reg : out_fields[1];
  assign m_out_read_wb = out_is_wb;
  assign m_out_read_link = out_common[C_LINK+:`KMR_LINK_W];
  assign m_out_read_line = out_common[0+:LINE_W];
  assign m_out_read_header = {
    1'b0,
    m_out_read_beat,
    1'b0,
    1'b0,
    `KMR_LST_I,
    `KMR_LOP_SNP_RESP_DATA,
    slice_id,
    {(`KMR_ENTRY_W - SNOOP_W) {1'b0}},
    out_handler[SNOOP_W-1:0],
    out_common[C_TAG+:`KMR_TAG_W]
  };


  assign m_fill_sent = fill_any;
  assign m_fill_pick = fill_pick;
  assign m_out_sent = out_take;
  assign m_out_is_wb = out_is_wb;
  assign m_out_index = out_index;

  wire unused_read;
  assign unused_read = ^{
    fill_grant,
    out_grant,
    fill_common[COMMON_W-1:C_LINK],
    fill_common[C_CLUSTER-1:0],
    out_common[C_LINK-1:C_CLUSTER],
    out_handler[INDEX_W-1:SNOOP_W]
  };

endmodule
