`include "kmr_defs.vh"

module kmr_engine_ingress (
    input clk,
    input rst,
    input s_init_done,

    input [`KMR_CLUSTERS-1:0] s_cl_req_valid,
    output [`KMR_CLUSTERS-1:0] s_cl_req_ready,
    input [`KMR_CLUSTERS*`KMR_CREQ_W-1:0] s_cl_req_msg,
    input s_ln_snp_valid,
    output s_ln_snp_ready,
    input [`KMR_LOP_W-1:0] s_ln_snp_op,
    input [`KMR_LINE_W-1:0] s_ln_snp_line,

    // free entries and repeated lookups of the transaction table
    input s_free_request_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_free_request_index,
    input s_free_snoop_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_free_snoop_index,
    input s_retry_valid,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_retry_index,
    input [`KMR_LINE_W-1:0] s_retry_line,
    input [`KMR_CLUSTER_W-1:0] s_retry_cluster,
    input s_retry_insert,
    output m_retry_taken,
    output m_new_taken,
    output [`KMR_CLUSTER_W-1:0] m_new_cluster,
    output [`KMR_CREQ_W-1:0] m_new_msg,
    output m_snoop_taken,
    output m_snoop_bad,

    // lookups, held while a snoop filter write of their set waits
    input s_snoop_set_busy,
    input s_request_set_busy,
    output m_snp_lookup_valid,
    input s_snp_lookup_ready,
    output m_req_lookup_valid,
    input s_req_lookup_ready,
    output [`KMR_LINE_W-1:0] m_req_lookup_line,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_req_lookup_index,
    output m_req_lookup_insert,

    output [`KMR_CLUSTERS-1:0] m_perf_lookup,

    // writeback buffer search of each snoop
    output m_wbq_valid,
    output [$clog2(`KMR_LTT_ENTRIES)-1:0] m_wbq_entry,
    output [`KMR_LINE_W-1:0] m_wbq_line
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam ENTRIES = `KMR_LTT_ENTRIES;
  localparam INDEX_W = $clog2(ENTRIES);
  localparam REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam LINE_W = `KMR_LINE_W;

  wire retry_taken;
  wire [CLUSTERS-1:0] offer_valid;
  wire [CLUSTERS-1:0] offer_taken;
  wire [CLUSTERS*`KMR_CREQ_W-1:0] offer_msg;
  wire [CLUSTERS-1:0] skid_ready;
  wire new_any;
  wire [CLUSTERS-1:0] new_grant;
  wire [`KMR_CLUSTER_W-1:0] new_cluster;
  wire [`KMR_CREQ_W-1:0] new_msg;
  wire new_taken;
  wire snoop_op_ok;
  wire snoop_taken;

  // A request that is not taken in its cycle waits in the skid of its port, so the ready toward the
  // port is a register and carries no path from the lookup's issue decision or the event writes.
  genvar port;
  generate
    for (port = 0; port < CLUSTERS; port = port + 1) begin : g_skid
      kmr_skid #(
          .WIDTH(`KMR_CREQ_W)
      ) u_skid (
          .clk(clk),
          .rst(rst),
          .s_valid(s_cl_req_valid[port] & s_init_done),
          .s_ready(skid_ready[port]),
          .s_data(s_cl_req_msg[port*`KMR_CREQ_W+:`KMR_CREQ_W]),
          .m_valid(offer_valid[port]),
          .m_ready(offer_taken[port]),
          .m_data(offer_msg[port*`KMR_CREQ_W+:`KMR_CREQ_W])
      );
    end
  endgenerate

  assign s_cl_req_ready = skid_ready & {CLUSTERS{s_init_done}};

  // requests
  kmr_rr_arb #(
      .N(CLUSTERS)
  ) u_req_arb (
      .clk(clk),
      .rst(rst),
      .s_request(offer_valid & {CLUSTERS{~s_retry_valid & s_free_request_valid}}),
      .s_accept(new_taken),
      .m_valid(new_any),
      .m_grant(new_grant),
      .m_index(new_cluster)
  );

  assign new_msg = offer_msg[new_cluster*`KMR_CREQ_W+:`KMR_CREQ_W];
  assign m_req_lookup_valid = (s_retry_valid | new_any) & ~s_request_set_busy;
  assign m_req_lookup_line = s_retry_valid ? s_retry_line : new_msg[`KMR_CREQ_LINE];
  assign m_req_lookup_index = s_retry_valid ? s_retry_index : s_free_request_index;
  assign m_req_lookup_insert = ~s_retry_valid | s_retry_insert;
  assign retry_taken = s_retry_valid & s_req_lookup_ready & ~s_request_set_busy;
  assign new_taken = ~s_retry_valid & new_any & s_req_lookup_ready & ~s_request_set_busy;
  assign offer_taken = new_grant & {CLUSTERS{new_taken}};

  assign m_retry_taken = retry_taken;
  assign m_new_taken = new_taken;
  assign m_new_cluster = new_cluster;
  assign m_new_msg = new_msg;

  // snoops
  assign snoop_op_ok = (s_ln_snp_op == `KMR_LOP_SNP_SHARED)
      | (s_ln_snp_op == `KMR_LOP_SNP_UNIQUE)
      | (s_ln_snp_op == `KMR_LOP_SNP_INV);
  assign m_snp_lookup_valid = s_ln_snp_valid & s_free_snoop_valid & snoop_op_ok & ~s_snoop_set_busy;
  assign s_ln_snp_ready = s_init_done
      & (snoop_op_ok ? s_snp_lookup_ready & s_free_snoop_valid & ~s_snoop_set_busy : 1'b1);
  assign snoop_taken = m_snp_lookup_valid & s_snp_lookup_ready;
  assign m_snoop_taken = snoop_taken;
  assign m_snoop_bad = s_ln_snp_valid & s_ln_snp_ready & ~snoop_op_ok;

  // lookups per port
  reg  [CLUSTERS-1:0] perf_lookup_reg;
  wire [CLUSTERS-1:0] retry_ports;

  generate
    for (port = 0; port < CLUSTERS; port = port + 1) begin : g_retry_port
      assign retry_ports[port] = s_retry_cluster == port;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      perf_lookup_reg <= {CLUSTERS{1'b0}};
    end else begin
      perf_lookup_reg <= offer_taken
          | retry_ports & {CLUSTERS{retry_taken & (s_retry_index < REQUESTS)}};
    end
  end

  assign m_perf_lookup = perf_lookup_reg;

  // writeback buffer search for snoops
  reg wbq_pending_reg;
  reg [INDEX_W-1:0] wbq_entry_reg;
  reg [LINE_W-1:0] wbq_line_reg;
  wire snoop_retry;

  assign snoop_retry = retry_taken & (s_retry_index >= REQUESTS);

  always @(posedge clk) begin
    if (rst) begin
      wbq_pending_reg <= 1'b0;
    end else begin
      wbq_pending_reg <= snoop_taken | snoop_retry;
    end
    if (snoop_taken) begin
      wbq_entry_reg <= s_free_snoop_index;
      wbq_line_reg  <= s_ln_snp_line;
    end else if (snoop_retry) begin
      wbq_entry_reg <= s_retry_index;
      wbq_line_reg  <= s_retry_line;
    end
  end

  // the writeback buffer answers in the next cycle, so its answer is matched to the entry then
  reg wbq_answer_reg;
  reg [INDEX_W-1:0] wbq_answer_entry_reg;

  always @(posedge clk) begin
    if (rst) begin
      wbq_answer_reg <= 1'b0;
    end else begin
      wbq_answer_reg <= wbq_pending_reg;
    end
    wbq_answer_entry_reg <= wbq_entry_reg;
  end

  assign m_wbq_valid = wbq_answer_reg;
  assign m_wbq_entry = wbq_answer_entry_reg;
  assign m_wbq_line  = wbq_line_reg;

endmodule
