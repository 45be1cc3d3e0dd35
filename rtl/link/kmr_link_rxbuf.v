`include "kmr_defs.vh"

module kmr_link_rxbuf #(
    parameter REQ_CREDITS = `KMR_LINK_REQ_CREDITS,
    parameter SNP_CREDITS = `KMR_LINK_SNP_CREDITS,
    parameter RSP_CREDITS = `KMR_LINK_RSP_CREDITS,
    parameter DAT_CREDITS = `KMR_LINK_DAT_CREDITS
) (
    input clk,
    input rst,

    input s_open,

    input s_data,
    input [`KMR_CTRL_SLOTS*`KMR_LMSG_W-1:0] s_messages,
    input [`KMR_LDAT_HDR_W+`KMR_BEAT_W-1:0] s_dat_item,
    input [`KMR_CTRL_SLOTS-1:0] s_req_write,
    input [`KMR_CTRL_SLOTS-1:0] s_snp_write,
    input [`KMR_CTRL_SLOTS-1:0] s_rsp_write,
    input [3*`KMR_CTRL_SLOTS-1:0] s_rank,
    input [2:0] s_req_count,
    input [2:0] s_snp_count,
    input [2:0] s_rsp_count,

    output m_req_valid,
    input m_req_ready,
    output [`KMR_LMSG_W-1:0] m_req_msg,
    output m_snp_valid,
    input m_snp_ready,
    output [`KMR_LMSG_W-1:0] m_snp_msg,
    output m_rsp_valid,
    input m_rsp_ready,
    output [`KMR_LMSG_W-1:0] m_rsp_msg,
    output m_dat_valid,
    input m_dat_ready,
    output [`KMR_LDAT_HDR_W-1:0] m_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_dat_beat,

    output [`KMR_VCS*8-1:0] m_freed
);

  localparam MSG_W = `KMR_LMSG_W;
  localparam SLOTS = `KMR_CTRL_SLOTS;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam DAT_W = `KMR_LDAT_HDR_W + `KMR_BEAT_W;
  localparam CREDIT_W = 8;

  wire req_valid;
  wire snp_valid;
  wire rsp_valid;
  wire dat_valid;
  wire [DAT_W-1:0] dat_item;

  // a down link delivers nothing, and neither does one in reset
  assign m_req_valid = ~rst & s_open & req_valid;
  assign m_snp_valid = ~rst & s_open & snp_valid;
  assign m_rsp_valid = ~rst & s_open & rsp_valid;
  assign m_dat_valid = ~rst & s_open & dat_valid;
  assign m_dat_hdr   = dat_item[HDR_W-1:0];
  assign m_dat_beat  = dat_item[DAT_W-1:HDR_W];

  kmr_link_rxq #(
      .WIDTH(MSG_W),
      .DEPTH(REQ_CREDITS),
      .SLOTS(SLOTS)
  ) u_req (
      .clk(clk),
      .rst(rst),
      .s_write(s_req_write),
      .s_rank(s_rank),
      .s_count(s_req_count),
      .s_data(s_messages),
      .m_valid(req_valid),
      .m_ready(s_open & m_req_ready),
      .m_data(m_req_msg)
  );

  kmr_link_rxq #(
      .WIDTH(MSG_W),
      .DEPTH(SNP_CREDITS),
      .SLOTS(SLOTS)
  ) u_snp (
      .clk(clk),
      .rst(rst),
      .s_write(s_snp_write),
      .s_rank(s_rank),
      .s_count(s_snp_count),
      .s_data(s_messages),
      .m_valid(snp_valid),
      .m_ready(s_open & m_snp_ready),
      .m_data(m_snp_msg)
  );

  // The RSP messages of one flit share a row, each in the lane of its rank, so that every lane takes
  // at most one write per cycle. A row holds at least one message, so the credits bound the rows.
  localparam RSP_ROWS = RSP_CREDITS;
  localparam RSP_ROW_W = RSP_ROWS > 1 ? $clog2(RSP_ROWS) : 1;
  localparam RSP_COUNT_W = $clog2(RSP_CREDITS + 1);
  localparam [RSP_ROW_W-1:0] RSP_ROW_ONE = 1;
  localparam [31:0] RSP_ROWS_LAST = RSP_ROWS - 1;
  localparam [RSP_ROW_W-1:0] RSP_ROW_LAST = RSP_ROWS_LAST[RSP_ROW_W-1:0];

  // a lane of the shipped buffer fills a 64 x 64 register-file macro, so it is placed on one
  localparam RSP_FLOP_BITS = 2048;

  function [RSP_ROW_W-1:0] rsp_row_step;
    input [RSP_ROW_W-1:0] row;
    begin
      rsp_row_step = row == RSP_ROW_LAST ? {RSP_ROW_W{1'b0}} : row + RSP_ROW_ONE;
    end
  endfunction

  reg [RSP_ROW_W-1:0] rsp_write_row_reg;
  reg [RSP_ROW_W-1:0] rsp_read_row_reg;
  reg [2:0] rsp_read_lane_reg;
  reg [2:0] rsp_row_size_reg[0:RSP_ROWS-1];
  reg [RSP_COUNT_W-1:0] rsp_count_reg;
  reg rsp_out_valid_reg;
  reg rsp_out_fresh_reg;
  reg [2:0] rsp_out_lane_reg;
  reg [MSG_W-1:0] rsp_out_held_reg;

  wire rsp_load;
  wire rsp_row_end;
  wire [SLOTS*MSG_W-1:0] rsp_lane_data;
  wire [MSG_W-1:0] rsp_out_data;

  assign rsp_valid = rsp_out_valid_reg;
  assign rsp_load = (rsp_count_reg != {RSP_COUNT_W{1'b0}})
      & (~rsp_out_valid_reg | (s_open & m_rsp_ready));
  assign rsp_row_end = rsp_read_lane_reg + 3'd1 == rsp_row_size_reg[rsp_read_row_reg];

  genvar lane;
  generate
    for (lane = 0; lane < SLOTS; lane = lane + 1) begin : g_rsp_lane
      localparam [2:0] THIS_LANE = lane;
      reg [SLOTS-1:0] hit;
      reg [MSG_W-1:0] data;
      integer slot;

      // the slot of this rank
      always @* begin
        data = {MSG_W{1'b0}};
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          hit[slot] = s_rsp_write[slot] & (s_rank[3*slot+:3] == THIS_LANE);
          data = data | (s_messages[slot*MSG_W+:MSG_W] & {MSG_W{hit[slot]}});
        end
      end

      kmr_ram_1r1w #(
          .DEPTH(RSP_ROWS),
          .WIDTH(MSG_W),
          .FLOP_BITS(RSP_FLOP_BITS)
      ) u_storage (
          .clk(clk),
          .rst(rst),
          .s_read(rsp_load & (rsp_read_lane_reg == THIS_LANE)),
          .s_read_address(rsp_read_row_reg),
          .m_read_data(rsp_lane_data[lane*MSG_W+:MSG_W]),
          .s_write(|hit),
          .s_write_address(rsp_write_row_reg),
          .s_write_data(data)
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      rsp_write_row_reg <= {RSP_ROW_W{1'b0}};
      rsp_read_row_reg <= {RSP_ROW_W{1'b0}};
      rsp_read_lane_reg <= 3'd0;
      rsp_count_reg <= {RSP_COUNT_W{1'b0}};
      rsp_out_valid_reg <= 1'b0;
      rsp_out_fresh_reg <= 1'b0;
    end else begin
      if (s_rsp_count != 3'd0) begin
        rsp_write_row_reg <= rsp_row_step(rsp_write_row_reg);
      end
      if (rsp_load & rsp_row_end) begin
        rsp_read_row_reg  <= rsp_row_step(rsp_read_row_reg);
        rsp_read_lane_reg <= 3'd0;
      end else if (rsp_load) begin
        rsp_read_lane_reg <= rsp_read_lane_reg + 3'd1;
      end
      rsp_count_reg <= rsp_count_reg + {{(RSP_COUNT_W - 3) {1'b0}}, s_rsp_count}
          - {{(RSP_COUNT_W - 1) {1'b0}}, rsp_load};
      if (rsp_load) begin
        rsp_out_valid_reg <= 1'b1;
      end else if (s_open & m_rsp_ready) begin
        rsp_out_valid_reg <= 1'b0;
      end
      rsp_out_fresh_reg <= rsp_load;
    end
  end

  // The head message is taken straight from the lane in the cycle after its read, which keeps the
  // queue latency of one cycle, and is held in flops from then on.
  assign rsp_out_data = rsp_lane_data[rsp_out_lane_reg*MSG_W+:MSG_W];
  assign m_rsp_msg = rsp_out_fresh_reg ? rsp_out_data : rsp_out_held_reg;

  always @(posedge clk) begin
    if (s_rsp_count != 3'd0) begin
      rsp_row_size_reg[rsp_write_row_reg] <= s_rsp_count;
    end
    if (rsp_load) begin
      rsp_out_lane_reg <= rsp_read_lane_reg;
    end
    if (rsp_out_fresh_reg) begin
      rsp_out_held_reg <= rsp_out_data;
    end
  end

  kmr_link_datq #(
      .WIDTH(DAT_W),
      .DEPTH(DAT_CREDITS)
  ) u_dat (
      .clk(clk),
      .rst(rst),
      .s_valid(s_data),
      .s_data(s_dat_item),
      .m_valid(dat_valid),
      .m_ready(s_open & m_dat_ready),
      .m_data(dat_item)
  );

  // freed buffer counts, starting at the buffer size
  reg [CREDIT_W-1:0] freed_req_reg;
  reg [CREDIT_W-1:0] freed_snp_reg;
  reg [CREDIT_W-1:0] freed_rsp_reg;
  reg [CREDIT_W-1:0] freed_dat_reg;

  localparam [31:0] REQ_SIZE = REQ_CREDITS;
  localparam [31:0] SNP_SIZE = SNP_CREDITS;
  localparam [31:0] RSP_SIZE = RSP_CREDITS;
  localparam [31:0] DAT_SIZE = DAT_CREDITS;
  localparam [CREDIT_W-1:0] REQ_START = REQ_SIZE[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] SNP_START = SNP_SIZE[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] RSP_START = RSP_SIZE[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] DAT_START = DAT_SIZE[CREDIT_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      freed_req_reg <= REQ_START;
      freed_snp_reg <= SNP_START;
      freed_rsp_reg <= RSP_START;
      freed_dat_reg <= DAT_START;
    end else begin
      freed_req_reg <= freed_req_reg + {{(CREDIT_W - 1) {1'b0}}, m_req_valid & m_req_ready};
      freed_snp_reg <= freed_snp_reg + {{(CREDIT_W - 1) {1'b0}}, m_snp_valid & m_snp_ready};
      freed_rsp_reg <= freed_rsp_reg + {{(CREDIT_W - 1) {1'b0}}, m_rsp_valid & m_rsp_ready};
      freed_dat_reg <= freed_dat_reg + {{(CREDIT_W - 1) {1'b0}}, m_dat_valid & m_dat_ready};
    end
  end

  assign m_freed[`KMR_VC_REQ*CREDIT_W+:CREDIT_W] = freed_req_reg;
  assign m_freed[`KMR_VC_SNP*CREDIT_W+:CREDIT_W] = freed_snp_reg;
  assign m_freed[`KMR_VC_RSP*CREDIT_W+:CREDIT_W] = freed_rsp_reg;
  assign m_freed[`KMR_VC_DAT*CREDIT_W+:CREDIT_W] = freed_dat_reg;

endmodule
