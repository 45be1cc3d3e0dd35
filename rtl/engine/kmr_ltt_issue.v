`include "kmr_defs.vh"

module kmr_ltt_issue #(
    parameter ENTRIES  = `KMR_LTT_ENTRIES,
    parameter COMMON_W = 1
) (
    input clk,
    input rst,

    // entries
    input [ENTRIES-1:0] s_valid,
    input [ENTRIES-1:0] s_retry,
    input [ENTRIES-1:0] s_in_cam,
    input [ENTRIES*COMMON_W-1:0] s_common,

    // free entries of each kind
    output m_free_request_valid,
    output [$clog2(ENTRIES)-1:0] m_free_request_index,
    output m_free_snoop_valid,
    output [$clog2(ENTRIES)-1:0] m_free_snoop_index,
    output m_free_evict_valid,
    output [$clog2(ENTRIES)-1:0] m_free_evict_index,

    // repeated lookups
    output m_retry_valid,
    output [$clog2(ENTRIES)-1:0] m_retry_index,
    output [`KMR_LINE_W-1:0] m_retry_line,
    output [`KMR_CLUSTER_W-1:0] m_retry_cluster,
    output m_retry_insert,
    input s_retry_taken
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam SNOOPS = `KMR_LTT_SNP_ENTRIES;
  localparam EVICTS = `KMR_LTT_EVICT_ENTRIES;
  localparam FIRST_EVICT = REQUESTS + SNOOPS;
  localparam LINE_W = `KMR_LINE_W;
  localparam C_CLUSTER = LINE_W;
  localparam C_CORE = C_CLUSTER + `KMR_CLUSTER_W;

  localparam [INDEX_W-1:0] FIRST_SNOOP = REQUESTS;

  // lowest free entry of each kind
  wire [ENTRIES-1:0] free_vector;
  reg [INDEX_W-1:0] free_request;
  reg [INDEX_W-1:0] free_snoop;
  reg [INDEX_W-1:0] free_evict;
  integer scan;

  assign free_vector = ~s_valid;

  always @* begin
    free_request = {INDEX_W{1'b0}};
    free_snoop   = FIRST_SNOOP;
    free_evict   = FIRST_EVICT;
    for (scan = REQUESTS - 1; scan >= 0; scan = scan - 1) begin
      if (free_vector[scan]) begin
        free_request = scan[INDEX_W-1:0];
      end
    end
    for (scan = REQUESTS + SNOOPS - 1; scan >= REQUESTS; scan = scan - 1) begin
      if (free_vector[scan]) begin
        free_snoop = scan[INDEX_W-1:0];
      end
    end
    for (scan = ENTRIES - 1; scan >= FIRST_EVICT; scan = scan - 1) begin
      if (free_vector[scan]) begin
        free_evict = scan[INDEX_W-1:0];
      end
    end
  end

  assign m_free_evict_valid   = |free_vector[FIRST_EVICT+:EVICTS];
  assign m_free_evict_index   = free_evict;
  assign m_free_request_valid = |free_vector[REQUESTS-1:0];
  assign m_free_request_index = free_request;
  assign m_free_snoop_valid   = |free_vector[REQUESTS+:SNOOPS];
  assign m_free_snoop_index   = free_snoop;

  // repeated lookups
  wire retry_any;
  wire [ENTRIES-1:0] retry_grant;
  wire [INDEX_W-1:0] retry_index;
  wire [COMMON_W-1:0] retry_common;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_retry_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_retry),
      .s_accept(s_retry_taken),
      .m_valid(retry_any),
      .m_grant(retry_grant),
      .m_index(retry_index)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W)
  ) u_retry_select (
      .s_one_hot(retry_grant),
      .s_vector (s_common),
      .m_value  (retry_common)
  );

  assign m_retry_valid = retry_any;
  assign m_retry_index = retry_index;
  assign m_retry_line = retry_common[0+:LINE_W];
  assign m_retry_cluster = retry_common[C_CLUSTER+:`KMR_CLUSTER_W];
  assign m_retry_insert = |(retry_grant & ~s_in_cam);

  wire unused_common;
  assign unused_common = ^retry_common[COMMON_W-1:C_CORE];

endmodule
