`include "kmr_defs.vh"

module kmr_top_ras_merge_chk #(
    parameter int SOURCES  = 4,
    parameter int SOURCE_W = 1,
    parameter int INFO_W   = 29,
    parameter int LINE     = 1,
    parameter int EVENTS_W = 6
) (
    input logic clk,
    input logic rst,
    input logic [SOURCES*SOURCE_W-1:0] s_count,
    input logic [SOURCES*`KMR_LINE_W-1:0] s_line,
    input logic [SOURCES*INFO_W-1:0] s_info,
    input logic [EVENTS_W-1:0] m_count,
    input logic [`KMR_LINE_W-1:0] m_line,
    input logic [INFO_W-1:0] m_info
);

  localparam int LINE_W = `KMR_LINE_W;

  // the count holds every source at its most
  initial begin
    if (SOURCES * ((1 << SOURCE_W) - 1) >= (1 << EVENTS_W))
      $fatal(1, "kmr_top_ras_merge_chk: %0d sources overflow a %0d-bit count", SOURCES, EVENTS_W);
  end

  function automatic int total(input logic [SOURCES*SOURCE_W-1:0] count);
    int sum = 0;
    for (int source = 0; source < SOURCES; source++) sum += int'(count[source*SOURCE_W+:SOURCE_W]);
    return sum;
  endfunction

  function automatic int lowest(input logic [SOURCES*SOURCE_W-1:0] count);
    for (int source = 0; source < SOURCES; source++) begin
      if (count[source*SOURCE_W+:SOURCE_W] != 0) return source;
    end
    return 0;
  endfunction

  // sources two cycles back, as the output shows them
  logic [SOURCES*SOURCE_W-1:0] count_history[2];
  logic [SOURCES*LINE_W-1:0] line_history[2];
  logic [SOURCES*INFO_W-1:0] info_history[2];
  int valid_history;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_history <= 0;
    end else if (valid_history < 2) begin
      valid_history <= valid_history + 1;
    end
    count_history[0] <= s_count;
    count_history[1] <= count_history[0];
    line_history[0] <= s_line;
    line_history[1] <= line_history[0];
    info_history[0] <= s_info;
    info_history[1] <= info_history[0];
  end

  bit started;

  always_ff @(posedge clk) started <= 1'b1;

  a_quiet_after_reset :
  assert property (@(posedge clk) started && $past(rst) |-> m_count == 0);

  // every event counted once, two cycles after it arrives
  a_every_event_counted :
  assert property (@(posedge clk) disable iff (rst) valid_history == 2 |-> int'(m_count) == total(
      count_history[1]
  ));

  // the first event is the lowest source of its cycle
  a_lowest_first :
  assert property (@(posedge clk) disable iff (rst) valid_history == 2 && m_count != 0
      |-> m_info == info_history[1][lowest(
      count_history[1]
  )*INFO_W+:INFO_W] && (LINE == 0 || m_line == line_history[1][lowest(
      count_history[1]
  )*LINE_W+:LINE_W]));

  c_several :
  cover property (@(posedge clk) disable iff (rst) m_count > 1);

endmodule

bind kmr_top_ras_merge kmr_top_ras_merge_chk #(
    .SOURCES (SOURCES),
    .SOURCE_W(SOURCE_W),
    .INFO_W  (INFO_W),
    .LINE    (LINE),
    .EVENTS_W(EVENTS_W)
) u_kmr_top_ras_merge_chk (
    .clk(clk),
    .rst(rst),
    .s_count(s_count),
    .s_line(s_line),
    .s_info(s_info),
    .m_count(m_count),
    .m_line(m_line),
    .m_info(m_info)
);
