`include "kmr_defs.vh"

module kmr_engine_egress (
    input clk,
    input rst,

    // line buffer reads issued for fills and for SnpRespData and writebacks, and their data
    input s_fill_read_valid,
    input [`KMR_CLUSTER_W-1:0] s_fill_read_cluster,
    input [`KMR_CDATD_W-1:0] s_fill_read_header,
    input s_out_read_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_out_read_index,
    input s_out_read_wb,
    input [`KMR_LINK_W-1:0] s_out_read_link,
    input [`KMR_LDAT_HDR_W-1:0] s_out_read_header,
    input [`KMR_LINE_W-1:0] s_out_read_line,
    input [2*`KMR_BEAT_W-1:0] s_read_data,
    input [1:0] s_read_poison,

    // room for the reads
    output [`KMR_CLUSTERS-1:0] m_fill_space,
    output m_ldat_space,
    output m_wb_space,

    // Writeback beats by LTT entry. Beat 0 is offered only while the writeback buffer has a free
    // entry, so that an offer is taken without waiting for a home, and not in the cycle in which a
    // home snoop decides to take the line. A line that its entry lent to a home snoop is dropped.
    // The offer of beat 0 and every beat that leaves are reported.
    input s_wb_room,
    input [`KMR_LTT_ENTRIES-1:0] s_wb_drop,
    input s_lend_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_lend_index,
    output m_wb_left,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_wb_left_index,
    output m_wb_left_beat,

    output [`KMR_CLUSTERS-1:0] m_cl_dat_valid,
    input [`KMR_CLUSTERS-1:0] m_cl_dat_ready,
    output [`KMR_CLUSTERS*`KMR_CDATD_W-1:0] m_cl_dat_msg,
    output m_ln_dat_valid,
    input m_ln_dat_ready,
    output [`KMR_LINK_W-1:0] m_ln_dat_link,
    output [`KMR_LDAT_HDR_W-1:0] m_ln_dat_hdr,
    output [`KMR_BEAT_W-1:0] m_ln_dat_beat,
    output m_wb_valid,
    input m_wb_ready,
    output [`KMR_LINE_W-1:0] m_wb_line,
    output m_wb_beat,
    output [`KMR_BEAT_W-1:0] m_wb_data,
    output m_wb_poison
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam LINE_W = `KMR_LINE_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam OUT_DEPTH = 4;
  localparam COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam INDEX_W = $clog2(`KMR_LTT_ENTRIES);

  // reads in flight, two cycles to the data
  reg [1:0] fill_stage_valid_reg;
  reg [2*`KMR_CLUSTER_W-1:0] fill_stage_cluster_reg;
  reg [2*`KMR_CDATD_W-1:0] fill_stage_header_reg;
  reg [1:0] out_stage_valid_reg;
  reg [1:0] out_stage_wb_reg;
  reg [2*`KMR_LINK_W-1:0] out_stage_link_reg;
  reg [2*`KMR_LDAT_HDR_W-1:0] out_stage_header_reg;
  reg [2*LINE_W-1:0] out_stage_line_reg;
  reg [2*INDEX_W-1:0] out_stage_index_reg;

  always @(posedge clk) begin
    if (rst) begin
      fill_stage_valid_reg <= 2'b00;
      out_stage_valid_reg  <= 2'b00;
    end else begin
      fill_stage_valid_reg <= {fill_stage_valid_reg[0], s_fill_read_valid};
      out_stage_valid_reg  <= {out_stage_valid_reg[0], s_out_read_valid};
    end
    fill_stage_cluster_reg <= {fill_stage_cluster_reg[0+:`KMR_CLUSTER_W], s_fill_read_cluster};
    fill_stage_header_reg <= {fill_stage_header_reg[0+:`KMR_CDATD_W], s_fill_read_header};
    out_stage_wb_reg <= {out_stage_wb_reg[0], s_out_read_wb};
    out_stage_link_reg <= {out_stage_link_reg[0+:`KMR_LINK_W], s_out_read_link};
    out_stage_header_reg <= {out_stage_header_reg[0+:`KMR_LDAT_HDR_W], s_out_read_header};
    out_stage_line_reg <= {out_stage_line_reg[0+:LINE_W], s_out_read_line};
    out_stage_index_reg <= {out_stage_index_reg[0+:INDEX_W], s_out_read_index};
  end

  // fill queues of the four ports
  wire [`KMR_CLUSTER_W-1:0] fill_done_cluster;
  wire [  `KMR_CDATD_W-1:0] fill_done_header;
  wire [  `KMR_CDATD_W-1:0] fill_done_msg;

  assign fill_done_cluster = fill_stage_cluster_reg[`KMR_CLUSTER_W+:`KMR_CLUSTER_W];
  assign fill_done_header = fill_stage_header_reg[`KMR_CDATD_W+:`KMR_CDATD_W];
  assign fill_done_msg = {
    fill_done_header[`KMR_CDATD_W-1:BEAT_W+1],
    fill_done_header[BEAT_W] | s_read_poison[0],
    s_read_data[0+:BEAT_W]
  };

  genvar port;
  generate
    for (port = 0; port < CLUSTERS; port = port + 1) begin : g_fill
      wire [COUNT_W-1:0] count;
      wire [COUNT_W-1:0] inflight;
      wire push;
      wire unused_fifo;
      wire full;
      wire empty;
      wire unused_fifo_state;

      assign push = fill_stage_valid_reg[1] & (fill_done_cluster == port);
      assign inflight = {{(COUNT_W - 1) {1'b0}}, fill_stage_valid_reg[0]
          & (fill_stage_cluster_reg[0+:`KMR_CLUSTER_W] == port)}
          + {{(COUNT_W - 1) {1'b0}}, push};
      assign m_fill_space[port] = count + inflight < OUT_DEPTH;

      kmr_fifo #(
          .WIDTH(`KMR_CDATD_W),
          .DEPTH(OUT_DEPTH)
      ) u_fill_fifo (
          .clk(clk),
          .rst(rst),
          .s_valid(push),
          .s_ready(unused_fifo),
          .s_data(fill_done_msg),
          .m_valid(m_cl_dat_valid[port]),
          .m_ready(m_cl_dat_ready[port]),
          .m_data(m_cl_dat_msg[port*`KMR_CDATD_W+:`KMR_CDATD_W]),
          .count(count),
          .full(full),
          .empty(empty)
      );

      assign unused_fifo_state = ^{unused_fifo, full, empty};
    end
  endgenerate

  // SnpRespData and writeback queues
  wire out_push;
  wire ldat_push;
  wire wb_push;
  wire [`KMR_LDAT_HDR_W-1:0] out_done_header;
  wire [COUNT_W-1:0] ldat_count;
  wire [COUNT_W-1:0] wb_count;
  wire [COUNT_W-1:0] ldat_inflight;
  wire [COUNT_W-1:0] wb_inflight;
  wire ldat_fifo_valid;
  wire wb_fifo_valid;
  wire [`KMR_LINK_W+`KMR_LDAT_HDR_W+BEAT_W-1:0] ldat_fifo_data;
  wire [INDEX_W+LINE_W+2+BEAT_W-1:0] wb_fifo_data;
  wire unused_ldat_ready;
  wire ldat_full;
  wire ldat_empty;
  wire wb_full;
  wire wb_empty;
  wire unused_wb_ready;

  assign out_push = out_stage_valid_reg[1];
  assign ldat_push = out_push & ~out_stage_wb_reg[1];
  assign wb_push = out_push & out_stage_wb_reg[1];
  assign out_done_header = {
    s_read_poison[1], out_stage_header_reg[`KMR_LDAT_HDR_W+:`KMR_LDAT_HDR_W-1]
  };
  assign ldat_inflight = {{(COUNT_W - 1) {1'b0}}, out_stage_valid_reg[0] & ~out_stage_wb_reg[0]}
      + {{(COUNT_W - 1) {1'b0}}, ldat_push};
  assign wb_inflight = {{(COUNT_W - 1) {1'b0}}, out_stage_valid_reg[0] & out_stage_wb_reg[0]}
      + {{(COUNT_W - 1) {1'b0}}, wb_push};
  assign m_ldat_space = ldat_count + ldat_inflight < OUT_DEPTH;
  assign m_wb_space = wb_count + wb_inflight + 1'b1 < OUT_DEPTH;

  kmr_fifo #(
      .WIDTH(`KMR_LINK_W + `KMR_LDAT_HDR_W + BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_ldat_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(ldat_push),
      .s_ready(unused_ldat_ready),
      .s_data({
        out_stage_link_reg[`KMR_LINK_W+:`KMR_LINK_W], out_done_header, s_read_data[BEAT_W+:BEAT_W]
      }),
      .m_valid(ldat_fifo_valid),
      .m_ready(m_ln_dat_ready),
      .m_data(ldat_fifo_data),
      .count(ldat_count),
      .full(ldat_full),
      .empty(ldat_empty)
  );

  assign m_ln_dat_valid = ldat_fifo_valid;
  assign m_ln_dat_link  = ldat_fifo_data[`KMR_LDAT_HDR_W+BEAT_W+:`KMR_LINK_W];
  assign m_ln_dat_hdr   = ldat_fifo_data[BEAT_W+:`KMR_LDAT_HDR_W];
  assign m_ln_dat_beat  = ldat_fifo_data[0+:BEAT_W];

  wire [INDEX_W-1:0] wb_entry;
  wire wb_dropped;
  wire wb_held;
  wire wb_pop;

  kmr_fifo #(
      .WIDTH(INDEX_W + LINE_W + 2 + BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_wb_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(wb_push),
      .s_ready(unused_wb_ready),
      .s_data({
        out_stage_index_reg[INDEX_W+:INDEX_W],
        out_stage_line_reg[LINE_W+:LINE_W],
        out_stage_header_reg[`KMR_LDAT_HDR_W+24],
        s_read_poison[1],
        s_read_data[BEAT_W+:BEAT_W]
      }),
      .m_valid(wb_fifo_valid),
      .m_ready(wb_pop),
      .m_data(wb_fifo_data),
      .count(wb_count),
      .full(wb_full),
      .empty(wb_empty)
  );

  // beat 0 waits in the queue until beat 1 is behind it
  assign wb_entry = wb_fifo_data[BEAT_W+2+LINE_W+:INDEX_W];
  assign wb_dropped = s_wb_drop[wb_entry];
  assign wb_held = s_lend_valid & (s_lend_index == wb_entry) & ~wb_fifo_data[BEAT_W+1];
  assign m_wb_valid = wb_fifo_valid & ~wb_dropped & ~wb_held
      & (wb_fifo_data[BEAT_W+1] | (wb_count > 1) & s_wb_room);
  assign wb_pop = wb_fifo_valid & wb_dropped | m_wb_valid & m_wb_ready;
  assign m_wb_left = wb_pop | m_wb_valid & ~wb_fifo_data[BEAT_W+1];
  assign m_wb_left_index = wb_entry;
  assign m_wb_left_beat = wb_fifo_data[BEAT_W+1];
  assign m_wb_line = wb_fifo_data[BEAT_W+2+:LINE_W];
  assign m_wb_beat = wb_fifo_data[BEAT_W+1];
  assign m_wb_poison = wb_fifo_data[BEAT_W];
  assign m_wb_data = wb_fifo_data[0+:BEAT_W];

  wire unused_egress;
  assign unused_egress = ^{
    unused_ldat_ready,
    unused_wb_ready,
    out_stage_header_reg[0+:`KMR_LDAT_HDR_W],
    out_stage_header_reg[2*`KMR_LDAT_HDR_W-1],
    ldat_full,
    ldat_empty,
    wb_full,
    wb_empty
  };

endmodule
