`include "kmr_defs.vh"

module kmr_home_data #(
    parameter ENTRIES = `KMR_HT_ENTRIES
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_LINKS-1:0] link_down,

    // SnpRespData and WbData beats
    input s_ln_dat_valid,
    output s_ln_dat_ready,
    input [`KMR_LINK_W-1:0] s_ln_dat_link,
    input [`KMR_LDAT_HDR_W-1:0] s_ln_dat_hdr,
    input [`KMR_BEAT_W-1:0] s_ln_dat_beat,
    output m_data_valid,
    output [`KMR_ENTRY_W-1:0] m_data_index,
    output m_data_wb,
    output m_data_cancel,
    output m_data_beat,
    output [`KMR_LINK_W-1:0] m_data_link,

    // memory read data
    input s_mem_rdata_valid,
    input [`KMR_TAG_W-1:0] s_mem_rdata_tag,
    input s_mem_rdata_beat,
    input [`KMR_BEAT_W-1:0] s_mem_rdata_data,
    input s_mem_rdata_poison,
    output m_rdata_valid,
    output [`KMR_ENTRY_W-1:0] m_rdata_index,
    output m_rdata_beat,

    // grants
    input [ENTRIES-1:0] s_want_grant,
    input [ENTRIES*`KMR_LINK_W-1:0] s_link,
    input [ENTRIES*`KMR_TAG_W-1:0] s_src_tag,
    input [ENTRIES-1:0] s_grant_owned,
    input [ENTRIES-1:0] s_grant_err,
    output m_grant_take,
    output [`KMR_ENTRY_W-1:0] m_grant_index,
    output m_ln_dat_valid,
    input m_ln_dat_ready,
    output [`KMR_LINK_W-1:0] m_ln_dat_link,
    output [`KMR_LDAT_HDR_W-1:0] m_ln_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_ln_dat_beat,

    // memory writes
    input [ENTRIES-1:0] s_want_write,
    input [ENTRIES*`KMR_LINE_W-1:0] s_line,
    input [ENTRIES-1:0] s_poison,
    output m_write_take,
    output [`KMR_ENTRY_W-1:0] m_write_index,
    output m_mem_wr_valid,
    input m_mem_wr_ready,
    output [`KMR_TAG_W-1:0] m_mem_wr_tag,
    output [`KMR_LINE_W-1:0] m_mem_wr_line,
    output [2*`KMR_BEAT_W-1:0] m_mem_wr_data,
    output [1:0] m_mem_wr_poison,

    output m_err_protocol,
    // memory read data, grant data and memory write queues
    output [2:0] m_err_overflow,
    output m_err_poison,
    output [`KMR_LINK_W-1:0] m_err_poison_link,
    output [`KMR_LINE_W-1:0] m_err_poison_line
);

  localparam INDEX_W = `KMR_ENTRY_W;
  localparam ENTRY_INDEX_W = $clog2(ENTRIES);
  localparam BEAT_W = `KMR_BEAT_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam TAG_W = `KMR_TAG_W;
  localparam HDR_W = `KMR_LDAT_HDR_W;
  localparam LINK_W = `KMR_LINK_W;
  localparam RDATA_W = INDEX_W + 2 + BEAT_W;
  localparam RDATA_DEPTH = 4;
  localparam OUT_W = LINK_W + HDR_W + BEAT_W;
  localparam OUT_DEPTH = 4;
  localparam WRITE_W = TAG_W + LINE_W + 2 * BEAT_W + 2;
  localparam WRITE_DEPTH = 2;

  wire write_ready;
  wire [1:0] read_valid;
  wire [2*INDEX_W-1:0] read_entry;
  wire [1:0] read_beat;
  wire [1:0] data_valid;
  wire [2*BEAT_W-1:0] data_beat;
  wire [1:0] data_poison;

  // Link data in, SnpRespData and WbData for one of this slice's entries. A beat waits in a register
  // with the state of its link on arrival, so that neither the buffer nor the entries see a port or
  // link_down in the cycle the beat arrives.
  reg beat_valid_reg;
  reg [LINK_W-1:0] beat_link_reg;
  reg [HDR_W-1:0] beat_hdr_reg;
  reg [BEAT_W-1:0] beat_data_reg;
  reg beat_live_reg;

  assign s_ln_dat_ready = (~beat_valid_reg | write_ready) & ~rst;

  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg <= 1'b0;
    end else if (s_ln_dat_ready) begin
      beat_valid_reg <= s_ln_dat_valid;
    end
    if (s_ln_dat_ready) begin
      beat_link_reg <= s_ln_dat_link;
      beat_hdr_reg  <= s_ln_dat_hdr;
      beat_data_reg <= s_ln_dat_beat;
      beat_live_reg <= (s_ln_dat_link == `KMR_LINK_LOCAL) | ~link_down[s_ln_dat_link];
    end
  end

  wire [`KMR_LOP_W-1:0] in_op = beat_hdr_reg[`KMR_LDAT_OP];
  wire [TAG_W-1:0] in_tag = beat_hdr_reg[`KMR_LDAT_TAG];
  wire in_wb = in_op == `KMR_LOP_WB_DATA;
  wire in_live = beat_live_reg;
  wire in_good = (in_wb | (in_op == `KMR_LOP_SNP_RESP_DATA))
      & (in_tag[TAG_W-1:INDEX_W] == slice_id) & in_live;
  wire in_cancel = in_wb & beat_hdr_reg[`KMR_LDAT_CANCEL];
  wire in_take = beat_valid_reg & write_ready;
  wire in_valid = in_take & in_good;

  assign m_data_valid = in_valid;
  assign m_data_index = in_tag[INDEX_W-1:0];
  assign m_data_wb = in_wb;
  assign m_data_cancel = in_cancel;
  assign m_data_beat = beat_hdr_reg[`KMR_LDAT_BEAT];
  assign m_data_link = beat_link_reg;

  // memory read data has no ready, so it waits here while the buffer stages writes
  wire rdata_valid;
  wire rdata_ready;
  wire [RDATA_W-1:0] rdata;
  wire rdata_in_ready;
  wire [INDEX_W-1:0] rdata_index;
  wire [$clog2(RDATA_DEPTH+1)-1:0] rdata_count;
  wire rdata_full;
  wire rdata_empty;

  kmr_fifo #(
      .WIDTH(RDATA_W),
      .DEPTH(RDATA_DEPTH)
  ) u_rdata (
      .clk(clk),
      .rst(rst),
      .s_valid(s_mem_rdata_valid),
      .s_ready(rdata_in_ready),
      .s_data({
        s_mem_rdata_tag[INDEX_W-1:0], s_mem_rdata_beat, s_mem_rdata_poison, s_mem_rdata_data
      }),
      .m_valid(rdata_valid),
      .m_ready(rdata_ready),
      .m_data(rdata),
      .count(rdata_count),
      .full(rdata_full),
      .empty(rdata_empty)
  );

  assign rdata_ready   = write_ready;
  assign rdata_index   = rdata[RDATA_W-1-:INDEX_W];
  assign m_rdata_valid = rdata_valid & rdata_ready;
  assign m_rdata_index = rdata_index;
  assign m_rdata_beat  = rdata[BEAT_W+1];

  kmr_dbuf #(
      .ENTRIES(ENTRIES)
  ) u_dbuf (
      .clk(clk),
      .rst(rst),
      .s_write_valid({beat_valid_reg & in_good & ~in_cancel, rdata_valid}),
      .s_write_ready(write_ready),
      .s_write_entry({in_tag[ENTRY_INDEX_W-1:0], rdata_index[ENTRY_INDEX_W-1:0]}),
      .s_write_beat({beat_hdr_reg[`KMR_LDAT_BEAT], rdata[BEAT_W+1]}),
      .s_write_data({beat_data_reg, rdata[BEAT_W-1:0]}),
      .s_write_poison({beat_hdr_reg[`KMR_LDAT_POISON], rdata[BEAT_W]}),
      .s_read_valid(read_valid),
      .s_read_entry({read_entry[INDEX_W+:ENTRY_INDEX_W], read_entry[0+:ENTRY_INDEX_W]}),
      .s_read_beat(read_beat),
      .m_read_valid(data_valid),
      .m_read_data(data_beat),
      .m_read_poison(data_poison)
  );

  // grant: two beats read on port 0 into the output queue, room checked before the pick
  wire grant_valid;
  wire [ENTRIES-1:0] grant_one_hot;
  wire [INDEX_W-1:0] grant_index;
  wire [ENTRY_INDEX_W-1:0] grant_slot;
  wire [$clog2(OUT_DEPTH+1)-1:0] out_count;
  wire out_push;
  wire out_ready;
  wire [OUT_W-1:0] out_data;
  wire out_full;
  wire out_empty;
  reg grant_second_reg;
  reg [INDEX_W-1:0] grant_index_reg;
  reg [2:0] out_flight_reg;
  reg [2:0] out_flight_next;
  reg [1:0] grant_meta_valid_reg;
  reg [2*(INDEX_W+1)-1:0] grant_meta_reg;
  wire grant_room = ({1'b0, out_count} + {1'b0, out_flight_reg}) <= OUT_DEPTH - 2;
  wire grant_pick = grant_valid & ~grant_second_reg & grant_room;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_grant_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_want_grant),
      .s_accept(grant_pick),
      .m_valid(grant_valid),
      .m_grant(grant_one_hot),
      .m_index(grant_slot)
  );

  assign grant_index = {{(INDEX_W - ENTRY_INDEX_W) {1'b0}}, grant_slot};

  assign m_grant_take = grant_pick;
  assign m_grant_index = grant_index;
  assign read_valid[0] = grant_pick | grant_second_reg;
  assign read_entry[0+:INDEX_W] = grant_second_reg ? grant_index_reg : grant_index;
  assign read_beat[0] = grant_second_reg;

  always @* begin
    out_flight_next = out_flight_reg + {2'd0, read_valid[0]} - {2'd0, out_push};
  end

  always @(posedge clk) begin
    if (rst) begin
      grant_second_reg <= 1'b0;
      out_flight_reg <= 3'd0;
      grant_meta_valid_reg <= 2'b00;
    end else begin
      grant_second_reg <= grant_pick;
      out_flight_reg <= out_flight_next;
      grant_meta_valid_reg <= {grant_meta_valid_reg[0], read_valid[0]};
    end
    if (grant_pick) begin
      grant_index_reg <= grant_index;
    end
    grant_meta_reg <= {grant_meta_reg[0+:INDEX_W+1], read_entry[0+:INDEX_W], read_beat[0]};
  end

  wire [INDEX_W-1:0] out_index = grant_meta_reg[INDEX_W+2+:INDEX_W];
  wire out_beat = grant_meta_reg[INDEX_W+1];
  wire [HDR_W-1:0] out_hdr;
  wire unused_grant = ^grant_one_hot;

  assign out_push = grant_meta_valid_reg[1];
  assign out_hdr[`KMR_LDAT_TAG] = s_src_tag[out_index*TAG_W+:TAG_W];
  assign out_hdr[`KMR_LDAT_SRC_TAG] = {slice_id, out_index};
  assign out_hdr[`KMR_LDAT_OP] = `KMR_LOP_DATA;
  wire out_err = s_grant_err[out_index[ENTRY_INDEX_W-1:0]];

  assign out_hdr[`KMR_LDAT_STATE] = out_err ?
      `KMR_LST_I
      : s_grant_owned[out_index[ENTRY_INDEX_W-1:0]] ? `KMR_LST_O : `KMR_LST_S;
  assign out_hdr[`KMR_LDAT_ERR] = out_err;
  assign out_hdr[`KMR_LDAT_CANCEL] = 1'b0;
  assign out_hdr[`KMR_LDAT_BEAT] = out_beat;
  assign out_hdr[`KMR_LDAT_POISON] = data_poison[0] | out_err;

  kmr_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data({
        s_link[out_index*LINK_W+:LINK_W], out_hdr, data_beat[0+:BEAT_W] & {BEAT_W{~out_err}}
      }),
      .m_valid(m_ln_dat_valid),
      .m_ready(m_ln_dat_ready),
      .m_data(out_data),
      .count(out_count),
      .full(out_full),
      .empty(out_empty)
  );

  assign m_ln_dat_link = out_data[OUT_W-1-:LINK_W];
  assign m_ln_dat_hdr  = out_data[BEAT_W+:HDR_W];
  assign m_ln_dat_beat = out_data[0+:BEAT_W];

  // memory write: two beats read on port 1 and sent as one line
  wire write_valid;
  wire [ENTRIES-1:0] write_one_hot;
  wire [INDEX_W-1:0] write_index;
  wire [ENTRY_INDEX_W-1:0] write_slot;
  wire [$clog2(WRITE_DEPTH+1)-1:0] write_count;
  wire write_push;
  wire write_in_ready;
  wire [WRITE_W-1:0] write_data;
  wire write_full;
  wire write_empty;
  reg write_second_reg;
  reg [INDEX_W-1:0] write_index_reg;
  reg [1:0] write_flight_reg;
  reg [2:0] write_stage_valid_reg;
  reg [3*INDEX_W-1:0] write_stage_index_reg;
  reg [BEAT_W-1:0] write_low_reg;
  reg write_low_poison_reg;
  wire write_room = ({1'b0, write_count} + {1'b0, write_flight_reg}) < WRITE_DEPTH;
  wire write_pick = write_valid & ~write_second_reg & write_room;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_write_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_want_write),
      .s_accept(write_pick),
      .m_valid(write_valid),
      .m_grant(write_one_hot),
      .m_index(write_slot)
  );

  assign write_index = {{(INDEX_W - ENTRY_INDEX_W) {1'b0}}, write_slot};

  assign m_write_take = write_pick;
  assign m_write_index = write_index;
  assign read_valid[1] = write_pick | write_second_reg;
  assign read_entry[INDEX_W+:INDEX_W] = write_second_reg ? write_index_reg : write_index;
  assign read_beat[1] = write_second_reg;
  assign write_push = write_stage_valid_reg[2];

  always @(posedge clk) begin
    if (rst) begin
      write_second_reg <= 1'b0;
      write_flight_reg <= 2'd0;
      write_stage_valid_reg <= 3'b000;
    end else begin
      write_second_reg <= write_pick;
      write_flight_reg <= write_flight_reg + {1'b0, write_pick} - {1'b0, write_push};
      write_stage_valid_reg <= {write_stage_valid_reg[1:0], write_pick};
    end
    if (write_pick) begin
      write_index_reg <= write_index;
    end
    write_stage_index_reg <= {write_stage_index_reg[0+:2*INDEX_W], write_index};
    if (data_valid[1] & ~write_push) begin
      write_low_reg <= data_beat[BEAT_W+:BEAT_W];
      write_low_poison_reg <= data_poison[1];
    end
  end

  wire [INDEX_W-1:0] write_out_index = write_stage_index_reg[2*INDEX_W+:INDEX_W];
  wire write_poison = s_poison[write_out_index[ENTRY_INDEX_W-1:0]];
  wire unused_write = ^write_one_hot;

  kmr_fifo #(
      .WIDTH(WRITE_W),
      .DEPTH(WRITE_DEPTH)
  ) u_write (
      .clk(clk),
      .rst(rst),
      .s_valid(write_push),
      .s_ready(write_in_ready),
      .s_data({
        slice_id,
        write_out_index,
        s_line[write_out_index*LINE_W+:LINE_W],
        data_beat[BEAT_W+:BEAT_W] & {BEAT_W{~write_poison}},
        write_low_reg & {BEAT_W{~write_poison}},
        data_poison[1] | write_poison,
        write_low_poison_reg | write_poison
      }),
      .m_valid(m_mem_wr_valid),
      .m_ready(m_mem_wr_ready),
      .m_data(write_data),
      .count(write_count),
      .full(write_full),
      .empty(write_empty)
  );

  assign m_mem_wr_tag = write_data[WRITE_W-1-:TAG_W];
  assign m_mem_wr_line = write_data[2*BEAT_W+2+:LINE_W];
  assign m_mem_wr_data = write_data[2+:2*BEAT_W];
  assign m_mem_wr_poison = write_data[1:0];

  // poisoned beats from other sockets, logged with the line of the entry that takes them
  reg poison_reg;
  reg [LINK_W-1:0] poison_link_reg;
  reg [LINE_W-1:0] poison_line_reg;

  always @(posedge clk) begin
    if (rst) begin
      poison_reg <= 1'b0;
    end else begin
      poison_reg <= in_valid & ~in_cancel & beat_hdr_reg[`KMR_LDAT_POISON]
          & (beat_link_reg != `KMR_LINK_LOCAL);
    end
    poison_link_reg <= beat_link_reg;
    poison_line_reg <= s_line[in_tag[ENTRY_INDEX_W-1:0]*LINE_W+:LINE_W];
  end

  assign m_err_poison = poison_reg;
  assign m_err_poison_link = poison_link_reg;
  assign m_err_poison_line = poison_line_reg;

  wire unused = ^{rdata_index, read_entry, rdata_count, rdata_full, rdata_empty, out_full, out_empty, write_full, write_empty,
                  data_valid[0], beat_hdr_reg[`KMR_LDAT_SRC_TAG], beat_hdr_reg[`KMR_LDAT_ERR],
                  beat_hdr_reg[`KMR_LDAT_STATE], s_mem_rdata_tag[TAG_W-1:INDEX_W]};

  assign m_err_protocol = in_take & ~in_good & in_live;
  assign m_err_overflow = {
    write_push & ~write_in_ready, out_push & ~out_ready, s_mem_rdata_valid & ~rdata_in_ready
  };

endmodule
