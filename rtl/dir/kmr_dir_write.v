`include "kmr_defs.vh"

module kmr_dir_write #(
    parameter STAGE = 4
) (
    input clk,
    input rst,

    input s_init_active,
    input s_enable_next,

    input s_update_valid,
    output s_update_ready,
    input [`KMR_DIR_SET_W-1:0] s_update_set,
    input [`KMR_DIR_WAY_W-1:0] s_update_way,
    input [`KMR_DIR_DATA_W-1:0] s_update_entry,

    input s_issue_valid,
    input [`KMR_DIR_SET_W-1:0] s_issue_set,
    input s_read_valid,
    input [`KMR_DIR_SET_W-1:0] s_read_set,

    input s_repair_valid,
    input [`KMR_DIR_SET_W-1:0] s_repair_set,
    input [`KMR_DIR_WAYS-1:0] s_repair_mask,
    input [`KMR_DIR_WAYS*`KMR_DIR_DATA_W-1:0] s_repair_data,

    // ways whose errors an access reports, and the reads of sets with an unread injected error
    input s_report_valid,
    input [`KMR_DIR_SET_W-1:0] s_report_set,
    input [`KMR_DIR_WAYS-1:0] s_report_ways,
    output m_check_valid,
    output [`KMR_DIR_SET_W-1:0] m_check_set,
    input s_check_issue,

    input s_inject_arm,
    input [5:0] s_inject_bit,
    input s_inject_double,
    output m_inject_done,

    output [STAGE-1:0] m_stage_valid,
    output [STAGE*`KMR_DIR_SET_W-1:0] m_stage_set,
    output [STAGE*`KMR_DIR_WAY_W-1:0] m_stage_way,
    output [STAGE*`KMR_DIR_DATA_W-1:0] m_stage_data,

    output [2*`KMR_DIR_WAYS-1:0] m_write_ways,
    output [2*(`KMR_DIR_SET_W-1)-1:0] m_write_row,
    output [2*`KMR_DIR_WAYS*`KMR_DIR_ENTRY_W-1:0] m_write_code,

    output m_urgent,
    output m_armed,
    output m_hold_offer,
    output m_hold_marked
);

  localparam WAYS = `KMR_DIR_WAYS;
  localparam WAY_W = `KMR_DIR_WAY_W;
  localparam DATA_W = `KMR_DIR_DATA_W;
  localparam ENTRY_W = `KMR_DIR_ENTRY_W;
  localparam SET_W = `KMR_DIR_SET_W;
  localparam ROW_W = SET_W - 1;
  localparam HALF = SET_W - 1;
  localparam WAIT_W = 3;
  localparam PENDING = 4;
  localparam FLIGHT = 5;
  localparam [5:0] LAST_BIT = ENTRY_W[5:0] - 1'b1;

  function automatic [STAGE-1:0] lowest_slot;
    input [STAGE-1:0] vector;
    integer shift;
    reg [STAGE-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < STAGE; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_slot = vector & ~below;
    end
  endfunction

  function automatic [PENDING-1:0] lowest_entry;
    input [PENDING-1:0] vector;
    integer shift;
    reg [PENDING-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < PENDING; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_entry = vector & ~below;
    end
  endfunction

  // staged port writes, one way each and at most one per set and way
  reg [STAGE-1:0] valid_reg;
  reg [STAGE-1:0] valid_next;
  reg [SET_W-1:0] set_reg[0:STAGE-1];
  reg [WAY_W-1:0] way_reg[0:STAGE-1];
  reg [ENTRY_W-1:0] code_reg[0:STAGE-1];
  reg [STAGE-1:0] mark_reg;
  reg [2:0] issued_reg;
  reg inject_used_reg;
  reg inject_used_next;
  reg armed_reg;
  reg armed_next;
  wire armed_now;
  reg inject_now;
  reg ready_reg;
  reg ready_next;
  reg urgent_reg;
  reg urgent_next;
  reg [WAIT_W-1:0] wait_reg;
  reg [WAIT_W-1:0] wait_next;

  // drain choice per half, made a cycle ahead
  reg [STAGE-1:0] pick_reg[0:1];
  reg [STAGE-1:0] pick_next[0:1];

  wire accept;
  wire vetted;
  wire free_pass;
  wire arm_pass;
  wire [ENTRY_W-1:0] update_code;
  wire [1:0] repair_half;
  wire [1:0] issue_half;
  wire [1:0] drain_go;
  reg [STAGE-1:0] drained;
  reg [STAGE-1:0] match;
  reg [STAGE-1:0] load;

  // injected errors not yet read, the port write offered in the last cycle, and whether that write
  // would overwrite one of them
  reg [PENDING-1:0] pending_valid_reg;
  reg [SET_W-1:0] pending_set_reg[0:PENDING-1];
  reg [WAY_W-1:0] pending_way_reg[0:PENDING-1];
  reg offered_reg;
  reg clash_reg;
  reg hold_offer_reg;
  reg check_valid_reg;
  reg [SET_W-1:0] check_set_reg;
  reg [FLIGHT-1:0] check_flight_reg;
  wire hold_marked;
  wire pending_full;

  // While an error is armed, a port write is taken only after it has waited a cycle, in which no
  // access was issued, and only when no access of the last three cycles can forward it. No access
  // is issued while a marked write is staged, so the next read of its way finds the error. A write
  // taken in the cycle in which ARM rises is marked too, and accesses issued before it may still
  // forward it, because they read the set before the error is in it.
  assign armed_now = s_inject_arm & ~inject_used_reg & (s_inject_bit <= LAST_BIT);
  assign hold_marked = armed_reg & |(valid_reg & mark_reg);
  assign pending_full = &pending_valid_reg;
  assign arm_pass = ~armed_reg | (offered_reg & ~|issued_reg & ~pending_full & ~check_valid_reg);

  // A write that would overwrite an unread injected error, or the write that is to carry one, waits
  // until a read of the set has reported it. Every write is compared a cycle before it is taken
  // while such an error exists.
  assign free_pass = ~|pending_valid_reg & ~hold_marked;
  assign vetted = offered_reg & ~clash_reg;
  assign s_update_ready = ready_reg & ~rst & (free_pass | vetted) & arm_pass;
  assign accept = s_update_valid & s_update_ready;
  assign m_urgent = urgent_reg;
  assign m_armed = armed_reg;
  assign m_hold_offer = hold_offer_reg;
  assign m_hold_marked = hold_marked;
  assign m_check_valid = check_valid_reg;
  assign m_check_set = check_set_reg;

  kmr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_update_encode (
      .s_data(s_update_entry),
      .m_codeword(update_code)
  );

  // the lookup read and the repair write take their half first
  assign issue_half[0] = s_issue_valid & ~s_issue_set[HALF];
  assign issue_half[1] = s_issue_valid & s_issue_set[HALF];
  assign repair_half[0] = s_repair_valid & ~s_repair_set[HALF];
  assign repair_half[1] = s_repair_valid & s_repair_set[HALF];
  assign drain_go = {|pick_reg[1], |pick_reg[0]} & ~issue_half & ~repair_half & {2{~s_init_active}};

  // intake merges into a staged write of the same way unless that one drains now
  always @* begin : b_intake
    integer slot;
    reg [STAGE-1:0] free_slot;

    for (slot = 0; slot < STAGE; slot = slot + 1) begin
      drained[slot] = (drain_go[0] & pick_reg[0][slot]) | (drain_go[1] & pick_reg[1][slot]);
      match[slot] = valid_reg[slot] & ~drained[slot] & (set_reg[slot] == s_update_set)
          & (way_reg[slot] == s_update_way);
    end
    free_slot = lowest_slot(~valid_reg);
    load = {STAGE{accept}} & (|match ? match : free_slot);
    valid_next = (valid_reg & ~drained) | load;
  end

  always @* begin : b_pick
    integer slot;
    integer half;
    reg [STAGE-1:0] eligible;

    for (half = 0; half < 2; half = half + 1) begin
      for (slot = 0; slot < STAGE; slot = slot + 1) begin
        eligible[slot] = valid_reg[slot] & ~drained[slot]
            & (set_reg[slot][HALF] == half[0])
            & ~(s_issue_valid & (s_issue_set == set_reg[slot]))
            & ~(s_read_valid & (s_read_set == set_reg[slot]));
      end
      pick_next[half] = lowest_slot(eligible);
    end
  end

  // a port write needs a free slot at its own edge, and accesses stop when the staging backs up
  always @* begin
    ready_next = s_enable_next & ~(&valid_next);
    wait_next  = {WAIT_W{1'b0}};
    if (|valid_next & ~|drain_go) begin
      wait_next = &wait_reg ? wait_reg : wait_reg + 1'b1;
    end
    urgent_next = (&valid_next) | (&wait_reg);
  end

  always @(posedge clk) begin : b_regs
    integer slot;

    if (rst) begin
      valid_reg <= {STAGE{1'b0}};
      ready_reg <= 1'b0;
      urgent_reg <= 1'b0;
      wait_reg <= {WAIT_W{1'b0}};
      pick_reg[0] <= {STAGE{1'b0}};
      pick_reg[1] <= {STAGE{1'b0}};
      issued_reg <= 3'b000;
      mark_reg <= {STAGE{1'b0}};
    end else begin
      issued_reg <= {issued_reg[1:0], s_issue_valid};
      valid_reg <= valid_next;
      ready_reg <= ready_next;
      urgent_reg <= urgent_next;
      wait_reg <= wait_next;
      pick_reg[0] <= pick_next[0];
      pick_reg[1] <= pick_next[1];
    end
    for (slot = 0; slot < STAGE; slot = slot + 1) begin
      if (load[slot]) begin
        set_reg[slot]  <= s_update_set;
        way_reg[slot]  <= s_update_way;
        code_reg[slot] <= update_code;
        mark_reg[slot] <= armed_now & ~pending_full;
      end
    end
  end

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < STAGE; slot_index = slot_index + 1) begin : g_flat
      assign m_stage_valid[slot_index] = valid_reg[slot_index];
      assign m_stage_set[slot_index*SET_W+:SET_W] = set_reg[slot_index];
      assign m_stage_way[slot_index*WAY_W+:WAY_W] = way_reg[slot_index];
      assign m_stage_data[slot_index*DATA_W+:DATA_W] = code_reg[slot_index][DATA_W-1:0];
    end
  endgenerate

  // repair codewords
  wire [WAYS*ENTRY_W-1:0] repair_code;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_encode
      kmr_secded_enc #(
          .DATA_W(DATA_W)
      ) u_repair_encode (
          .s_data(s_repair_data[way*DATA_W+:DATA_W]),
          .m_codeword(repair_code[way*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // ram writes per half, before injection
  reg [WAYS-1:0] write_ways[0:1];
  reg [ROW_W-1:0] write_row[0:1];
  reg [WAYS*ENTRY_W-1:0] write_code[0:1];
  reg [WAYS-1:0] port_ways[0:1];

  always @* begin : b_write
    integer half;
    integer slot;
    integer way_index;
    reg [ROW_W-1:0] drain_row;
    reg [WAY_W-1:0] drain_way;
    reg [ENTRY_W-1:0] drain_code;
    reg [WAYS-1:0] drain_ways;

    for (half = 0; half < 2; half = half + 1) begin
      drain_row  = {ROW_W{1'b0}};
      drain_way  = {WAY_W{1'b0}};
      drain_code = {ENTRY_W{1'b0}};
      for (slot = 0; slot < STAGE; slot = slot + 1) begin
        drain_row  = drain_row | (set_reg[slot][ROW_W-1:0] & {ROW_W{pick_reg[half][slot]}});
        drain_way  = drain_way | (way_reg[slot] & {WAY_W{pick_reg[half][slot]}});
        drain_code = drain_code | (code_reg[slot] & {ENTRY_W{pick_reg[half][slot]}});
      end
      for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
        drain_ways[way_index] = drain_go[half] & (drain_way == way_index[WAY_W-1:0]);
      end
      if (repair_half[half]) begin
        write_ways[half] = s_repair_mask;
        write_row[half]  = s_repair_set[ROW_W-1:0];
        write_code[half] = repair_code;
        port_ways[half]  = {WAYS{1'b0}};
      end else begin
        write_ways[half] = drain_ways;
        write_row[half]  = drain_row;
        write_code[half] = {WAYS{drain_code}};
        port_ways[half]  = drain_ways;
      end
    end
  end

  // Injection flips the first marked port write that drains, half 0 first. Repairs are left
  // alone, because they only rewrite what a read found.
  reg inject_done_reg;
  reg [WAYS-1:0] inject_ways[0:1];
  reg [ENTRY_W-1:0] flip;
  reg [SET_W-1:0] inject_set;
  reg [WAY_W-1:0] inject_way;

  always @* begin : b_inject
    integer position;
    integer slot;
    reg [5:0] second_bit;
    reg [1:0] marked;
    reg [1:0] inject_half;
    reg [SET_W-1:0] half_set[0:1];
    reg [WAY_W-1:0] half_way[0:1];

    second_bit = (s_inject_bit == LAST_BIT) ? 6'd0 : s_inject_bit + 1'b1;
    for (position = 0; position < ENTRY_W; position = position + 1) begin
      flip[position] = (s_inject_bit == position[5:0])
          | (s_inject_double & (second_bit == position[5:0]));
    end
    marked = 2'b00;
    half_set[0] = {SET_W{1'b0}};
    half_set[1] = {SET_W{1'b0}};
    half_way[0] = {WAY_W{1'b0}};
    half_way[1] = {WAY_W{1'b0}};
    for (slot = 0; slot < STAGE; slot = slot + 1) begin
      marked[0]   = marked[0] | (pick_reg[0][slot] & mark_reg[slot]);
      marked[1]   = marked[1] | (pick_reg[1][slot] & mark_reg[slot]);
      half_set[0] = half_set[0] | (set_reg[slot] & {SET_W{pick_reg[0][slot]}});
      half_set[1] = half_set[1] | (set_reg[slot] & {SET_W{pick_reg[1][slot]}});
      half_way[0] = half_way[0] | (way_reg[slot] & {WAY_W{pick_reg[0][slot]}});
      half_way[1] = half_way[1] | (way_reg[slot] & {WAY_W{pick_reg[1][slot]}});
    end
    marked = marked & {|port_ways[1], |port_ways[0]};
    inject_half = {~marked[0], marked[0]};
    inject_now = armed_reg & |marked;
    inject_ways[0] = port_ways[0] & {WAYS{inject_now & inject_half[0]}};
    inject_ways[1] = port_ways[1] & {WAYS{inject_now & inject_half[1]}};
    inject_set = marked[0] ? half_set[0] : half_set[1];
    inject_way = marked[0] ? half_way[0] : half_way[1];
    inject_used_next = s_inject_arm & (inject_used_reg | inject_now);
    armed_next = s_inject_arm & ~inject_used_next & (s_inject_bit <= LAST_BIT);
  end

  // the offered write against the unread errors and the marked writes
  reg [PENDING-1:0] clash_pending;
  reg clash_marked;
  reg [SET_W-1:0] clash_set;
  reg [PENDING-1:0] pending_free;
  reg [PENDING-1:0] pending_clear;

  always @* begin : b_clash
    integer entry;
    integer slot;

    clash_set = pending_set_reg[0];
    for (entry = PENDING - 1; entry >= 0; entry = entry - 1) begin
      clash_pending[entry] = pending_valid_reg[entry] & (pending_set_reg[entry] == s_update_set)
          & (pending_way_reg[entry] == s_update_way);
      pending_clear[entry] = pending_valid_reg[entry] & s_report_valid
          & (pending_set_reg[entry] == s_report_set) & s_report_ways[pending_way_reg[entry]];
      if (clash_pending[entry]) begin
        clash_set = pending_set_reg[entry];
      end
    end
    clash_marked = 1'b0;
    for (slot = 0; slot < STAGE; slot = slot + 1) begin
      clash_marked = clash_marked | (valid_reg[slot] & mark_reg[slot] & (set_reg[slot] == s_update_set)
          & (way_reg[slot] == s_update_way));
    end
    clash_marked = clash_marked & armed_reg;
    pending_free = lowest_entry(~pending_valid_reg);
  end

  always @(posedge clk) begin : b_pending
    integer entry;

    if (rst) begin
      inject_used_reg <= 1'b0;
      inject_done_reg <= 1'b0;
      armed_reg <= 1'b0;
      pending_valid_reg <= {PENDING{1'b0}};
      offered_reg <= 1'b0;
      clash_reg <= 1'b0;
      hold_offer_reg <= 1'b0;
      check_valid_reg <= 1'b0;
      check_flight_reg <= {FLIGHT{1'b0}};
    end else begin
      inject_used_reg <= inject_used_next;
      inject_done_reg <= inject_now;
      armed_reg <= armed_next;
      pending_valid_reg <= (pending_valid_reg & ~pending_clear)
          | (pending_free & {PENDING{inject_now}});
      offered_reg <= s_update_valid & ~accept;
      clash_reg <= s_update_valid & ~accept & (|clash_pending | clash_marked);
      hold_offer_reg <= armed_next & s_update_valid & ~accept;
      check_valid_reg <= ((s_update_valid & ~accept & |clash_pending) | (armed_reg & pending_full))
          & ~s_check_issue & ~|check_flight_reg;
      check_flight_reg <= {check_flight_reg[FLIGHT-2:0], s_check_issue};
    end
    for (entry = 0; entry < PENDING; entry = entry + 1) begin
      if (inject_now & pending_free[entry]) begin
        pending_set_reg[entry] <= inject_set;
        pending_way_reg[entry] <= inject_way;
      end
    end
    check_set_reg <= clash_set;
  end

  assign m_inject_done = inject_done_reg;

  genvar half_index;
  generate
    for (half_index = 0; half_index < 2; half_index = half_index + 1) begin : g_half
      assign m_write_ways[half_index*WAYS+:WAYS]  = write_ways[half_index];
      assign m_write_row[half_index*ROW_W+:ROW_W] = write_row[half_index];
      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        assign m_write_code[(half_index*WAYS+way)*ENTRY_W+:ENTRY_W] =
            write_code[half_index][way*ENTRY_W+:ENTRY_W]
            ^ (flip & {ENTRY_W{inject_ways[half_index][way]}});
      end
    end
  endgenerate

endmodule
