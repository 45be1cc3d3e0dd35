module kmr_sf_update_queue_chk #(
    parameter int WAYS   = 20,
    parameter int DATA_W = 37,
    parameter int SETS   = 2048,
    parameter int BANKS  = 8,
    parameter int DEPTH  = 16
) (
    input logic clk,
    input logic rst,

    input logic s_build_valid,
    input logic [$clog2(WAYS)-1:0] s_build_way,
    input logic [DATA_W-1:0] s_build_mask,
    input logic s_direct_valid,
    input logic [$clog2(WAYS)-1:0] s_direct_way,
    input logic [DATA_W-1:0] s_direct_mask,
    input logic [$clog2(DEPTH+1)-1:0] m_free_count,
    input logic s_lookup_valid,
    input logic [$clog2(BANKS)-1:0] s_lookup_bank,
    input logic read_go,
    input logic [$clog2(SETS)-1:0] m_read_set,
    input logic m_write_valid,
    input logic s_write_ready,
    input logic [WAYS*DATA_W-1:0] m_write_data,
    input logic [WAYS*DATA_W-1:0] s_read_data,

    input logic [DEPTH-1:0] slot_valid_reg,
    input logic [DEPTH-1:0] slot_wait_reg,
    input logic [DEPTH-1:0] slot_tail_reg,
    input logic [DEPTH-1:0] slot_flight_reg,
    input logic [$clog2(SETS)-1:0] slot_set_reg[DEPTH],
    input logic [DEPTH-1:0] build_alloc,
    input logic [DEPTH-1:0] direct_alloc,
    input logic merge_valid_reg,
    input logic [$clog2(DEPTH)-1:0] merge_slot_reg,
    input logic count_write,
    input logic [WAYS-1:0] lost,
    input logic [WAYS-1:0] bcast
);

  localparam int BANK_W = $clog2(BANKS);

  // pushes
  a_way_range :
  assert property (@(posedge clk) disable iff (rst)
      (!s_build_valid || int'(s_build_way) < WAYS) && (!s_direct_valid || int'(s_direct_way) < WAYS));
  a_state_mask_build :
  assert property (@(posedge clk) disable iff (rst)
      s_build_valid |-> s_build_mask[DATA_W-1] == s_build_mask[DATA_W-2]);
  a_state_mask_direct :
  assert property (@(posedge clk) disable iff (rst)
      s_direct_valid |-> s_direct_mask[DATA_W-1] == s_direct_mask[DATA_W-2]);
  a_tag_whole_build :
  assert property (@(posedge clk) disable iff (rst)
      s_build_valid |-> s_build_mask[DATA_W-11:0] == 0 || &s_build_mask[DATA_W-11:0]);
  a_tag_whole_direct :
  assert property (@(posedge clk) disable iff (rst)
      s_direct_valid |-> s_direct_mask[DATA_W-11:0] == 0 || &s_direct_mask[DATA_W-11:0]);
  a_build_slot :
  assert property (@(posedge clk) disable iff (rst) s_build_valid |-> $onehot(build_alloc));
  a_direct_slot :
  assert property (@(posedge clk) disable iff (rst) s_direct_valid |-> $onehot(direct_alloc));
  a_allocs_differ :
  assert property (@(posedge clk) disable iff (rst) (build_alloc & direct_alloc) == 0);
  a_free_count :
  assert property (@(posedge clk) disable iff (rst) int'(m_free_count) == DEPTH - $countones(
      slot_valid_reg
  ));

  // per set, one slot may go and one slot is the tail, so writes of a set leave in order
  logic two_ready;
  logic two_tails;

  always_comb begin
    two_ready = 0;
    two_tails = 0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      for (int other = slot + 1; other < DEPTH; other++) begin
        if (slot_valid_reg[slot] && slot_valid_reg[other] && slot_set_reg[slot] == slot_set_reg[other])
        begin
          if (!slot_wait_reg[slot] && !slot_wait_reg[other]) two_ready = 1;
          if (slot_tail_reg[slot] && slot_tail_reg[other]) two_tails = 1;
        end
      end
    end
  end

  a_one_ready_per_set :
  assert property (@(posedge clk) disable iff (rst) !two_ready);
  a_one_tail_per_set :
  assert property (@(posedge clk) disable iff (rst) !two_tails);
  a_flight_valid :
  assert property (@(posedge clk) disable iff (rst) (slot_flight_reg & ~slot_valid_reg) == 0);
  a_flight_not_waiting :
  assert property (@(posedge clk) disable iff (rst) (slot_flight_reg & slot_wait_reg) == 0);
  a_merge_slot :
  assert property (@(posedge clk) disable iff (rst)
      merge_valid_reg |-> slot_valid_reg[merge_slot_reg] && slot_flight_reg[merge_slot_reg]);

  // the bank rule and the array latency
  a_read_other_bank :
  assert property (@(posedge clk) disable iff (rst) read_go && s_lookup_valid |->
      m_read_set[BANK_W-1:0] != s_lookup_bank);
  a_read_latency :
  assert property (@(posedge clk) disable iff (rst) read_go |-> ##3 merge_valid_reg);
  a_write_after_merge :
  assert property (@(posedge clk) disable iff (rst) merge_valid_reg |=> m_write_valid);
  a_write_from_merge :
  assert property (@(posedge clk) disable iff (rst) m_write_valid |-> $past(merge_valid_reg));

  // a written set has at most one broadcast way
  logic [WAYS-1:0] written_bcast;

  always_comb begin
    for (int way = 0; way < WAYS; way++)
      written_bcast[way] = m_write_data[way*DATA_W+DATA_W-2+:2] == 2'd3;
  end

  a_one_broadcast_way :
  assert property (@(posedge clk) disable iff (rst) m_write_valid |-> $onehot0(written_bcast));

  // a lost way within two bits of a broadcast way in a set without a readable one saturates the
  // count of the new broadcast way
  logic count_maybe_lost;
  logic written_saturated;

  always_comb begin
    count_maybe_lost  = 0;
    written_saturated = 0;
    for (int way = 0; way < WAYS; way++) begin
      if (lost[way] && $countones(
              {~s_read_data[way*DATA_W+DATA_W-2+:2], s_read_data[way*DATA_W+8+:DATA_W-10]}
          ) <= 2)
        count_maybe_lost = 1;
      if (written_bcast[way] && m_write_data[way*DATA_W+:8] == 8'd255) written_saturated = 1;
    end
  end

  a_lost_count_saturates :
  assert property (@(posedge clk) disable iff (rst)
      merge_valid_reg && bcast == 0 && count_maybe_lost |=> written_saturated);

  c_wait :
  cover property (@(posedge clk) disable iff (rst) slot_wait_reg != 0);
  c_two_pushes :
  cover property (@(posedge clk) disable iff (rst) s_build_valid && s_direct_valid);
  c_replay :
  cover property (@(posedge clk) disable iff (rst) m_write_valid && !s_write_ready);
  c_count_write :
  cover property (@(posedge clk) disable iff (rst) merge_valid_reg && count_write && bcast != 0);
  c_two_lost :
  cover property (@(posedge clk) disable iff (rst) merge_valid_reg && $countones(lost) > 1);
  c_lost_count :
  cover property (@(posedge clk) disable iff (rst) merge_valid_reg && bcast == 0 && count_maybe_lost);
  c_lost_beside_broadcast :
  cover property (@(posedge clk) disable iff (rst) merge_valid_reg && lost != 0 && bcast != 0);
  c_full :
  cover property (@(posedge clk) disable iff (rst) m_free_count < 4);

endmodule

bind kmr_sf_update_queue kmr_sf_update_queue_chk #(
    .WAYS  (WAYS),
    .DATA_W(DATA_W),
    .SETS  (SETS),
    .BANKS (BANKS),
    .DEPTH (DEPTH)
) u_kmr_sf_update_queue_chk (
    .clk(clk),
    .rst(rst),
    .s_build_valid(s_build_valid),
    .s_build_way(s_build_way),
    .s_build_mask(s_build_mask),
    .s_direct_valid(s_direct_valid),
    .s_direct_way(s_direct_way),
    .s_direct_mask(s_direct_mask),
    .m_free_count(m_free_count),
    .s_lookup_valid(s_lookup_valid),
    .s_lookup_bank(s_lookup_bank),
    .read_go(read_go),
    .m_read_set(m_read_set),
    .m_write_valid(m_write_valid),
    .s_write_ready(s_write_ready),
    .m_write_data(m_write_data),
    .s_read_data(s_read_data),
    .slot_valid_reg(slot_valid_reg),
    .slot_wait_reg(slot_wait_reg),
    .slot_tail_reg(slot_tail_reg),
    .slot_flight_reg(slot_flight_reg),
    .slot_set_reg(slot_set_reg),
    .build_alloc(build_alloc),
    .direct_alloc(direct_alloc),
    .merge_valid_reg(merge_valid_reg),
    .merge_slot_reg(merge_slot_reg),
    .count_write(count_write),
    .lost(lost),
    .bcast(bcast)
);
