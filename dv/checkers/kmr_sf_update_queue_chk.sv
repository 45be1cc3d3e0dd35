module kmr_sf_update_queue_chk #(
    parameter int WAYS   = 20,
    parameter int DATA_W = 37,
    parameter int SETS   = 2048,
    parameter int BANKS  = 8,
    parameter int DEPTH  = 16,
    parameter int IMAGES = 4
) (
    input logic clk,
    input logic rst,

    input logic s_build_valid,
    input logic [$clog2(SETS)-1:0] s_build_set,
    input logic [$clog2(WAYS)-1:0] s_build_way,
    input logic [DATA_W-1:0] s_build_mask,
    input logic s_direct_valid,
    input logic [$clog2(SETS)-1:0] s_direct_set,
    input logic [$clog2(WAYS)-1:0] s_direct_way,
    input logic [DATA_W-1:0] s_direct_mask,
    input logic [$clog2(DEPTH+1)-1:0] m_free_count,
    input logic s_issue_valid,
    input logic [$clog2(SETS)-1:0] s_issue_set,
    input logic s_read_stage_valid,
    input logic [$clog2(SETS)-1:0] s_read_stage_set,
    input logic s_ecc_stage_valid,
    input logic [$clog2(SETS)-1:0] s_ecc_stage_set,
    input logic m_read_valid,
    input logic [$clog2(SETS)-1:0] m_read_set,
    input logic m_write_valid,
    input logic s_write_ready,
    input logic [$clog2(SETS)-1:0] m_write_set,

    input logic [DEPTH-1:0] slot_valid_reg,
    input logic [DEPTH-1:0] slot_batch_reg,
    input logic [DEPTH-1:0] slot_blocked_reg,
    input logic [DEPTH-1:0] slot_forward_reg,
    input logic [$clog2(SETS)-1:0] slot_set_reg[DEPTH],
    input logic [$clog2(WAYS)-1:0] slot_way_reg[DEPTH],
    input logic [WAYS-1:0] slot_way_hot_reg[DEPTH],
    input logic [DEPTH-1:0] frozen,
    input logic build_merges,
    input logic direct_merges,
    input logic [DEPTH-1:0] build_alloc,
    input logic [DEPTH-1:0] direct_alloc,
    input logic pick_valid_reg,
    input logic [$clog2(SETS)-1:0] pick_set_reg,
    input logic first_valid_reg,
    input logic [$clog2(SETS)-1:0] first_set_reg,
    input logic second_valid_reg,
    input logic [$clog2(SETS)-1:0] second_set_reg,
    input logic merge_valid_reg,
    input logic [$clog2(SETS)-1:0] merge_set_reg,
    input logic [IMAGES-1:0] image_valid_reg,
    input logic [IMAGES-1:0] image_forward_reg,
    input logic [$clog2(SETS)-1:0] image_set_reg[IMAGES],
    input logic [IMAGES-1:0] image_alloc
);

  localparam int SET_W = $clog2(SETS);
  localparam int BANK_W = $clog2(BANKS);
  localparam int STAGES = 4;

  // pushes
  a_pushes_differ :
  assert property (@(posedge clk) disable iff (rst) s_build_valid && s_direct_valid |->
      !(s_build_set == s_direct_set && s_build_way == s_direct_way));
  a_way_range :
  assert property (@(posedge clk) disable iff (rst)
      (!s_build_valid || int'(s_build_way) < WAYS) && (!s_direct_valid || int'(s_direct_way) < WAYS));
  a_state_mask_build :
  assert property (@(posedge clk) disable iff (rst)
      s_build_valid |-> s_build_mask[DATA_W-1] == s_build_mask[DATA_W-2]);
  a_state_mask_direct :
  assert property (@(posedge clk) disable iff (rst)
      s_direct_valid |-> s_direct_mask[DATA_W-1] == s_direct_mask[DATA_W-2]);
  a_build_slot :
  assert property (@(posedge clk) disable iff (rst) s_build_valid && !build_merges |-> $onehot(
      build_alloc
  ));
  a_direct_slot :
  assert property (@(posedge clk) disable iff (rst) s_direct_valid && !direct_merges |-> $onehot(
      direct_alloc
  ));
  a_allocs_differ :
  assert property (@(posedge clk) disable iff (rst) (build_alloc & direct_alloc) == 0);
  a_free_count :
  assert property (@(posedge clk) disable iff (rst) int'(m_free_count) == DEPTH - $countones(
      slot_valid_reg
  ));

  // one pending write per set and way outside a frozen batch, so forwarding finds one slot
  logic duplicate;
  logic [WAYS-1:0] forward_ways;
  logic forward_twice;

  always_comb begin
    duplicate = 0;
    forward_twice = 0;
    forward_ways = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      for (int other = slot + 1; other < DEPTH; other++) begin
        if (slot_valid_reg[slot] && slot_valid_reg[other] && !frozen[slot] && !frozen[other]
            && slot_set_reg[slot] == slot_set_reg[other] && slot_way_reg[slot] == slot_way_reg[other])
          duplicate = 1;
      end
      if (slot_forward_reg[slot]) begin
        if ((forward_ways & slot_way_hot_reg[slot]) != 0) forward_twice = 1;
        forward_ways = forward_ways | slot_way_hot_reg[slot];
      end
    end
  end

  a_one_slot_per_way :
  assert property (@(posedge clk) disable iff (rst) !duplicate);
  a_one_forward_per_way :
  assert property (@(posedge clk) disable iff (rst) !forward_twice);
  a_way_hot :
  assert property (@(posedge clk) disable iff (rst)
      slot_valid_reg[0] |-> slot_way_hot_reg[0] == (WAYS'(1) << slot_way_reg[0]));
  a_batch_or_blocked :
  assert property (@(posedge clk) disable iff (rst) (slot_batch_reg & slot_blocked_reg) == 0);

  // at most one read-modify-write per set from its pick until its image is written
  logic [SET_W-1:0] flight_set[STAGES+IMAGES];
  logic [STAGES+IMAGES-1:0] flight_valid;
  logic flight_twice;

  always_comb begin
    flight_valid = {
      image_valid_reg, merge_valid_reg, second_valid_reg, first_valid_reg, pick_valid_reg
    };
    flight_set[0] = pick_set_reg;
    flight_set[1] = first_set_reg;
    flight_set[2] = second_set_reg;
    flight_set[3] = merge_set_reg;
    for (int image = 0; image < IMAGES; image++) flight_set[STAGES+image] = image_set_reg[image];
    flight_twice = 0;
    for (int one = 0; one < STAGES + IMAGES; one++) begin
      for (int two = one + 1; two < STAGES + IMAGES; two++) begin
        if (flight_valid[one] && flight_valid[two] && flight_set[one] == flight_set[two])
          flight_twice = 1;
      end
    end
  end

  a_one_flight_per_set :
  assert property (@(posedge clk) disable iff (rst) !flight_twice);
  a_image_room :
  assert property (@(posedge clk) disable iff (rst) merge_valid_reg |-> $onehot(image_alloc));
  a_one_image_forward :
  assert property (@(posedge clk) disable iff (rst) $onehot0(image_forward_reg));

  // the bank rule and the write window
  a_read_other_bank :
  assert property (@(posedge clk) disable iff (rst) m_read_valid && s_issue_valid |->
      m_read_set[BANK_W-1:0] != s_issue_set[BANK_W-1:0]);
  a_read_latency :
  assert property (@(posedge clk) disable iff (rst) m_read_valid |-> ##3 merge_valid_reg);
  a_write_window :
  assert property (@(posedge clk) disable iff (rst) m_write_valid |->
      !(s_read_stage_valid && s_read_stage_set == m_write_set)
      && !(s_ecc_stage_valid && s_ecc_stage_set == m_write_set));

  c_merge_in_batch :
  cover property (@(posedge clk) disable iff (rst) build_merges && s_build_valid);
  c_two_pushes :
  cover property (@(posedge clk) disable iff (rst) s_build_valid && s_direct_valid);
  c_blocked :
  cover property (@(posedge clk) disable iff (rst) slot_blocked_reg != 0);
  c_write_wait :
  cover property (@(posedge clk) disable iff (rst) image_valid_reg != 0 && !m_write_valid);
  c_full :
  cover property (@(posedge clk) disable iff (rst) m_free_count < 4);

endmodule

bind kmr_sf_update_queue kmr_sf_update_queue_chk #(
    .WAYS  (WAYS),
    .DATA_W(DATA_W),
    .SETS  (SETS),
    .BANKS (BANKS),
    .DEPTH (DEPTH),
    .IMAGES(IMAGES)
) u_kmr_sf_update_queue_chk (
    .clk(clk),
    .rst(rst),
    .s_build_valid(s_build_valid),
    .s_build_set(s_build_set),
    .s_build_way(s_build_way),
    .s_build_mask(s_build_mask),
    .s_direct_valid(s_direct_valid),
    .s_direct_set(s_direct_set),
    .s_direct_way(s_direct_way),
    .s_direct_mask(s_direct_mask),
    .m_free_count(m_free_count),
    .s_issue_valid(s_issue_valid),
    .s_issue_set(s_issue_set),
    .s_read_stage_valid(s_read_stage_valid),
    .s_read_stage_set(s_read_stage_set),
    .s_ecc_stage_valid(s_ecc_stage_valid),
    .s_ecc_stage_set(s_ecc_stage_set),
    .m_read_valid(m_read_valid),
    .m_read_set(m_read_set),
    .m_write_valid(m_write_valid),
    .s_write_ready(s_write_ready),
    .m_write_set(m_write_set),
    .slot_valid_reg(slot_valid_reg),
    .slot_batch_reg(slot_batch_reg),
    .slot_blocked_reg(slot_blocked_reg),
    .slot_forward_reg(slot_forward_reg),
    .slot_set_reg(slot_set_reg),
    .slot_way_reg(slot_way_reg),
    .slot_way_hot_reg(slot_way_hot_reg),
    .frozen(frozen),
    .build_merges(build_merges),
    .direct_merges(direct_merges),
    .build_alloc(build_alloc),
    .direct_alloc(direct_alloc),
    .pick_valid_reg(pick_valid_reg),
    .pick_set_reg(pick_set_reg),
    .first_valid_reg(first_valid_reg),
    .first_set_reg(first_set_reg),
    .second_valid_reg(second_valid_reg),
    .second_set_reg(second_set_reg),
    .merge_valid_reg(merge_valid_reg),
    .merge_set_reg(merge_set_reg),
    .image_valid_reg(image_valid_reg),
    .image_forward_reg(image_forward_reg),
    .image_set_reg(image_set_reg),
    .image_alloc(image_alloc)
);
