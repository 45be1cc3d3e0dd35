`include "kmr_defs.vh"

module kmr_mem_port (
    input clk,
    input rst,

    // the two slices of this port, local index is slice bit 1
    input [1:0] s_rd_valid,
    output [1:0] s_rd_ready,
    input [2*`KMR_TAG_W-1:0] s_rd_tag,
    input [2*`KMR_LINE_W-1:0] s_rd_line,
    input [1:0] s_wr_valid,
    output [1:0] s_wr_ready,
    input [2*`KMR_TAG_W-1:0] s_wr_tag,
    input [2*`KMR_LINE_W-1:0] s_wr_line,
    input [2*2*`KMR_BEAT_W-1:0] s_wr_data,
    input [2*2-1:0] s_wr_poison,

    output [1:0] m_rdata_valid,
    output [`KMR_TAG_W-1:0] m_rdata_tag,
    output m_rdata_beat,
    output [`KMR_BEAT_W-1:0] m_rdata_data,
    output m_rdata_poison,
    output [1:0] m_wresp_valid,
    output [`KMR_TAG_W-1:0] m_wresp_tag,
    output m_wresp_err,

    output m_axi_awvalid,
    input m_axi_awready,
    output [`KMR_AXI_ID_W-1:0] m_axi_awid,
    output [`KMR_AXI_ADDR_W-1:0] m_axi_awaddr,
    output [7:0] m_axi_awlen,
    output [2:0] m_axi_awsize,
    output [1:0] m_axi_awburst,
    output [`KMR_AXI_USER_W-1:0] m_axi_awuser,
    output m_axi_wvalid,
    input m_axi_wready,
    output [`KMR_AXI_DATA_W-1:0] m_axi_wdata,
    output [`KMR_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output m_axi_wlast,
    output [`KMR_AXI_USER_W-1:0] m_axi_wuser,
    input m_axi_bvalid,
    output m_axi_bready,
    input [`KMR_AXI_ID_W-1:0] m_axi_bid,
    input [1:0] m_axi_bresp,
    output m_axi_arvalid,
    input m_axi_arready,
    output [`KMR_AXI_ID_W-1:0] m_axi_arid,
    output [`KMR_AXI_ADDR_W-1:0] m_axi_araddr,
    output [7:0] m_axi_arlen,
    output [2:0] m_axi_arsize,
    output [1:0] m_axi_arburst,
    input m_axi_rvalid,
    output m_axi_rready,
    input [`KMR_AXI_ID_W-1:0] m_axi_rid,
    input [`KMR_AXI_DATA_W-1:0] m_axi_rdata,
    input [1:0] m_axi_rresp,
    input m_axi_rlast,
    input [`KMR_AXI_USER_W-1:0] m_axi_ruser,

    // error events, one cycle after the response, with the line of the request
    output m_read_error,
    output m_read_poison,
    output [`KMR_SLICE_W-1:0] m_read_slice,
    output [`KMR_LINE_W-1:0] m_read_line,
    output m_write_error,
    output [`KMR_SLICE_W-1:0] m_write_slice,
    output [`KMR_LINE_W-1:0] m_write_line
);

  localparam TAG_W = `KMR_TAG_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam LINE_DATA_W = 2 * BEAT_W;
  localparam ID_W = `KMR_AXI_ID_W;
  localparam ENTRY_W = `KMR_ENTRY_W;
  localparam OFFSET_W = `KMR_LINE_OFFSET_W;
  localparam STRB_W = `KMR_AXI_DATA_W / 8;

  // one line table row per tag of this port: slice bit 1 and the entry
  localparam TABLE_DEPTH = 2 << ENTRY_W;
  localparam TABLE_ADDR_W = ENTRY_W + 1;

  localparam [7:0] AXI_LEN_TWO_BEATS = 8'd1;
  localparam [2:0] AXI_SIZE_32_BYTES = 3'd5;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [1:0] AXI_RESP_OKAY = 2'b00;

  // input slots
  reg [1:0] rd_slot_valid_reg;
  reg [1:0] rd_slot_valid_next;
  reg [TAG_W-1:0] rd_slot_tag_reg[0:1];
  reg [LINE_W-1:0] rd_slot_line_reg[0:1];
  reg [1:0] wr_slot_valid_reg;
  reg [1:0] wr_slot_valid_next;
  reg [TAG_W-1:0] wr_slot_tag_reg[0:1];
  reg [LINE_W-1:0] wr_slot_line_reg[0:1];
  reg [LINE_DATA_W-1:0] wr_slot_data_reg[0:1];
  reg [1:0] wr_slot_poison_reg[0:1];

  // read address stage
  reg ar_valid_reg;
  reg [ID_W-1:0] ar_id_reg;
  reg [LINE_W-1:0] ar_line_reg;

  // write address and data stage
  reg aw_valid_reg;
  reg [ID_W-1:0] aw_id_reg;
  reg [LINE_W-1:0] aw_line_reg;
  reg aw_poison_reg;
  reg w_valid_reg;
  reg w_last_reg;
  reg [BEAT_W-1:0] w_data_reg;
  reg w_poison_reg;
  reg [BEAT_W-1:0] w_upper_data_reg;
  reg w_upper_poison_reg;

  // responses
  reg r_valid_reg;
  reg [ID_W-1:0] r_id_reg;
  reg [BEAT_W-1:0] r_data_reg;
  reg r_last_reg;
  reg r_error_reg;
  reg r_user_reg;
  reg b_valid_reg;
  reg [ID_W-1:0] b_id_reg;
  reg b_error_reg;

  // events
  reg read_error_reg;
  reg read_poison_reg;
  reg [`KMR_SLICE_W-1:0] read_slice_reg;
  reg write_error_reg;
  reg [`KMR_SLICE_W-1:0] write_slice_reg;

  wire [1:0] rd_accept;
  wire [1:0] wr_accept;
  wire rd_arb_valid;
  wire [1:0] rd_grant;
  wire rd_index;
  wire wr_arb_valid;
  wire [1:0] wr_grant;
  wire wr_index;
  wire ar_free;
  wire ar_load;
  wire aw_free;
  wire w_free;
  wire wr_load;
  wire w_first_done;
  wire w_last_done;
  wire [TAG_W-1:0] rd_load_tag;
  wire [TAG_W-1:0] wr_load_tag;
  wire [LINE_DATA_W-1:0] wr_load_data;
  wire [1:0] wr_load_poison;
  wire read_lookup;
  wire write_lookup;
  wire [TABLE_ADDR_W-1:0] read_row;
  wire [TABLE_ADDR_W-1:0] write_row;
  wire [TABLE_ADDR_W-1:0] rd_load_row;
  wire [TABLE_ADDR_W-1:0] wr_load_row;
  wire unused_exokay;
  wire r_slice_high;
  wire b_slice_high;

  // slots take a request whenever empty, so ready never waits on the AXI side
  assign s_rd_ready = {2{~rst}} & ~rd_slot_valid_reg;
  assign s_wr_ready = {2{~rst}} & ~wr_slot_valid_reg;
  assign rd_accept  = s_rd_valid & s_rd_ready;
  assign wr_accept  = s_wr_valid & s_wr_ready;

  kmr_rr_arb #(
      .N(2)
  ) u_rd_arb (
      .clk(clk),
      .rst(rst),
      .s_request(rd_slot_valid_reg),
      .s_accept(ar_free),
      .m_valid(rd_arb_valid),
      .m_grant(rd_grant),
      .m_index(rd_index)
  );

  kmr_rr_arb #(
      .N(2)
  ) u_wr_arb (
      .clk(clk),
      .rst(rst),
      .s_request(wr_slot_valid_reg),
      .s_accept(wr_load),
      .m_valid(wr_arb_valid),
      .m_grant(wr_grant),
      .m_index(wr_index)
  );

  // stage loads
  assign ar_free = ~ar_valid_reg | m_axi_arready;
  assign ar_load = ar_free & rd_arb_valid;

  // AW and the first W beat of a line are loaded together, the next line waits for both to finish
  assign w_first_done = w_valid_reg & m_axi_wready & ~w_last_reg;
  assign w_last_done = w_valid_reg & m_axi_wready & w_last_reg;
  assign aw_free = ~aw_valid_reg | m_axi_awready;
  assign w_free = ~w_valid_reg | w_last_done;
  assign wr_load = aw_free & w_free & wr_arb_valid;

  assign rd_load_tag = rd_slot_tag_reg[rd_index];
  assign wr_load_tag = wr_slot_tag_reg[wr_index];
  assign wr_load_data = wr_slot_data_reg[wr_index];
  assign wr_load_poison = wr_slot_poison_reg[wr_index];

  always @* begin
    rd_slot_valid_next = (rd_slot_valid_reg & ~(rd_grant &{2{ar_load}})) | rd_accept;
    wr_slot_valid_next = (wr_slot_valid_reg & ~(wr_grant &{2{wr_load}})) | wr_accept;
  end

  // slot payloads
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (rd_accept[slot]) begin
          rd_slot_tag_reg[slot]  <= s_rd_tag[slot*TAG_W+:TAG_W];
          rd_slot_line_reg[slot] <= s_rd_line[slot*LINE_W+:LINE_W];
        end
        if (wr_accept[slot]) begin
          wr_slot_tag_reg[slot] <= s_wr_tag[slot*TAG_W+:TAG_W];
          wr_slot_line_reg[slot] <= s_wr_line[slot*LINE_W+:LINE_W];
          wr_slot_data_reg[slot] <= s_wr_data[slot*LINE_DATA_W+:LINE_DATA_W];
          wr_slot_poison_reg[slot] <= s_wr_poison[slot*2+:2];
        end
      end
    end
  endgenerate

  // control state
  always @(posedge clk) begin
    if (rst) begin
      rd_slot_valid_reg <= 2'b00;
      wr_slot_valid_reg <= 2'b00;
      ar_valid_reg <= 1'b0;
      aw_valid_reg <= 1'b0;
      w_valid_reg <= 1'b0;
      w_last_reg <= 1'b0;
      r_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      read_error_reg <= 1'b0;
      read_poison_reg <= 1'b0;
      write_error_reg <= 1'b0;
    end else begin
      rd_slot_valid_reg <= rd_slot_valid_next;
      wr_slot_valid_reg <= wr_slot_valid_next;

      if (ar_load) begin
        ar_valid_reg <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end

      if (wr_load) begin
        aw_valid_reg <= 1'b1;
      end else if (m_axi_awready) begin
        aw_valid_reg <= 1'b0;
      end

      if (wr_load) begin
        w_valid_reg <= 1'b1;
        w_last_reg  <= 1'b0;
      end else if (w_first_done) begin
        w_last_reg <= 1'b1;
      end else if (w_last_done) begin
        w_valid_reg <= 1'b0;
        w_last_reg  <= 1'b0;
      end

      r_valid_reg <= m_axi_rvalid;
      b_valid_reg <= m_axi_bvalid;
      read_error_reg <= r_valid_reg & r_error_reg;
      read_poison_reg <= r_valid_reg & r_user_reg;
      write_error_reg <= b_valid_reg & b_error_reg;
    end
  end

  // stage payloads
  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_reg   <= rd_load_tag;
      ar_line_reg <= rd_slot_line_reg[rd_index];
    end

    if (wr_load) begin
      aw_id_reg <= wr_load_tag;
      aw_line_reg <= wr_slot_line_reg[wr_index];
      aw_poison_reg <= |wr_load_poison;
      w_data_reg <= wr_load_data[BEAT_W-1:0];
      w_poison_reg <= wr_load_poison[0];
      w_upper_data_reg <= wr_load_data[LINE_DATA_W-1:BEAT_W];
      w_upper_poison_reg <= wr_load_poison[1];
    end else if (w_first_done) begin
      w_data_reg   <= w_upper_data_reg;
      w_poison_reg <= w_upper_poison_reg;
    end

    r_id_reg <= m_axi_rid;
    r_data_reg <= m_axi_rdata;
    r_last_reg <= m_axi_rlast;
    r_error_reg <= m_axi_rresp[1];
    r_user_reg <= m_axi_ruser[0];
    b_id_reg <= m_axi_bid;
    b_error_reg <= m_axi_bresp != AXI_RESP_OKAY;

    read_slice_reg <= r_id_reg[TAG_W-1-:`KMR_SLICE_W];
    write_slice_reg <= b_id_reg[TAG_W-1-:`KMR_SLICE_W];
  end

  // AXI outputs, valid and ready low while in reset
  assign m_axi_arvalid = ar_valid_reg & ~rst;
  assign m_axi_arid = ar_id_reg;
  assign m_axi_araddr = {ar_line_reg, {OFFSET_W{1'b0}}};
  assign m_axi_arlen = AXI_LEN_TWO_BEATS;
  assign m_axi_arsize = AXI_SIZE_32_BYTES;
  assign m_axi_arburst = AXI_BURST_INCR;

  assign m_axi_awvalid = aw_valid_reg & ~rst;
  assign m_axi_awid = aw_id_reg;
  assign m_axi_awaddr = {aw_line_reg, {OFFSET_W{1'b0}}};
  assign m_axi_awlen = AXI_LEN_TWO_BEATS;
  assign m_axi_awsize = AXI_SIZE_32_BYTES;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awuser = aw_poison_reg;

  assign m_axi_wvalid = w_valid_reg & ~rst;
  assign m_axi_wdata = w_data_reg;
  assign m_axi_wstrb = {STRB_W{1'b1}};
  assign m_axi_wlast = w_last_reg;
  assign m_axi_wuser = w_poison_reg;

  // responses sink from the first cycle after reset
  assign m_axi_rready = ~rst;
  assign m_axi_bready = ~rst;

  // responses go back by the slice bits of the ID, RLAST marks beat 1, and EXOKAY counts as OKAY
  assign unused_exokay = m_axi_rresp[0];
  assign r_slice_high = r_id_reg[TAG_W-1];
  assign b_slice_high = b_id_reg[TAG_W-1];
  assign m_rdata_valid = {2{r_valid_reg & ~rst}} & {r_slice_high, ~r_slice_high};
  assign m_rdata_tag = r_id_reg;
  assign m_rdata_beat = r_last_reg;
  assign m_rdata_data = r_data_reg;
  assign m_rdata_poison = r_error_reg | r_user_reg;

  assign m_wresp_valid = {2{b_valid_reg & ~rst}} & {b_slice_high, ~b_slice_high};
  assign m_wresp_tag = b_id_reg;
  assign m_wresp_err = b_error_reg;

  // line tables, read only for a response that raises an event
  assign read_lookup = r_valid_reg & (r_error_reg | r_user_reg);
  assign write_lookup = b_valid_reg & b_error_reg;
  assign read_row = {r_id_reg[TAG_W-1], r_id_reg[ENTRY_W-1:0]};
  assign write_row = {b_id_reg[TAG_W-1], b_id_reg[ENTRY_W-1:0]};
  assign rd_load_row = {rd_load_tag[TAG_W-1], rd_load_tag[ENTRY_W-1:0]};
  assign wr_load_row = {wr_load_tag[TAG_W-1], wr_load_tag[ENTRY_W-1:0]};

  kmr_ram_1r1w #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(LINE_W)
  ) u_read_lines (
      .clk(clk),
      .rst(rst),
      .s_read(read_lookup),
      .s_read_address(read_row),
      .m_read_data(m_read_line),
      .s_write(ar_load),
      .s_write_address(rd_load_row),
      .s_write_data(rd_slot_line_reg[rd_index])
  );

  kmr_ram_1r1w #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(LINE_W)
  ) u_write_lines (
      .clk(clk),
      .rst(rst),
      .s_read(write_lookup),
      .s_read_address(write_row),
      .m_read_data(m_write_line),
      .s_write(wr_load),
      .s_write_address(wr_load_row),
      .s_write_data(wr_slot_line_reg[wr_index])
  );

  assign m_read_error  = read_error_reg & ~rst;
  assign m_read_poison = read_poison_reg & ~rst;
  assign m_read_slice  = read_slice_reg;
  assign m_write_error = write_error_reg & ~rst;
  assign m_write_slice = write_slice_reg;

endmodule
