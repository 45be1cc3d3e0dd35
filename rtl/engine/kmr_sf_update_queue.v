`include "kmr_defs.vh"

module kmr_sf_update_queue #(
    parameter WAYS   = `KMR_SF_WAYS,
    parameter DATA_W = `KMR_SF_DATA_W,
    parameter SETS   = `KMR_SF_SLICE_SETS,
    parameter BANKS  = `KMR_SF_BANKS,
    parameter DEPTH  = 12,
    parameter STAGES = 6
) (
    input clk,
    input rst,
    input s_init_done,

    input s_build_valid,
    input [$clog2(SETS)-1:0] s_build_set,
    input [$clog2(WAYS)-1:0] s_build_way,
    input [DATA_W-1:0] s_build_mask,
    input [DATA_W-1:0] s_build_value,

    input s_direct_valid,
    input [$clog2(SETS)-1:0] s_direct_set,
    input [$clog2(WAYS)-1:0] s_direct_way,
    input [DATA_W-1:0] s_direct_mask,
    input [DATA_W-1:0] s_direct_value,

    output [$clog2(DEPTH+1)-1:0] m_free_count,

    // room and pending writes for the lookup that holds the issue stage in the next cycle
    input [$clog2(STAGES+1)-1:0] s_inflight_next,
    output m_room,
    input [$clog2(SETS)-1:0] s_probe_set,
    output m_probe_pending,

    input s_lookup_valid,
    input [$clog2(BANKS)-1:0] s_lookup_bank,

    output m_read_valid,
    output [$clog2(SETS)-1:0] m_read_set,
    input [WAYS*DATA_W-1:0] s_read_data,
    input [WAYS-1:0] s_read_corrected,
    input [WAYS-1:0] s_read_uncorrectable,

    output m_write_valid,
    input s_write_ready,
    output [$clog2(SETS)-1:0] m_write_set,
    output [WAYS*DATA_W-1:0] m_write_data,
    output m_write_inject,
    output [$clog2(WAYS)-1:0] m_write_inject_way,

    input s_inject_arm,
    input s_inject_arm_next,
    input [$clog2(DATA_W+7)-1:0] s_inject_bit_next,
    output m_inject_done,

    output m_error_valid,
    output [$clog2(SETS)-1:0] m_error_set,
    output [WAYS-1:0] m_error_corrected,
    output [WAYS-1:0] m_error_uncorrectable
);

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam BANK_W = $clog2(BANKS);
  localparam SLOT_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam LINE_DATA_W = WAYS * DATA_W;
  localparam PRESENCE_LO = DATA_W - 10;
  localparam FIELDS_W = 10;
  localparam STATE_HI = DATA_W - 1;
  localparam STATE_LO = DATA_W - 2;
  localparam [1:0] STATE_INVALID = `KMR_SF_ST_INV;
  localparam [1:0] STATE_SHARED = `KMR_SF_ST_S;
  localparam [1:0] STATE_OWNED = `KMR_SF_ST_O;
  localparam [1:0] STATE_BCAST = `KMR_SF_ST_BCAST;
  localparam [7:0] COUNT_MAX = 8'd255;
  localparam PATTERN_W = DATA_W - 8;
  localparam WAY_LEAVES = 1 << $clog2(WAYS);
  localparam ENTRY_W = DATA_W + 7;
  localparam BIT_W = $clog2(ENTRY_W);
  localparam [BIT_W-1:0] LAST_BIT = ENTRY_W[BIT_W-1:0] - 1'b1;

  function [DEPTH-1:0] lowest_slot;
    input [DEPTH-1:0] vector;
    integer shift;
    reg [DEPTH-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < DEPTH; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_slot = vector & ~below;
    end
  endfunction

  function [WAYS-1:0] lowest_way;
    input [WAYS-1:0] vector;
    integer shift;
    reg [WAYS-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < WAYS; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_way = vector & ~below;
    end
  endfunction

  function [WAY_W-1:0] encode_way;
    input [WAYS-1:0] one_hot;
    integer way;
    begin
      encode_way = {WAY_W{1'b0}};
      for (way = 0; way < WAYS; way = way + 1) begin
        if (one_hot[way]) begin
          encode_way = encode_way | way[WAY_W-1:0];
        end
      end
    end
  endfunction

  function [SLOT_W-1:0] encode_slot;
    input [DEPTH-1:0] one_hot;
    integer slot;
    begin
      encode_slot = {SLOT_W{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (one_hot[slot]) begin
          encode_slot = encode_slot | slot[SLOT_W-1:0];
        end
      end
    end
  endfunction

  function [COUNT_W-1:0] slot_count;
    input [DEPTH-1:0] vector;
    integer slot;
    begin
      slot_count = {COUNT_W{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        slot_count = slot_count + {{(COUNT_W - 1) {1'b0}}, vector[slot]};
      end
    end
  endfunction

  // A mask is kept as one bit for the tag, one per presence bit and one for the state, because
  // the tag is only ever written whole.
  function [FIELDS_W-1:0] fields_of;
    input [DATA_W-1:0] mask;
    begin
      fields_of = {mask[STATE_HI], mask[STATE_LO-1:PRESENCE_LO], mask[0]};
    end
  endfunction

  function [DATA_W-1:0] mask_of;
    input [FIELDS_W-1:0] fields;
    begin
      mask_of = {{2{fields[FIELDS_W-1]}}, fields[FIELDS_W-2:1], {PRESENCE_LO{fields[0]}}};
    end
  endfunction

  // number of set bits, 3 standing for three or more, summed in a tree with a leaf per way
  function [1:0] lost_class;
    input [WAYS-1:0] vector;
    integer node;
    reg [4*WAY_LEAVES-1:0] tree;
    reg [2:0] sum;
    begin
      tree = {4 * WAY_LEAVES{1'b0}};
      for (node = 0; node < WAYS; node = node + 1) begin
        tree[2*(WAY_LEAVES+node)+:2] = {1'b0, vector[node]};
      end
      for (node = WAY_LEAVES - 1; node >= 1; node = node - 1) begin
        sum = {1'b0, tree[4*node+:2]} + {1'b0, tree[4*node+2+:2]};
        tree[2*node+:2] = sum > 3'd3 ? 2'd3 : sum[1:0];
      end
      lost_class = tree[3:2];
    end
  endfunction

  // slots, each kept until its set is written back
  reg [DEPTH-1:0] slot_valid_reg;
  reg [DEPTH-1:0] slot_valid_next;
  reg [DEPTH-1:0] slot_wait_reg;
  reg [DEPTH-1:0] slot_wait_next;
  reg [DEPTH-1:0] slot_tail_reg;
  reg [DEPTH-1:0] slot_tail_next;
  reg [DEPTH-1:0] slot_flight_reg;
  reg [DEPTH-1:0] slot_flight_next;
  reg [SLOT_W-1:0] slot_pred_reg[0:DEPTH-1];
  reg [SLOT_W-1:0] slot_pred_next[0:DEPTH-1];
  reg [SET_W-1:0] slot_set_reg[0:DEPTH-1];
  reg [WAY_W-1:0] slot_way_reg[0:DEPTH-1];
  reg [FIELDS_W-1:0] slot_fields_reg[0:DEPTH-1];
  reg [DATA_W-1:0] slot_value_reg[0:DEPTH-1];
  reg [COUNT_W-1:0] free_count_reg;

  // read-modify-write: picked, read issued, two array cycles, merge, write
  reg pick_valid_reg;
  reg [SLOT_W-1:0] pick_slot_reg;
  reg [SET_W-1:0] pick_set_reg;
  reg first_valid_reg;
  reg [SLOT_W-1:0] first_slot_reg;
  reg second_valid_reg;
  reg [SLOT_W-1:0] second_slot_reg;
  reg merge_valid_reg;
  reg [SLOT_W-1:0] merge_slot_reg;
  reg [SET_W-1:0] merge_set_reg;
  reg [WAY_W-1:0] merge_way_reg;
  reg [FIELDS_W-1:0] merge_fields_reg;
  reg [DATA_W-1:0] merge_value_reg;
  reg apply_valid_reg;
  reg [SLOT_W-1:0] apply_slot_reg;
  reg [SET_W-1:0] apply_set_reg;
  reg [WAY_W-1:0] apply_way_reg;

  // pushes and the write-back, used by the pick
  wire [DEPTH-1:0] free_slots;
  wire [DEPTH-1:0] build_alloc;
  wire [DEPTH-1:0] direct_alloc;
  wire [SLOT_W-1:0] build_slot;
  reg [DEPTH-1:0] build_tail;
  reg [DEPTH-1:0] direct_tail;
  wire same_push_set;
  wire written_back;
  wire [DEPTH-1:0] apply_slot_hot;

  // Pick among slots whose older writes of the same set are done. When none is, a push with no
  // older write of its set is picked in the cycle it arrives, so an idle queue adds no cycle for
  // the registered merge.
  wire [DEPTH-1:0] eligible;
  wire queued_any;
  wire [DEPTH-1:0] queued_grant;
  wire [SLOT_W-1:0] queued_index;
  wire build_fresh;
  wire direct_fresh;
  wire [SLOT_W-1:0] direct_slot;
  wire read_go;
  wire pick_room;
  wire pick_any;
  wire [DEPTH-1:0] pick_grant;
  wire [SLOT_W-1:0] pick_index;
  wire pick_build;
  wire pick_direct;

  assign eligible = slot_valid_reg & ~slot_wait_reg & ~slot_flight_reg;
  assign build_fresh = s_build_valid & ~(|build_tail);
  assign direct_fresh = s_direct_valid & ~same_push_set & ~(|direct_tail);
  assign pick_build = ~queued_any & build_fresh;
  assign pick_direct = ~queued_any & ~build_fresh & direct_fresh;
  assign pick_any = queued_any | build_fresh | direct_fresh;
  assign pick_grant = queued_any ? queued_grant
      : build_alloc & {DEPTH{build_fresh}} | direct_alloc & {DEPTH{pick_direct}};
  assign direct_slot = encode_slot(direct_alloc);
  assign pick_index = queued_any ? queued_index : pick_build ? build_slot : direct_slot;

  // The read is offered from the register, and it goes only in a cycle in which the lookup does not
  // issue to the same bank. The array port is gated the same way outside.
  assign read_go = pick_valid_reg & ~(s_lookup_valid & (pick_set_reg[BANK_W-1:0] == s_lookup_bank));
  assign pick_room = s_init_done & (~pick_valid_reg | read_go);

  kmr_rr_arb #(
      .N(DEPTH)
  ) u_pick (
      .clk(clk),
      .rst(rst),
      .s_request(eligible),
      .s_accept(pick_room),
      .m_valid(queued_any),
      .m_grant(queued_grant),
      .m_index(queued_index)
  );

  assign m_read_valid = pick_valid_reg;
  assign m_read_set   = pick_set_reg;

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg   <= 1'b0;
      first_valid_reg  <= 1'b0;
      second_valid_reg <= 1'b0;
      merge_valid_reg  <= 1'b0;
      apply_valid_reg  <= 1'b0;
    end else begin
      if (pick_room) begin
        pick_valid_reg <= pick_any;
      end
      first_valid_reg  <= read_go;
      second_valid_reg <= first_valid_reg;
      merge_valid_reg  <= second_valid_reg;
      apply_valid_reg  <= merge_valid_reg;
    end
    if (pick_room) begin
      pick_slot_reg <= pick_index;
      pick_set_reg  <= pick_build ? s_build_set : pick_direct ? s_direct_set : slot_set_reg[pick_index];
    end
    first_slot_reg <= pick_slot_reg;
    second_slot_reg <= first_slot_reg;
    merge_slot_reg <= second_slot_reg;
    merge_set_reg <= slot_set_reg[second_slot_reg];
    merge_way_reg <= slot_way_reg[second_slot_reg];
    merge_fields_reg <= slot_fields_reg[second_slot_reg];
    merge_value_reg <= slot_value_reg[second_slot_reg];
    apply_slot_reg <= merge_slot_reg;
    apply_set_reg <= merge_set_reg;
    apply_way_reg <= merge_way_reg;
  end

  // The set read from the array is registered together with what the merge needs from it, and
  // the write is applied in the next cycle. Merged in the cycle of the read data, the path ran from
  // the array's output to its write input.
  wire [WAY_W-1:0] merge_way;
  wire [DATA_W-1:0] merge_mask;
  wire [DATA_W-1:0] merge_value;
  wire [WAYS-1:0] merge_way_hot;
  wire full_write;
  wire count_write;

  assign merge_way = merge_way_reg;
  assign merge_mask = mask_of(merge_fields_reg);
  assign merge_value = merge_value_reg;
  assign merge_way_hot = {{(WAYS - 1) {1'b0}}, 1'b1} << merge_way;
  assign full_write = &merge_fields_reg;

  // a write of no bits with the broadcast state lowers the count of the set's broadcast way
  assign count_write = ~(|merge_fields_reg) & (merge_value[STATE_HI:STATE_LO] == STATE_BCAST);

  reg  [  WAYS-1:0] lost;
  reg  [  WAYS-1:0] bcast;
  wire [  WAYS-1:0] lost_bcast;
  wire [  WAYS-1:0] near_bcast;
  reg  [DATA_W-1:0] target;

  always @* begin : b_classify
    integer way;
    reg [DATA_W-1:0] entry;

    target = {DATA_W{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      entry = s_read_data[way*DATA_W+:DATA_W];
      lost[way] = s_read_uncorrectable[way] & ~(merge_way_hot[way] & full_write);
      bcast[way] = ~s_read_uncorrectable[way] & (entry[STATE_HI:STATE_LO] == STATE_BCAST);
      target = target | (entry & {DATA_W{merge_way_hot[way]}});
    end
  end

  // A double error flips at most two bits, so a lost way whose bits above the count differ from a
  // broadcast way's in two places or fewer may have held the count of the set.
  genvar near_way;
  generate
    for (near_way = 0; near_way < WAYS; near_way = near_way + 1) begin : g_near_bcast
      wire [DATA_W-1:8] entry;

      assign entry = s_read_data[near_way*DATA_W+8+:PATTERN_W];

      kmr_at_most_two #(
          .WIDTH(PATTERN_W)
      ) u_near (
          .s_vector({~entry[STATE_HI:STATE_LO], entry[STATE_LO-1:8]}),
          .m_at_most_two(near_bcast[near_way])
      );
    end
  endgenerate

  assign lost_bcast = lost & near_bcast;

  // a set has at most one broadcast way, so its count is selected without a priority
  reg [7:0] old_count;

  always @* begin : b_old_count
    integer way;

    old_count = 8'd0;
    for (way = 0; way < WAYS; way = way + 1) begin
      old_count = old_count | (s_read_data[way*DATA_W+:8] & {8{bcast[way]}});
    end
  end

  // A partial write lands only on a readable entry in state S or O.
  wire target_valid;
  wire write_lands;
  wire [DATA_W-1:0] written;
  wire inject_changes;

  assign target_valid = ~s_read_uncorrectable[merge_way]
      & ((target[STATE_HI:STATE_LO] == STATE_SHARED) | (target[STATE_HI:STATE_LO] == STATE_OWNED));
  assign write_lands = (|merge_fields_reg) & (full_write | target_valid);
  assign written = target & ~merge_mask | merge_value & merge_mask;
  assign inject_changes = write_lands & (full_write | (|((merge_value ^ target) & merge_mask)));

  // Lost entries are counted by the broadcast way. Without one, the lowest lost way becomes it.
  wire [WAYS-1:0] new_bcast;

  assign new_bcast = lowest_way(lost) & {WAYS{~(|bcast)}};

  // registered set and merge terms
  reg [LINE_DATA_W-1:0] apply_data_reg;
  reg [WAYS-1:0] apply_lost_reg;
  reg [WAYS-1:0] apply_bcast_way_reg;
  reg apply_had_bcast_reg;
  reg apply_new_bcast_reg;
  reg apply_lost_near_reg;
  reg [1:0] apply_lost_few_reg;
  reg [7:0] apply_old_count_reg;
  reg apply_count_write_reg;
  reg apply_lands_reg;
  reg [DATA_W-1:0] apply_written_reg;
  reg apply_changes_reg;
  reg [WAYS-1:0] apply_corrected_reg;
  reg [WAYS-1:0] apply_uncorrectable_reg;

  always @(posedge clk) begin
    apply_data_reg <= s_read_data;
    apply_lost_reg <= lost;
    apply_bcast_way_reg <= bcast | new_bcast;
    apply_had_bcast_reg <= |bcast;
    apply_new_bcast_reg <= |new_bcast;
    apply_lost_near_reg <= |lost_bcast;
    apply_lost_few_reg <= lost_class(lost);
    apply_old_count_reg <= old_count;
    apply_count_write_reg <= count_write;
    apply_lands_reg <= write_lands;
    apply_written_reg <= written;
    apply_changes_reg <= inject_changes;
    apply_corrected_reg <= s_read_corrected;
    apply_uncorrectable_reg <= s_read_uncorrectable;
  end

  // Three or more lost ways in one rewrite take the count to 255, which keeps the count a bound
  // and the adder short. A set that may have lost its broadcast way saturates too, because the
  // count it held is unknown.
  wire [WAYS-1:0] apply_way_hot;
  wire lost_many;
  wire lowered;
  wire saturated;
  wire [7:0] final_count;
  wire bcast_kept;

  assign apply_way_hot = {{(WAYS - 1) {1'b0}}, 1'b1} << apply_way_reg;
  assign lost_many = apply_lost_few_reg == 2'd3;
  assign lowered = apply_count_write_reg & apply_had_bcast_reg & (apply_old_count_reg != 8'd0);
  assign saturated = (apply_old_count_reg == COUNT_MAX) | lost_many
      | ~apply_had_bcast_reg & apply_lost_near_reg
      | (apply_old_count_reg == COUNT_MAX - 8'd1) & (apply_lost_few_reg != 2'd0)
      | (apply_old_count_reg == COUNT_MAX - 8'd2) & (apply_lost_few_reg == 2'd2);

  // the count moves by the lost ways less one for a count write, from -1 to +2
  assign final_count = saturated ? COUNT_MAX
      : (apply_lost_few_reg == 2'd2) & ~lowered ? apply_old_count_reg + 8'd2
      : (apply_lost_few_reg == 2'd2) | (apply_lost_few_reg == 2'd1) & ~lowered
        ? apply_old_count_reg + 8'd1
      : (apply_lost_few_reg == 2'd1) | ~lowered ? apply_old_count_reg
      : apply_old_count_reg - 8'd1;
  assign bcast_kept = ~(lowered & (apply_lost_few_reg == 2'd0) & (apply_old_count_reg == 8'd1));

  reg [LINE_DATA_W-1:0] merged_data;

  always @* begin : b_merge
    integer way;
    reg [DATA_W-1:0] bcast_entry;

    bcast_entry = {DATA_W{1'b0}};
    bcast_entry[STATE_HI:STATE_LO] = bcast_kept ? STATE_BCAST : STATE_INVALID;
    bcast_entry[7:0] = final_count;
    for (way = 0; way < WAYS; way = way + 1) begin
      if (apply_way_hot[way] & apply_lands_reg) begin
        merged_data[way*DATA_W+:DATA_W] = apply_written_reg;
      end else if (apply_bcast_way_reg[way]) begin
        merged_data[way*DATA_W+:DATA_W] = bcast_entry;
      end else if (apply_lost_reg[way]) begin
        merged_data[way*DATA_W+:DATA_W] = {DATA_W{1'b0}};
      end else begin
        merged_data[way*DATA_W+:DATA_W] = apply_data_reg[way*DATA_W+:DATA_W];
      end
    end
  end

  // A write the set array does not take is read and merged again.

  assign m_write_valid = apply_valid_reg;
  assign m_write_set = apply_set_reg;
  assign m_write_data = merged_data;
  assign written_back = apply_valid_reg & s_write_ready;
  assign apply_slot_hot = {{(DEPTH - 1) {1'b0}}, 1'b1} << apply_slot_reg;

  // writes of the set that the issue stage holds next, the pushes of this cycle included
  reg [DEPTH-1:0] probe_match;
  reg probe_pending_reg;

  always @* begin : b_probe
    integer slot;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      probe_match[slot] = slot_valid_reg[slot] & (slot_set_reg[slot] == s_probe_set)
          & ~(written_back & apply_slot_hot[slot]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      probe_pending_reg <= 1'b0;
    end else begin
      probe_pending_reg <= |probe_match | s_build_valid & (s_build_set == s_probe_set)
          | s_direct_valid & (s_direct_set == s_probe_set);
    end
  end

  assign m_probe_pending = probe_pending_reg;

  // An armed error goes into the way named by the next write that changes it, or else into the
  // broadcast way when the write makes it or moves its count. The arm is held until the done pulse
  // has come back, so the used flag keeps a second write from taking it. The arm of the write
  // cycle is registered a cycle ahead, from the settings before their register.
  reg  inject_used_reg;
  reg  inject_done_reg;
  reg  apply_armed_reg;

  wire bcast_changes;
  wire inject_write;
  wire inject_used_next;

  assign bcast_changes = apply_new_bcast_reg
      | apply_had_bcast_reg & ((final_count != apply_old_count_reg) | ~bcast_kept);
  assign inject_write = apply_armed_reg & apply_valid_reg & (apply_changes_reg | bcast_changes);
  assign inject_used_next = s_inject_arm & (inject_used_reg | inject_write & s_write_ready);

  always @(posedge clk) begin
    if (rst) begin
      inject_used_reg <= 1'b0;
      inject_done_reg <= 1'b0;
      apply_armed_reg <= 1'b0;
    end else begin
      inject_used_reg <= inject_used_next;
      inject_done_reg <= inject_write & s_write_ready;
      apply_armed_reg <= s_inject_arm_next & ~inject_used_next & (s_inject_bit_next <= LAST_BIT);
    end
  end

  assign m_write_inject = inject_write;
  assign m_write_inject_way = apply_changes_reg ? apply_way_reg : encode_way(apply_bcast_way_reg);
  assign m_inject_done = inject_done_reg;

  // pushes take the lowest and highest free slots and chain behind the tail of their set

  assign free_slots = ~slot_valid_reg;
  assign build_alloc = lowest_slot(free_slots) & {DEPTH{s_build_valid}};
  assign direct_alloc = lowest_slot(free_slots & ~build_alloc) & {DEPTH{s_direct_valid}};
  assign build_slot = encode_slot(build_alloc);
  assign same_push_set = s_build_valid & (s_build_set == s_direct_set);

  always @* begin : b_tails
    integer slot;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      build_tail[slot] = s_build_valid & slot_valid_reg[slot] & slot_tail_reg[slot]
          & (slot_set_reg[slot] == s_build_set) & ~(written_back & apply_slot_hot[slot]);
      direct_tail[slot] = s_direct_valid & slot_valid_reg[slot] & slot_tail_reg[slot]
          & (slot_set_reg[slot] == s_direct_set) & ~(written_back & apply_slot_hot[slot]);
    end
  end

  // older write of the same set for each push
  wire [SLOT_W-1:0] build_pred;
  wire [SLOT_W-1:0] direct_pred;

  assign build_pred  = encode_slot(build_tail);
  assign direct_pred = encode_slot(direct_tail);

  always @* begin : b_slot_next
    integer slot;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      slot_valid_next[slot]  = slot_valid_reg[slot];
      slot_wait_next[slot]   = slot_wait_reg[slot];
      slot_tail_next[slot]   = slot_tail_reg[slot];
      slot_flight_next[slot] = slot_flight_reg[slot];
      slot_pred_next[slot]   = slot_pred_reg[slot];

      if (pick_room & pick_any & pick_grant[slot]) begin
        slot_flight_next[slot] = 1'b1;
      end

      // the written slot leaves and releases the next write of its set
      if (apply_valid_reg & apply_slot_hot[slot]) begin
        slot_flight_next[slot] = 1'b0;
        if (s_write_ready) begin
          slot_valid_next[slot] = 1'b0;
        end
      end
      if (written_back & slot_wait_reg[slot] & (slot_pred_reg[slot] == apply_slot_reg)) begin
        slot_wait_next[slot] = 1'b0;
      end

      if (build_tail[slot] | direct_tail[slot]) begin
        slot_tail_next[slot] = 1'b0;
      end

      if (build_alloc[slot]) begin
        slot_valid_next[slot]  = 1'b1;
        slot_wait_next[slot]   = |build_tail;
        slot_tail_next[slot]   = ~(s_direct_valid & same_push_set);
        slot_flight_next[slot] = pick_room & pick_grant[slot];
        slot_pred_next[slot]   = build_pred;
      end
      if (direct_alloc[slot]) begin
        slot_valid_next[slot]  = 1'b1;
        slot_wait_next[slot]   = same_push_set | (|direct_tail);
        slot_tail_next[slot]   = 1'b1;
        slot_flight_next[slot] = pick_room & pick_grant[slot];
        slot_pred_next[slot]   = same_push_set ? build_slot : direct_pred;
      end
    end
  end

  always @(posedge clk) begin : b_slot_regs
    integer slot;

    if (rst) begin
      slot_valid_reg  <= {DEPTH{1'b0}};
      slot_wait_reg   <= {DEPTH{1'b0}};
      slot_tail_reg   <= {DEPTH{1'b0}};
      slot_flight_reg <= {DEPTH{1'b0}};
      free_count_reg  <= DEPTH[COUNT_W-1:0];
    end else begin
      slot_valid_reg  <= slot_valid_next;
      slot_wait_reg   <= slot_wait_next;
      slot_tail_reg   <= slot_tail_next;
      slot_flight_reg <= slot_flight_next;
      free_count_reg  <= slot_count(~slot_valid_next);
    end
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      slot_pred_reg[slot] <= slot_pred_next[slot];
      if (build_alloc[slot]) begin
        slot_set_reg[slot] <= s_build_set;
        slot_way_reg[slot] <= s_build_way;
        slot_fields_reg[slot] <= fields_of(s_build_mask);
        slot_value_reg[slot] <= s_build_value;
      end
      if (direct_alloc[slot]) begin
        slot_set_reg[slot] <= s_direct_set;
        slot_way_reg[slot] <= s_direct_way;
        slot_fields_reg[slot] <= fields_of(s_direct_mask);
        slot_value_reg[slot] <= s_direct_value;
      end
    end
  end

  assign m_free_count = free_count_reg;

  // Room in the next cycle for a write of every lookup then between issue and build, and for one
  // direct write, from this cycle's count and its pushes and write.
  localparam INFLIGHT_W = $clog2(STAGES + 1);
  localparam [COUNT_W:0] TWO = 2;

  reg room_reg;
  wire [COUNT_W:0] free_after;
  wire [COUNT_W:0] needed;

  assign free_after = {1'b0, free_count_reg} + {{COUNT_W{1'b0}}, written_back}
      - {{COUNT_W{1'b0}}, s_build_valid} - {{COUNT_W{1'b0}}, s_direct_valid};
  assign needed = {{(COUNT_W + 1 - INFLIGHT_W) {1'b0}}, s_inflight_next} + TWO;

  always @(posedge clk) begin
    if (rst) begin
      room_reg <= 1'b0;
    end else begin
      room_reg <= free_after >= needed;
    end
  end

  assign m_room = room_reg;

  // errors are reported once, by the merge whose write is taken
  reg error_valid_reg;
  reg [SET_W-1:0] error_set_reg;
  reg [WAYS-1:0] error_corrected_reg;
  reg [WAYS-1:0] error_uncorrectable_reg;

  always @(posedge clk) begin
    if (rst) begin
      error_valid_reg <= 1'b0;
    end else begin
      error_valid_reg <= written_back & (|apply_corrected_reg | (|apply_uncorrectable_reg));
    end
    error_set_reg <= apply_set_reg;
    error_corrected_reg <= apply_corrected_reg;
    error_uncorrectable_reg <= apply_uncorrectable_reg;
  end

  assign m_error_valid = error_valid_reg;
  assign m_error_set = error_set_reg;
  assign m_error_corrected = error_corrected_reg;
  assign m_error_uncorrectable = error_uncorrectable_reg;

endmodule
