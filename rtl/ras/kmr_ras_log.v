`include "kmr_defs.vh"

module kmr_ras_log #(
    parameter INFO_W   = 29,
    parameter EVENTS_W = 6
) (
    input clk,
    input rst,

    // errors of the cycle, the line and source of the first of them
    input [EVENTS_W-1:0] s_event_count,
    input [`KMR_LINE_W-1:0] s_event_line,
    input [INFO_W-1:0] s_event_info,

    // write one to VALID, write one to OVERFLOW
    input s_clear,
    input s_clear_overflow,

    output m_valid,
    output m_overflow,
    output [15:0] m_count,
    output [`KMR_LINE_W-1:0] m_line,
    output [INFO_W-1:0] m_info
);

  localparam LINE_W = `KMR_LINE_W;
  localparam COUNT_W = 16;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  reg valid_reg;
  reg valid_next;
  reg overflow_reg;
  reg overflow_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [LINE_W-1:0] line_reg;
  reg [LINE_W-1:0] line_next;
  reg [INFO_W-1:0] info_reg;
  reg [INFO_W-1:0] info_next;
  reg [COUNT_W:0] count_sum;

  wire event_any = s_event_count != {EVENTS_W{1'b0}};
  wire event_several = s_event_count > {{(EVENTS_W - 1) {1'b0}}, 1'b1};

  // a clear and an event in one cycle leave the event logged, so no error is lost to a clear
  always @* begin
    valid_next = valid_reg;
    overflow_next = overflow_reg & ~s_clear_overflow;
    count_next = count_reg;
    line_next = line_reg;
    info_next = info_reg;

    if (s_clear) begin
      valid_next = 1'b0;
      overflow_next = 1'b0;
      count_next = {COUNT_W{1'b0}};
      line_next = {LINE_W{1'b0}};
      info_next = {INFO_W{1'b0}};
    end

    // several errors in a cycle count as consecutive ones
    count_sum  = {1'b0, count_next} + {{(COUNT_W + 1 - EVENTS_W) {1'b0}}, s_event_count};
    count_next = count_sum[COUNT_W] ? COUNT_MAX : count_sum[COUNT_W-1:0];
    if (event_any) begin
      if (valid_next | event_several) begin
        overflow_next = 1'b1;
      end
      if (~valid_next) begin
        valid_next = 1'b1;
        line_next  = s_event_line;
        info_next  = s_event_info;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      overflow_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
      line_reg <= {LINE_W{1'b0}};
      info_reg <= {INFO_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      overflow_reg <= overflow_next;
      count_reg <= count_next;
      line_reg <= line_next;
      info_reg <= info_next;
    end
  end

  assign m_valid = valid_reg;
  assign m_overflow = overflow_reg;
  assign m_count = count_reg;
  assign m_line = line_reg;
  assign m_info = info_reg;

endmodule
