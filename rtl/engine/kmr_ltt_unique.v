`include "kmr_defs.vh"

module kmr_ltt_unique (
    input clk,
    input rst,

    // requests for a unique copy, and requests that end
    input [`KMR_LTT_REQ_ENTRIES-1:0] s_read_unique,
    input [`KMR_LTT_REQ_ENTRIES-1:0] s_ended,

    // a request chained behind a lead request, and a chained request that ends
    input s_chain_valid,
    input [$clog2(`KMR_LTT_REQ_ENTRIES)-1:0] s_chain_lead,
    input s_leave_valid,
    input [$clog2(`KMR_LTT_REQ_ENTRIES)-1:0] s_leave_lead,

    // escalation taken by the remote side
    input s_esc_taken,
    input [$clog2(`KMR_LTT_REQ_ENTRIES)-1:0] s_esc_index,

    // op of every request, and its changes for escalations that the remote side holds
    output [`KMR_LTT_REQ_ENTRIES-1:0] m_unique,
    output m_upgrade_valid,
    output [`KMR_ENTRY_W-1:0] m_upgrade_index,
    output m_upgrade_unique
);

  localparam REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam REQUEST_W = $clog2(REQUESTS);
  localparam COUNT_W = $clog2(REQUESTS + 1);

  // requests queued behind each request
  reg [REQUESTS*COUNT_W-1:0] queued_reg;
  reg [REQUESTS*COUNT_W-1:0] queued_next;
  wire [REQUESTS-1:0] queued_any;
  wire [REQUESTS-1:0] unique_now;

  always @* begin : b_queued
    integer entry;

    for (entry = 0; entry < REQUESTS; entry = entry + 1) begin
      queued_next[entry*COUNT_W+:COUNT_W] = queued_reg[entry*COUNT_W+:COUNT_W]
          + {{(COUNT_W - 1) {1'b0}}, s_chain_valid & (s_chain_lead == entry[REQUEST_W-1:0])}
          - {{(COUNT_W - 1) {1'b0}}, s_leave_valid & (s_leave_lead == entry[REQUEST_W-1:0])};
      if (s_ended[entry]) begin
        queued_next[entry*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      queued_reg <= {REQUESTS * COUNT_W{1'b0}};
    end else begin
      queued_reg <= queued_next;
    end
  end

  genvar request;
  generate
    for (request = 0; request < REQUESTS; request = request + 1) begin : g_unique
      assign queued_any[request] = |queued_reg[request*COUNT_W+:COUNT_W];
    end
  endgenerate

  assign unique_now = s_read_unique | queued_any;
  assign m_unique   = unique_now;

  // The op that the remote side holds for each escalation it has taken. A request chained behind
  // a lead is told at once, so that the remote side has it from the second cycle after the
  // decision, and other changes follow one at a time.
  reg [REQUESTS-1:0] remote_reg;
  reg [REQUESTS-1:0] told_reg;
  reg [REQUESTS-1:0] told_next;
  wire [REQUESTS-1:0] chain_hot;
  wire [REQUESTS-1:0] taken_hot;
  wire [REQUESTS-1:0] change;
  wire change_any;
  wire [REQUESTS-1:0] change_grant;
  wire [REQUEST_W-1:0] change_index;
  wire change_sent;

  generate
    for (request = 0; request < REQUESTS; request = request + 1) begin : g_hot
      assign chain_hot[request] = s_chain_valid & (s_chain_lead == request);
      assign taken_hot[request] = s_esc_taken & (s_esc_index == request);
    end
  endgenerate

  assign change = remote_reg & (unique_now ^ told_reg);
  assign change_sent = change_any & ~s_chain_valid;

  kmr_rr_arb #(
      .N(REQUESTS)
  ) u_change_arb (
      .clk(clk),
      .rst(rst),
      .s_request(change),
      .s_accept(change_sent),
      .m_valid(change_any),
      .m_grant(change_grant),
      .m_index(change_index)
  );

  always @* begin
    told_next = told_reg;
    told_next = (told_next & ~taken_hot) | (unique_now & taken_hot);
    if (change_sent) begin
      told_next = (told_next & ~change_grant) | (unique_now & change_grant);
    end
    told_next = told_next | chain_hot;
  end

  reg upgrade_valid_reg;
  reg [REQUEST_W-1:0] upgrade_index_reg;
  reg upgrade_unique_reg;

  always @(posedge clk) begin
    if (rst) begin
      remote_reg <= {REQUESTS{1'b0}};
      told_reg <= {REQUESTS{1'b0}};
      upgrade_valid_reg <= 1'b0;
    end else begin
      remote_reg <= (remote_reg | taken_hot) & ~s_ended;
      told_reg <= told_next;
      upgrade_valid_reg <= s_chain_valid | change_any;
    end
    upgrade_index_reg  <= s_chain_valid ? s_chain_lead : change_index;
    upgrade_unique_reg <= s_chain_valid | |(unique_now & change_grant);
  end

  assign m_upgrade_valid  = upgrade_valid_reg;
  assign m_upgrade_index  = {{(`KMR_ENTRY_W - REQUEST_W) {1'b0}}, upgrade_index_reg};
  assign m_upgrade_unique = upgrade_unique_reg;

endmodule
