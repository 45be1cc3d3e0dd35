`include "kmr_defs.vh"

module kmr_top_ras_merge #(
    parameter SOURCES  = 4,
    parameter SOURCE_W = 1,
    parameter INFO_W   = 29,
    parameter LINE     = 1,
    parameter EVENTS_W = 6,
    parameter GROUP    = 8
) (
    input clk,
    input rst,

    // events of each source in the cycle
    input [SOURCES*SOURCE_W-1:0] s_count,
    input [SOURCES*`KMR_LINE_W-1:0] s_line,
    input [SOURCES*INFO_W-1:0] s_info,

    // events of the class in the cycle, with the lowest source among them first
    output [EVENTS_W-1:0] m_count,
    output [`KMR_LINE_W-1:0] m_line,
    output [INFO_W-1:0] m_info
);

  localparam LINE_W = `KMR_LINE_W;
  localparam GROUPS = (SOURCES + GROUP - 1) / GROUP;

  // source counts and the lowest source with an event
  reg [SOURCES-1:0] active;
  reg [ LINE_W-1:0] first_line;
  reg [ INFO_W-1:0] first_info;

  always @* begin : b_first
    integer source;
    reg found;

    found = 1'b0;
    first_line = {LINE_W{1'b0}};
    first_info = {INFO_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      active[source] = s_count[source*SOURCE_W+:SOURCE_W] != {SOURCE_W{1'b0}};
      if (active[source] & ~found) begin
        first_info = s_info[source*INFO_W+:INFO_W];
        if (LINE != 0) begin
          first_line = s_line[source*LINE_W+:LINE_W];
        end
        found = 1'b1;
      end
    end
  end

  generate
    if (LINE == 0) begin : g_no_line
      wire unused_line;

      assign unused_line = ^s_line;
    end
  endgenerate

  // stage 1, group sums
  reg [GROUPS*EVENTS_W-1:0] group_sum;
  reg [GROUPS*EVENTS_W-1:0] group_sum_reg;
  reg [LINE_W-1:0] first_line_reg;
  reg [INFO_W-1:0] first_info_reg;

  always @* begin : b_group_sum
    integer group_index;
    integer member;
    integer source;
    reg [EVENTS_W-1:0] sum;

    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      sum = {EVENTS_W{1'b0}};
      for (member = 0; member < GROUP; member = member + 1) begin
        source = group_index * GROUP + member;
        if (source < SOURCES) begin
          sum = sum + {{(EVENTS_W - SOURCE_W) {1'b0}}, s_count[source*SOURCE_W+:SOURCE_W]};
        end
      end
      group_sum[group_index*EVENTS_W+:EVENTS_W] = sum;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      group_sum_reg <= {(GROUPS * EVENTS_W) {1'b0}};
    end else begin
      group_sum_reg <= group_sum;
    end
    first_line_reg <= first_line;
    first_info_reg <= first_info;
  end

  // stage 2, class total
  reg [EVENTS_W-1:0] total;
  reg [EVENTS_W-1:0] total_reg;
  reg [  LINE_W-1:0] line_reg;
  reg [  INFO_W-1:0] info_reg;

  always @* begin : b_total
    integer group_index;

    total = {EVENTS_W{1'b0}};
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
      total = total + group_sum_reg[group_index*EVENTS_W+:EVENTS_W];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      total_reg <= {EVENTS_W{1'b0}};
    end else begin
      total_reg <= total;
    end
    line_reg <= first_line_reg;
    info_reg <= first_info_reg;
  end

  assign m_count = total_reg;
  assign m_line  = line_reg;
  assign m_info  = info_reg;

endmodule
