module kmr_mem_events #(
    parameter SOURCES = 2,
    parameter WIDTH   = 8,
    parameter DEPTH   = 4
) (
    input clk,
    input rst,

    input [SOURCES-1:0] s_valid,
    input [SOURCES*WIDTH-1:0] s_data,

    output m_valid,
    output [WIDTH-1:0] m_data
);

  localparam INDEX_W = SOURCES > 1 ? $clog2(SOURCES) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);

  reg out_valid_reg;
  reg [WIDTH-1:0] out_data_reg;

  wire [SOURCES-1:0] queue_full;
  wire [SOURCES-1:0] queue_valid;
  wire [SOURCES*WIDTH-1:0] queue_data;
  wire [SOURCES-1:0] queue_pop;
  wire [SOURCES-1:0] unused_ready;
  wire [SOURCES*COUNT_W-1:0] unused_count;
  wire [SOURCES-1:0] unused_empty;
  wire pick_valid;
  wire [SOURCES-1:0] pick_grant;
  wire [INDEX_W-1:0] pick_index;

  // one queue per source, and an event that finds its queue full is dropped
  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      kmr_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .OUTPUT_REG(0)
      ) u_queue (
          .clk(clk),
          .rst(rst),
          .s_valid(s_valid[source] & ~queue_full[source]),
          .s_ready(unused_ready[source]),
          .s_data(s_data[source*WIDTH+:WIDTH]),
          .m_valid(queue_valid[source]),
          .m_ready(queue_pop[source]),
          .m_data(queue_data[source*WIDTH+:WIDTH]),
          .count(unused_count[source*COUNT_W+:COUNT_W]),
          .full(queue_full[source]),
          .empty(unused_empty[source])
      );
    end
  endgenerate

  // one event leaves per cycle
  kmr_rr_arb #(
      .N(SOURCES)
  ) u_pick (
      .clk(clk),
      .rst(rst),
      .s_request(queue_valid),
      .s_accept(1'b1),
      .m_valid(pick_valid),
      .m_grant(pick_grant),
      .m_index(pick_index)
  );

  assign queue_pop = pick_grant;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= pick_valid;
    end
    out_data_reg <= queue_data[pick_index*WIDTH+:WIDTH];
  end

  assign m_valid = out_valid_reg & ~rst;
  assign m_data  = out_data_reg;

endmodule
