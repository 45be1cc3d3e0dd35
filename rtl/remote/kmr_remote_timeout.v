`include "kmr_defs.vh"

module kmr_remote_timeout #(
    parameter ENTRIES = `KMR_RT_ENTRIES,
    parameter WAIT_W  = 13
) (
    input clk,
    input rst,
    input [`KMR_LINKS-1:0] link_down,

    // entries that wait for their home, the home of each, and entries that start again
    input [ENTRIES-1:0] s_open,
    input [ENTRIES*`KMR_LINK_W-1:0] s_link,
    input [ENTRIES-1:0] s_restart,
    input [ENTRIES-1:0] s_valid_next,

    // counted in ticks, zero limit disables it
    input s_tick,
    input [WAIT_W-1:0] s_wait_limit,

    output [ENTRIES-1:0] m_report,
    output [$clog2(ENTRIES)-1:0] m_report_index,
    output [`KMR_LINKS-1:0] m_contain_link,
    output m_timeout_valid,
    input m_timeout_ready
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam LINK_W = `KMR_LINK_W;
  localparam LINKS = `KMR_LINKS;

  function [INDEX_W-1:0] lowest_index;
    input [ENTRIES-1:0] vector;
    integer index;
    begin
      lowest_index = {INDEX_W{1'b0}};
      for (index = ENTRIES - 1; index >= 0; index = index - 1) begin
        if (vector[index]) begin
          lowest_index = index[INDEX_W-1:0];
        end
      end
    end
  endfunction

  // one wait counter per entry for a home behind a link
  reg [WAIT_W-1:0] wait_count_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] waiting;
  reg [ENTRIES-1:0] expired_reg;
  reg [ENTRIES-1:0] report_reg;
  reg [ENTRIES-1:0] expire;
  reg [LINKS-1:0] contain_next;
  reg [LINKS-1:0] contain_reg;
  wire [INDEX_W-1:0] report_entry;
  wire wait_enable;

  assign wait_enable = |s_wait_limit;

  always @* begin : b_wait
    integer entry;
    reg [LINK_W-1:0] link;

    contain_next = {LINKS{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      link = s_link[entry*LINK_W+:LINK_W];
      waiting[entry] = s_open[entry] & (link != `KMR_LINK_LOCAL) & ~link_down[link];
      expire[entry] = waiting[entry] & ~s_restart[entry] & ~expired_reg[entry] & wait_enable
          & (wait_count_reg[entry] == s_wait_limit);
      contain_next = contain_next | ({{(LINKS - 1) {1'b0}}, expire[entry]} << link);
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_wait
      always @(posedge clk) begin
        if (rst | s_restart[slot] | ~waiting[slot]) begin
          wait_count_reg[slot] <= {WAIT_W{1'b0}};
        end else if (s_tick & ~expired_reg[slot]) begin
          wait_count_reg[slot] <= wait_count_reg[slot] + 1'b1;
        end
      end
    end
  endgenerate

  assign report_entry = lowest_index(report_reg);

  always @(posedge clk) begin
    if (rst) begin
      expired_reg <= {ENTRIES{1'b0}};
      report_reg  <= {ENTRIES{1'b0}};
      contain_reg <= {LINKS{1'b0}};
    end else begin
      expired_reg <= (expired_reg | expire) & waiting & ~s_restart;
      report_reg <= (report_reg | expire) & s_valid_next & ~({{(ENTRIES - 1) {1'b0}}, m_timeout_valid
          & m_timeout_ready} << report_entry);
      contain_reg <= contain_next;
    end
  end

  assign m_report = report_reg;
  assign m_report_index = report_entry;
  assign m_contain_link = contain_reg;
  assign m_timeout_valid = |report_reg;

endmodule
