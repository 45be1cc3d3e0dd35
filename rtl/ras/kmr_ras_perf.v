`include "kmr_defs.vh"

module kmr_ras_perf #(
    parameter CYCLES_W = 32
) (
    input clk,
    input rst,

    // lookup made by slice s for a request of port k, bit 4s+k
    input [`KMR_SLICES*`KMR_CLUSTERS-1:0] s_lookup,
    input s_run,
    input s_clear,

    output [CYCLES_W-1:0] m_cycles,
    output [`KMR_CLUSTERS*CYCLES_W-1:0] m_lookups
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam SLICES = `KMR_SLICES;
  localparam LOOKUP_SUM_W = $clog2(SLICES + 1);

  reg [SLICES*CLUSTERS-1:0] perf_lookup_reg;
  reg [CYCLES_W-1:0] perf_cycles_reg;
  reg [CYCLES_W-1:0] perf_lookup_count_reg[0:CLUSTERS-1];
  reg [LOOKUP_SUM_W-1:0] lookup_sum[0:CLUSTERS-1];

  always @(posedge clk) begin
    if (rst) begin
      perf_lookup_reg <= {(SLICES * CLUSTERS) {1'b0}};
    end else begin
      perf_lookup_reg <= s_lookup;
    end
  end

  // lookups of each port over the slices
  always @* begin : p_lookup_sum
    integer port;
    integer slice;
    for (port = 0; port < CLUSTERS; port = port + 1) begin
      lookup_sum[port] = {LOOKUP_SUM_W{1'b0}};
      for (slice = 0; slice < SLICES; slice = slice + 1) begin
        lookup_sum[port] = lookup_sum[port]
            + {{(LOOKUP_SUM_W - 1) {1'b0}}, perf_lookup_reg[slice*CLUSTERS+port]};
      end
    end
  end

  always @(posedge clk) begin : p_perf
    integer port;
    if (rst || s_clear) begin
      perf_cycles_reg <= {CYCLES_W{1'b0}};
      for (port = 0; port < CLUSTERS; port = port + 1) begin
        perf_lookup_count_reg[port] <= {CYCLES_W{1'b0}};
      end
    end else if (s_run) begin
      perf_cycles_reg <= perf_cycles_reg + 1'b1;
      for (port = 0; port < CLUSTERS; port = port + 1) begin
        perf_lookup_count_reg[port] <= perf_lookup_count_reg[port]
            + {{(CYCLES_W - LOOKUP_SUM_W) {1'b0}}, lookup_sum[port]};
      end
    end
  end

  assign m_cycles = perf_cycles_reg;

  genvar port_number;
  generate
    for (port_number = 0; port_number < CLUSTERS; port_number = port_number + 1) begin : g_port
      assign m_lookups[port_number*CYCLES_W+:CYCLES_W] = perf_lookup_count_reg[port_number];
    end
  endgenerate

endmodule
