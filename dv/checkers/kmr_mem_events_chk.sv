module kmr_mem_events_chk #(
    parameter int SOURCES = 2,
    parameter int WIDTH   = 8,
    parameter int COUNT_W = 3
) (
    input logic clk,
    input logic rst,
    input logic [SOURCES-1:0] s_valid,
    input logic [SOURCES*WIDTH-1:0] s_data,
    input logic [COUNT_W-1:0] m_count,
    input logic [WIDTH-1:0] m_data
);

  function automatic logic [WIDTH-1:0] lowest(input logic [SOURCES-1:0] valid,
                                              input logic [SOURCES*WIDTH-1:0] data);
    for (int source = 0; source < SOURCES; source++) begin
      if (valid[source]) return data[source*WIDTH+:WIDTH];
    end
    return '0;
  endfunction

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> m_count == 0);

  // every event of a cycle counted in the next, and the lowest source named
  a_every_event_counted :
  assert property (@(posedge clk) disable iff (rst) ##1 !$past(
      rst
  ) |-> m_count == COUNT_W'($countones(
      $past(s_valid)
  )));
  a_lowest_source :
  assert property (@(posedge clk) disable iff (rst) ##1 !$past(
      rst
  ) && m_count != 0 |-> m_data == lowest(
      $past(s_valid), $past(s_data)
  ));

  c_all_sources :
  cover property (@(posedge clk) disable iff (rst) s_valid == '1);

endmodule

bind kmr_mem_events kmr_mem_events_chk #(
    .SOURCES(SOURCES),
    .WIDTH  (WIDTH),
    .COUNT_W(COUNT_W)
) u_kmr_mem_events_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_data(s_data),
    .m_count(m_count),
    .m_data(m_data)
);
