`include "kmr_defs.vh"

module kmr_home_issue #(
    parameter ENTRIES = `KMR_HT_ENTRIES,
    parameter LATENCY = 7
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,

    input [ENTRIES-1:0] s_want_lookup,
    input [ENTRIES-1:0] s_want_release,
    input [ENTRIES-1:0] s_want_snoop,
    input [ENTRIES-1:0] s_want_wbgo,
    input [ENTRIES-1:0] s_want_read,
    input [ENTRIES-1:0] s_want_end,
    input [ENTRIES*`KMR_LINE_W-1:0] s_line,
    input [ENTRIES*`KMR_LINK_W-1:0] s_link,
    input [ENTRIES*`KMR_TAG_W-1:0] s_src_tag,
    input [ENTRIES*(`KMR_LINKS+1)-1:0] s_snoop_mask,
    input [ENTRIES*2*(`KMR_LINKS+1)-1:0] s_snoop_op,
    input [ENTRIES-1:0] s_held,
    input [ENTRIES*`KMR_DIR_WAY_W-1:0] s_way,
    input [ENTRIES*`KMR_DIR_DATA_W-1:0] s_update_entry,

    // directory lookups, release lookups and their results
    output m_lookup_take,
    output [`KMR_ENTRY_W-1:0] m_lookup_index,
    output m_lookup_release,
    output m_lookup_valid,
    input s_lookup_ready,
    output [`KMR_LINE_W-1:0] m_lookup_line,
    output m_lookup_release_op,
    output m_result_valid,
    output [`KMR_ENTRY_W-1:0] m_result_index,

    // snoops
    output m_snoop_take,
    output [`KMR_ENTRY_W-1:0] m_snoop_index,
    output [`KMR_LINK_W-1:0] m_snoop_link,
    output m_ln_snp_valid,
    input m_ln_snp_ready,
    output [`KMR_LINK_W-1:0] m_ln_snp_link,
    output [`KMR_LMSG_W-1:0] m_ln_snp_msg,

    // WbGo
    output m_wbgo_take,
    output [`KMR_ENTRY_W-1:0] m_wbgo_index,
    output m_ln_rsp_valid,
    input m_ln_rsp_ready,
    output [`KMR_LINK_W-1:0] m_ln_rsp_link,
    output [`KMR_LMSG_W-1:0] m_ln_rsp_msg,

    // memory reads
    output m_read_take,
    output [`KMR_ENTRY_W-1:0] m_read_index,
    output m_mem_rd_valid,
    input m_mem_rd_ready,
    output [`KMR_TAG_W-1:0] m_mem_rd_tag,
    output [`KMR_LINE_W-1:0] m_mem_rd_line,

    // end of a transaction, with its directory write
    output m_end_take,
    output [`KMR_ENTRY_W-1:0] m_end_index,
    output m_update_valid,
    input s_update_ready,
    output [`KMR_DIR_SET_W-1:0] m_update_set,
    output [`KMR_DIR_WAY_W-1:0] m_update_way,
    output [`KMR_DIR_DATA_W-1:0] m_update_entry
);

  localparam INDEX_W = `KMR_ENTRY_W;
  localparam ENTRY_INDEX_W = $clog2(ENTRIES);
  localparam LINE_W = `KMR_LINE_W;
  localparam LINK_W = `KMR_LINK_W;
  localparam TAG_W = `KMR_TAG_W;
  localparam TARGETS = `KMR_LINKS + 1;
  localparam WAY_W = `KMR_DIR_WAY_W;
  localparam DATA_W = `KMR_DIR_DATA_W;

  // lookup stream
  wire lookup_valid;
  wire [ENTRIES-1:0] lookup_one_hot;
  wire [INDEX_W-1:0] lookup_index;
  wire [ENTRY_INDEX_W-1:0] lookup_slot;
  reg lookup_valid_reg;
  reg [INDEX_W-1:0] lookup_index_reg;
  reg lookup_release_reg;
  reg [LINE_W-1:0] lookup_line_reg;
  wire lookup_accept = lookup_valid_reg & s_lookup_ready;
  wire lookup_load = ~lookup_valid_reg | s_lookup_ready;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_lookup_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_want_lookup | s_want_release),
      .s_accept(lookup_load),
      .m_valid(lookup_valid),
      .m_grant(lookup_one_hot),
      .m_index(lookup_slot)
  );

  assign lookup_index = {{(INDEX_W - ENTRY_INDEX_W) {1'b0}}, lookup_slot};

  assign m_lookup_take = lookup_load & lookup_valid;
  assign m_lookup_index = lookup_index;
  assign m_lookup_release = ~s_want_lookup[lookup_slot];

  always @(posedge clk) begin
    if (rst) begin
      lookup_valid_reg <= 1'b0;
    end else if (lookup_load) begin
      lookup_valid_reg <= lookup_valid;
    end
    if (lookup_load) begin
      lookup_index_reg <= lookup_index;
      lookup_release_reg <= ~s_want_lookup[lookup_slot];
      lookup_line_reg <= s_line[lookup_index*LINE_W+:LINE_W];
    end
  end

  assign m_lookup_valid = lookup_valid_reg;
  assign m_lookup_line = lookup_line_reg;
  assign m_lookup_release_op = lookup_release_reg;

  // the directory answers in issue order after a fixed latency
  reg [LATENCY-1:0] flight_valid_reg;
  reg [LATENCY*INDEX_W-1:0] flight_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      flight_valid_reg <= {LATENCY{1'b0}};
    end else begin
      flight_valid_reg <= {flight_valid_reg[LATENCY-2:0], lookup_accept & ~lookup_release_reg};
    end
    flight_index_reg <= {flight_index_reg[0+:(LATENCY-1)*INDEX_W], lookup_index_reg};
  end

  assign m_result_valid = flight_valid_reg[LATENCY-1];
  assign m_result_index = flight_index_reg[(LATENCY-1)*INDEX_W+:INDEX_W];

  // snoop stream, one target per pick
  wire snoop_valid;
  wire [ENTRIES-1:0] snoop_one_hot;
  wire [INDEX_W-1:0] snoop_index;
  wire [ENTRY_INDEX_W-1:0] snoop_slot;
  wire [TARGETS-1:0] snoop_mask = s_snoop_mask[snoop_index*TARGETS+:TARGETS];
  wire [2*TARGETS-1:0] snoop_ops = s_snoop_op[snoop_index*2*TARGETS+:2*TARGETS];
  reg [LINK_W-1:0] snoop_link;
  reg snoop_valid_reg;
  reg [LINK_W-1:0] snoop_link_reg;
  reg [`KMR_LMSG_W-1:0] snoop_msg_reg;
  wire snoop_load = ~snoop_valid_reg | m_ln_snp_ready;

  always @* begin : b_snoop_link
    integer target;
    snoop_link = {LINK_W{1'b0}};
    for (target = TARGETS - 1; target >= 0; target = target - 1) begin
      if (snoop_mask[target]) begin
        snoop_link = target[LINK_W-1:0];
      end
    end
  end

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_snoop_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_want_snoop),
      .s_accept(snoop_load),
      .m_valid(snoop_valid),
      .m_grant(snoop_one_hot),
      .m_index(snoop_slot)
  );

  assign snoop_index   = {{(INDEX_W - ENTRY_INDEX_W) {1'b0}}, snoop_slot};

  assign m_snoop_take  = snoop_load & snoop_valid;
  assign m_snoop_index = snoop_index;
  assign m_snoop_link  = snoop_link;

  always @(posedge clk) begin
    if (rst) begin
      snoop_valid_reg <= 1'b0;
    end else if (snoop_load) begin
      snoop_valid_reg <= snoop_valid;
    end
    if (snoop_load) begin
      snoop_link_reg <= snoop_link;
      snoop_msg_reg <= {`KMR_LMSG_W{1'b0}};
      snoop_msg_reg[`KMR_LMSG_LINE] <= s_line[snoop_index*LINE_W+:LINE_W];
      snoop_msg_reg[`KMR_LMSG_SRC_TAG] <= {slice_id, snoop_index};
      snoop_msg_reg[`KMR_LMSG_OP] <= `KMR_LOP_SNP_SHARED + {2'b00, snoop_ops[2*snoop_link+:2]};
    end
  end

  assign m_ln_snp_valid = snoop_valid_reg;
  assign m_ln_snp_link  = snoop_link_reg;
  assign m_ln_snp_msg   = snoop_msg_reg;

  // WbGo stream
  wire wbgo_valid;
  wire [ENTRIES-1:0] wbgo_one_hot;
  wire [INDEX_W-1:0] wbgo_index;
  wire [ENTRY_INDEX_W-1:0] wbgo_slot;
  reg wbgo_valid_reg;
  reg [LINK_W-1:0] wbgo_link_reg;
  reg [`KMR_LMSG_W-1:0] wbgo_msg_reg;
  wire wbgo_load = ~wbgo_valid_reg | m_ln_rsp_ready;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_wbgo_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_want_wbgo),
      .s_accept(wbgo_load),
      .m_valid(wbgo_valid),
      .m_grant(wbgo_one_hot),
      .m_index(wbgo_slot)
  );

  assign wbgo_index   = {{(INDEX_W - ENTRY_INDEX_W) {1'b0}}, wbgo_slot};

  assign m_wbgo_take  = wbgo_load & wbgo_valid;
  assign m_wbgo_index = wbgo_index;

  always @(posedge clk) begin
    if (rst) begin
      wbgo_valid_reg <= 1'b0;
    end else if (wbgo_load) begin
      wbgo_valid_reg <= wbgo_valid;
    end
    if (wbgo_load) begin
      wbgo_link_reg <= s_link[wbgo_index*LINK_W+:LINK_W];
      wbgo_msg_reg <= {`KMR_LMSG_W{1'b0}};
      wbgo_msg_reg[`KMR_LMSG_LINE] <= s_line[wbgo_index*LINE_W+:LINE_W];
      wbgo_msg_reg[`KMR_LMSG_TAG] <= s_src_tag[wbgo_index*TAG_W+:TAG_W];
      wbgo_msg_reg[`KMR_LMSG_SRC_TAG] <= {slice_id, wbgo_index};
      wbgo_msg_reg[`KMR_LMSG_OP] <= `KMR_LOP_WB_GO;
    end
  end

  assign m_ln_rsp_valid = wbgo_valid_reg;
  assign m_ln_rsp_link  = wbgo_link_reg;
  assign m_ln_rsp_msg   = wbgo_msg_reg;

  // memory read stream
  wire read_valid;
  wire [ENTRIES-1:0] read_one_hot;
  wire [INDEX_W-1:0] read_index;
  wire [ENTRY_INDEX_W-1:0] read_slot;
  reg read_valid_reg;
  reg [`KMR_TAG_W-1:0] read_tag_reg;
  reg [LINE_W-1:0] read_line_reg;
  wire read_load = ~read_valid_reg | m_mem_rd_ready;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_read_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_want_read),
      .s_accept(read_load),
      .m_valid(read_valid),
      .m_grant(read_one_hot),
      .m_index(read_slot)
  );

  assign read_index   = {{(INDEX_W - ENTRY_INDEX_W) {1'b0}}, read_slot};

  assign m_read_take  = read_load & read_valid;
  assign m_read_index = read_index;

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else if (read_load) begin
      read_valid_reg <= read_valid;
    end
    if (read_load) begin
      read_tag_reg  <= {slice_id, read_index};
      read_line_reg <= s_line[read_index*LINE_W+:LINE_W];
    end
  end

  assign m_mem_rd_valid = read_valid_reg;
  assign m_mem_rd_tag   = read_tag_reg;
  assign m_mem_rd_line  = read_line_reg;

  // end stream, the entry in the register is kept out of the next pick
  wire end_valid;
  wire [ENTRIES-1:0] end_one_hot;
  wire [INDEX_W-1:0] end_index;
  wire [ENTRY_INDEX_W-1:0] end_slot;
  reg end_valid_reg;
  reg [INDEX_W-1:0] end_index_reg;
  reg end_held_reg;
  reg [`KMR_DIR_SET_W-1:0] end_set_reg;
  reg [WAY_W-1:0] end_way_reg;
  reg [DATA_W-1:0] end_entry_reg;
  wire end_take = end_valid_reg & (~end_held_reg | s_update_ready);
  wire end_load = ~end_valid_reg | end_take;
  wire [ENTRIES-1:0] end_current = {{(ENTRIES - 1) {1'b0}}, end_valid_reg} << end_index_reg;
  wire [LINE_W-1:0] end_line = s_line[end_index*LINE_W+:LINE_W];

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_end_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_want_end & ~end_current),
      .s_accept(end_load),
      .m_valid(end_valid),
      .m_grant(end_one_hot),
      .m_index(end_slot)
  );

  assign end_index = {{(INDEX_W - ENTRY_INDEX_W) {1'b0}}, end_slot};

  always @(posedge clk) begin
    if (rst) begin
      end_valid_reg <= 1'b0;
    end else if (end_load) begin
      end_valid_reg <= end_valid;
    end
    if (end_load) begin
      end_index_reg <= end_index;
      end_held_reg  <= s_held[end_slot];
      end_set_reg   <= `KMR_DIR_SET_OF(end_line);
      end_way_reg   <= s_way[end_index*WAY_W+:WAY_W];
      end_entry_reg <= s_update_entry[end_index*DATA_W+:DATA_W];
    end
  end

  assign m_end_take = end_take;
  assign m_end_index = end_index_reg;
  assign m_update_valid = end_valid_reg & end_held_reg;
  assign m_update_set = end_set_reg;
  assign m_update_way = end_way_reg;
  assign m_update_entry = end_entry_reg;

  wire unused = ^{end_line[LINE_W-1:3*`KMR_DIR_SET_W+2], end_line[1:0], lookup_one_hot, snoop_one_hot, wbgo_one_hot, read_one_hot, end_one_hot};

endmodule
