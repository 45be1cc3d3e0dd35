`include "kmr_defs.vh"

module kmr_engine_poison #(
    parameter ENTRIES = `KMR_LTT_ENTRIES
) (
    input clk,
    input rst,
    input [`KMR_SOCKET_W-1:0] socket_id,
    input [ENTRIES*`KMR_LINE_W-1:0] s_entry_line,

    // DAT up beats taken from a cluster
    input s_beat_valid,
    input s_beat_poison,
    input [$clog2(ENTRIES)-1:0] s_beat_entry,
    input [`KMR_CLUSTER_W-1:0] s_beat_cluster,

    // grant beats of escalated requests
    input s_grant_valid,
    input s_grant_poison,
    input s_grant_err,
    input [$clog2(ENTRIES)-1:0] s_grant_entry,

    // poisoned beats with the line of the transaction that receives them
    output m_cluster_valid,
    output [`KMR_CLUSTER_W-1:0] m_cluster,
    output [`KMR_LINE_W-1:0] m_cluster_line,
    output m_link_valid,
    output [`KMR_LINK_W-1:0] m_link,
    output [`KMR_LINE_W-1:0] m_link_line
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam LINE_W = `KMR_LINE_W;

  // beats of the cycle
  reg beat_valid_reg;
  reg [INDEX_W-1:0] beat_entry_reg;
  reg [`KMR_CLUSTER_W-1:0] beat_cluster_reg;
  reg grant_valid_reg;
  reg [INDEX_W-1:0] grant_entry_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg   <= 1'b0;
      grant_valid_reg  <= 1'b0;
      beat_entry_reg   <= {INDEX_W{1'b0}};
      beat_cluster_reg <= {`KMR_CLUSTER_W{1'b0}};
      grant_entry_reg  <= {INDEX_W{1'b0}};
    end else begin
      beat_valid_reg   <= s_beat_valid & s_beat_poison;
      grant_valid_reg  <= s_grant_valid & s_grant_poison & ~s_grant_err;
      beat_entry_reg   <= s_beat_entry;
      beat_cluster_reg <= s_beat_cluster;
      grant_entry_reg  <= s_grant_entry;
    end
  end

  // An entry keeps its line while its data arrives. A grant of a line of this socket carries the
  // poison of its own memory, which the memory adapter logs, so it is not reported here.
  wire [LINE_W-1:0] beat_line;
  wire [LINE_W-1:0] grant_line;
  wire [`KMR_SOCKET_W-1:0] grant_home;
  wire grant_remote;

  assign beat_line = s_entry_line[beat_entry_reg*LINE_W+:LINE_W];
  assign grant_line = s_entry_line[grant_entry_reg*LINE_W+:LINE_W];
  assign grant_home = grant_line[`KMR_LINE_HOME];
  assign grant_remote = grant_home != socket_id;

  reg cluster_valid_reg;
  reg [`KMR_CLUSTER_W-1:0] cluster_reg;
  reg [LINE_W-1:0] cluster_line_reg;
  reg link_valid_reg;
  reg [`KMR_LINK_W-1:0] link_reg;
  reg [LINE_W-1:0] link_line_reg;

  always @(posedge clk) begin
    if (rst) begin
      cluster_valid_reg <= 1'b0;
      link_valid_reg <= 1'b0;
    end else begin
      cluster_valid_reg <= beat_valid_reg;
      link_valid_reg <= grant_valid_reg & grant_remote;
    end
    cluster_reg <= beat_cluster_reg;
    cluster_line_reg <= beat_line;
    link_reg <= grant_home - socket_id - 1'b1;
    link_line_reg <= grant_line;
  end

  assign m_cluster_valid = cluster_valid_reg;
  assign m_cluster = cluster_reg;
  assign m_cluster_line = cluster_line_reg;
  assign m_link_valid = link_valid_reg;
  assign m_link = link_reg;
  assign m_link_line = link_line_reg;

endmodule
