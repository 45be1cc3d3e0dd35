module kmr_ltt_chk #(
    parameter int ENTRIES = 96
) (
    input logic clk,
    input logic rst,
    input logic [ENTRIES-1:0] valid,
    input logic [ENTRIES*4-1:0] hold,
    input logic [ENTRIES*20-1:0] way,
    input logic [ENTRIES*11-1:0] set,
    input logic [ENTRIES*32-1:0] snoop,
    input logic [ENTRIES*40-1:0] line,
    input logic [ENTRIES-1:0] end_ready,
    input logic m_remove_valid,
    input logic [6:0] m_remove_index
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  localparam int REQUESTS = 64;
  localparam int SNOOPS = 16;

  // no two active requests or evictions use one snoop filter way
  function automatic bit way_shared();
    for (int first = 0; first < ENTRIES; first++) begin
      if (first >= REQUESTS && first < REQUESTS + SNOOPS) continue;
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (second >= REQUESTS && second < REQUESTS + SNOOPS) continue;
        if (!valid[first] || !valid[second]) continue;
        if (set[first*11+:11] != set[second*11+:11]) continue;
        for (int cluster = 0; cluster < 4; cluster++) begin
          if (hold[first*4+cluster] && hold[second*4+cluster]
              && way[(first*4+cluster)*5+:5] == way[(second*4+cluster)*5+:5])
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
      if (!valid[first] || snoop[first*32+:32] == 0) continue;
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (valid[second] && snoop[second*32+:32] != 0
            && line[first*40+:40] == line[second*40+:40])
          return 1;
      end
    end
    return 0;
  endfunction

  logic shared_way;
  logic snooping_twice;

  always_comb shared_way = way_shared();
  always_comb snooping_twice = two_snooping();

  a_one_operation_per_way :
  assert property (!shared_way);
  a_one_snoop_round_per_line :
  assert property (!snooping_twice);
  a_remove_only_ended :
  assert property (m_remove_valid |-> valid[m_remove_index] && end_ready[m_remove_index]);

endmodule

bind kmr_ltt kmr_ltt_chk u_kmr_ltt_chk (.*);
