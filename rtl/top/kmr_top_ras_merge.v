`include "kmr_defs.vh"

module kmr_top_ras_merge #(
    parameter SOURCES = 4,
    parameter INFO_W = 29,
    parameter LINE = 1,
    parameter PENDING_W = 16
) (
    input clk,
    input rst,

    input [SOURCES-1:0] s_valid,
    input [SOURCES*`KMR_LINE_W-1:0] s_line,
    input [SOURCES*INFO_W-1:0] s_info,

    output m_valid,
    output [`KMR_LINE_W-1:0] m_line,
    output [INFO_W-1:0] m_info
);

  localparam LINE_W = `KMR_LINE_W;
  localparam [PENDING_W-1:0] PENDING_ONE = 1;
  localparam [PENDING_W-1:0] PENDING_MAX = {PENDING_W{1'b1}};

  // Every source keeps a count of its events not yet passed on, so events of one class that meet in a
  // cycle are all counted one after the other. A source keeps the line and information of its oldest
  // waiting event, which is the one that matters when the log is empty. A count saturates at 65,535
  // waiting events, which is also where the COUNT field of a log stops.
  reg [SOURCES*PENDING_W-1:0] pending_reg;
  reg [SOURCES-1:0] waiting_reg;
  reg [SOURCES-1:0] single_reg;
  wire [SOURCES-1:0] pick;

  // lowest waiting source first
  assign pick = waiting_reg & ~(waiting_reg - 1'b1);
  assign m_valid = |waiting_reg;

  always @(posedge clk) begin : b_pending
    integer source;
    reg [PENDING_W-1:0] count;

    if (rst) begin
      pending_reg <= {SOURCES * PENDING_W{1'b0}};
      waiting_reg <= {SOURCES{1'b0}};
      single_reg  <= {SOURCES{1'b0}};
    end else begin
      for (source = 0; source < SOURCES; source = source + 1) begin
        count = pending_reg[source*PENDING_W+:PENDING_W];
        if (s_valid[source] & ~pick[source] & (count != PENDING_MAX)) begin
          count = count + 1'b1;
        end else if (~s_valid[source] & pick[source]) begin
          count = count - 1'b1;
        end
        pending_reg[source*PENDING_W+:PENDING_W] <= count;
        waiting_reg[source] <= count != {PENDING_W{1'b0}};
        single_reg[source] <= count == PENDING_ONE;
      end
    end
  end

  // records of the oldest waiting event
  wire [SOURCES-1:0] capture;
  wire [SOURCES*INFO_W-1:0] infos;
  wire [SOURCES*LINE_W-1:0] lines;

  assign capture = s_valid & (~waiting_reg | (pick & single_reg));

  genvar record;
  generate
    for (record = 0; record < SOURCES; record = record + 1) begin : g_record
      reg [INFO_W-1:0] info_reg;

      always @(posedge clk) begin
        if (capture[record]) begin
          info_reg <= s_info[record*INFO_W+:INFO_W];
        end
      end

      assign infos[record*INFO_W+:INFO_W] = info_reg;

      if (LINE != 0) begin : g_line
        reg [LINE_W-1:0] line_reg;

        always @(posedge clk) begin
          if (capture[record]) begin
            line_reg <= s_line[record*LINE_W+:LINE_W];
          end
        end

        assign lines[record*LINE_W+:LINE_W] = line_reg;
      end else begin : g_no_line
        wire unused_line;

        assign unused_line = ^s_line[record*LINE_W+:LINE_W];
        assign lines[record*LINE_W+:LINE_W] = {LINE_W{1'b0}};
      end
    end
  endgenerate

  // output select
  reg [LINE_W-1:0] line;
  reg [INFO_W-1:0] info;

  always @* begin : b_select
    integer index;

    line = {LINE_W{1'b0}};
    info = {INFO_W{1'b0}};
    for (index = 0; index < SOURCES; index = index + 1) begin
      line = line | (lines[index*LINE_W+:LINE_W] & {LINE_W{pick[index]}});
      info = info | (infos[index*INFO_W+:INFO_W] & {INFO_W{pick[index]}});
    end
  end

  assign m_line = line;
  assign m_info = info;

endmodule
