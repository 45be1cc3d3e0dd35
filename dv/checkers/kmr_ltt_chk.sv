`include "kmr_defs.vh"

module kmr_ltt_chk #(
    parameter int ENTRIES = `KMR_LTT_ENTRIES
) (
    input logic clk,
    input logic rst,
    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES*3-1:0] phase,
    input logic [ENTRIES*`KMR_CLUSTERS-1:0] hold,
    input logic [ENTRIES*`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] way,
    input logic [ENTRIES*`KMR_SF_SET_W-1:0] set,
    input logic [ENTRIES*`KMR_CLUSTERS*`KMR_CORES-1:0] snoop,
    input logic [ENTRIES*`KMR_LINE_W-1:0] line,
    input logic [ENTRIES-1:0] end_ready,
    input logic m_remove_valid,
    input logic [$clog2(ENTRIES)-1:0] m_remove_index,
    input logic [`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain,
    input logic decide,
    input logic [2:0] d_phase,
    input logic [$clog2(ENTRIES)-1:0] s_rec_index,
    input logic [`KMR_CLUSTER_W+`KMR_CORE_W-1:0] rec_requester,
    input logic rec_lookup,
    input logic m_fill_read_valid,
    input logic m_fill_read_beat,
    input logic [`KMR_CLUSTER_W-1:0] m_fill_read_cluster,
    input logic [`KMR_CDATD_W-1:0] m_fill_read_header,
    input logic leave_valid,
    input logic [$clog2(`KMR_LTT_REQ_ENTRIES)-1:0] leave_lead,
    input logic [`KMR_LTT_REQ_ENTRIES-1:0] queued_any
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  localparam int REQUESTS = `KMR_LTT_REQ_ENTRIES;
  localparam int SNOOPS = `KMR_LTT_SNP_ENTRIES;
  localparam int CLUSTERS = `KMR_CLUSTERS;
  localparam int HOLDERS = `KMR_CLUSTERS * `KMR_CORES;
  localparam int SET_W = `KMR_SF_SET_W;
  localparam int WAY_W = `KMR_SF_WAY_W;
  localparam int LINE_W = `KMR_LINE_W;

  // no two active requests or evictions use one snoop filter way
  function automatic bit way_shared();
    for (int first = 0; first < ENTRIES; first++) begin
      if (first >= REQUESTS && first < REQUESTS + SNOOPS) continue;
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (second >= REQUESTS && second < REQUESTS + SNOOPS) continue;
        if (!valid[first] || !valid[second]) continue;
        if (set[first*SET_W+:SET_W] != set[second*SET_W+:SET_W]) continue;
        for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
          if (hold[first*CLUSTERS+cluster] && hold[second*CLUSTERS+cluster]
              && way[(first*CLUSTERS+cluster)*WAY_W+:WAY_W]
              == way[(second*CLUSTERS+cluster)*WAY_W+:WAY_W])
            return 1;
        end
      end
    end
    return 0;
  endfunction

  // every active operation of a line other than home snoops is one at a time, except requests
  // that wait in the chain and hold no way
  function automatic bit two_snooping();
    for (int first = 0; first < ENTRIES; first++) begin
      if (!valid[first] || snoop[first*HOLDERS+:HOLDERS] == 0) continue;
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (valid[second] && snoop[second*HOLDERS+:HOLDERS] != 0
            && line[first*LINE_W+:LINE_W] == line[second*LINE_W+:LINE_W])
          return 1;
      end
    end
    return 0;
  endfunction

  // every request in the wait snoop phase has a home snoop of its line in the table
  function automatic bit snoop_missing();
    for (int request = 0; request < REQUESTS; request++) begin
      bit found;
      if (!valid[request] || phase[request*3+:3] != 3'd4) continue;
      found = 0;
      for (int snoop_entry = REQUESTS; snoop_entry < REQUESTS + SNOOPS; snoop_entry++) begin
        if (valid[snoop_entry]
            && line[snoop_entry*LINE_W+:LINE_W] == line[request*LINE_W+:LINE_W])
          found = 1;
      end
      if (!found) return 1;
    end
    return 0;
  endfunction

  logic shared_way;
  logic snooping_twice;
  logic waiting_alone;

  always_comb shared_way = way_shared();
  always_comb snooping_twice = two_snooping();
  always_comb waiting_alone = snoop_missing();

  a_one_operation_per_way :
  assert property (!shared_way);
  a_one_snoop_round_per_line :
  assert property (!snooping_twice);
  a_wait_snoop_has_snoop :
  assert property (!waiting_alone);
  a_remove_only_ended :
  assert property (m_remove_valid |-> valid[m_remove_index] && end_ready[m_remove_index]);

  // a request that ends leaves only a queue that counts it
  a_leave_counted :
  assert property (leave_valid |-> queued_any[leave_lead]);

  // a contained core's request completes from its first decision, behind nothing
  a_contained_request_at_once :
  assert property (decide && rec_lookup && s_rec_index < REQUESTS && s_contain[rec_requester]
      |-> d_phase == 3'd7);

  // a fill that starts after its requester was contained is an error fill
  a_contained_fill_fails :
  assert property (m_fill_read_valid && !m_fill_read_beat
      && s_contain[{m_fill_read_cluster, m_fill_read_header[`KMR_CDATD_CORE]}]
      |-> m_fill_read_header[`KMR_CDATD_ERR]);

endmodule

bind kmr_ltt kmr_ltt_chk u_kmr_ltt_chk (
    .*,
    .rec_requester({
        u_decision.rec_fields[2+:`KMR_CLUSTER_W], u_decision.rec_fields[2+`KMR_CLUSTER_W+:`KMR_CORE_W]
    }),
    .rec_lookup(u_decision.u_decide.lookup_record),
    .leave_valid(u_unique.s_leave_valid),
    .leave_lead(u_unique.s_leave_lead),
    .queued_any(u_unique.queued_any)
);
