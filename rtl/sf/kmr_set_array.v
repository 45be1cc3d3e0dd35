`include "kmr_defs.vh"

module kmr_set_array #(
    parameter WAYS   = `KMR_SF_WAYS,
    parameter DATA_W = `KMR_SF_DATA_W,
    parameter SETS   = `KMR_SF_SLICE_SETS,
    parameter BANKS  = `KMR_SF_BANKS,
    parameter STAGE  = 4
) (
    input clk,
    input rst,

    output m_init_done,

    input s_lookup_valid,
    input [$clog2(SETS)-1:0] s_lookup_set,
    output m_lookup_valid,
    output [WAYS*DATA_W-1:0] m_lookup_data,
    output [WAYS-1:0] m_lookup_corrected,
    output [WAYS-1:0] m_lookup_uncorrectable,

    input s_update_valid,
    input [$clog2(SETS)-1:0] s_update_set,
    output m_update_valid,
    output [WAYS*DATA_W-1:0] m_update_data,
    output [WAYS-1:0] m_update_corrected,
    output [WAYS-1:0] m_update_uncorrectable,

    input s_write_valid,
    output s_write_ready,
    input [$clog2(SETS)-1:0] s_write_set,
    input [WAYS*DATA_W-1:0] s_write_data,
    input s_write_inject,
    input [$clog2(WAYS)-1:0] s_write_inject_way,
    input [$clog2(DATA_W+7)-1:0] s_write_inject_bit,
    input s_write_inject_double,

    output [BANKS-1:0] m_bank_pending
);

  // seven check bits cover 27 to 57 data bits
  localparam CHECK_W = 7;
  localparam ENTRY_W = DATA_W + CHECK_W;
  localparam LINE_W = WAYS * ENTRY_W;
  localparam DATA_LINE_W = WAYS * DATA_W;
  localparam SET_W = $clog2(SETS);
  localparam BANK_W = $clog2(BANKS);
  localparam ROWS = SETS / BANKS;
  localparam ROW_W = SET_W - BANK_W;
  localparam WAY_W = $clog2(WAYS);
  localparam BIT_W = $clog2(ENTRY_W);
  localparam [BIT_W-1:0] LAST_BIT = ENTRY_W[BIT_W-1:0] - 1'b1;

  // lowest set bit through a log-depth prefix or
  function [STAGE-1:0] lowest_one;
    input [STAGE-1:0] vector;
    integer shift;
    reg [STAGE-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < STAGE; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_one = vector & ~below;
    end
  endfunction

  function at_least_two;
    input [STAGE-1:0] vector;
    integer node;
    reg [2*STAGE-1:0] any;
    reg [2*STAGE-1:0] two;
    begin
      any = {vector, {STAGE{1'b0}}};
      two = {2 * STAGE{1'b0}};
      for (node = STAGE - 1; node >= 1; node = node - 1) begin
        any[node] = any[2*node] | any[2*node+1];
        two[node] = two[2*node] | two[2*node+1] | (any[2*node] & any[2*node+1]);
      end
      at_least_two = two[1];
    end
  endfunction

  // initialization sweep
  reg init_active_reg;
  reg init_active_next;
  reg init_done_reg;
  reg init_done_next;
  reg [ROW_W-1:0] init_row_reg;
  reg [ROW_W-1:0] init_row_next;

  always @* begin
    init_active_next = init_active_reg;
    init_done_next = init_done_reg;
    init_row_next = init_row_reg;
    if (init_active_reg) begin
      init_row_next = init_row_reg + 1'b1;
      if (&init_row_reg) begin
        init_active_next = 1'b0;
        init_done_next   = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      init_active_reg <= 1'b1;
      init_done_reg <= 1'b0;
      init_row_reg <= {ROW_W{1'b0}};
    end else begin
      init_active_reg <= init_active_next;
      init_done_reg <= init_done_next;
      init_row_reg <= init_row_next;
    end
  end

  wire init_done;
  wire lookup_go;
  wire update_go;
  wire [BANK_W-1:0] lookup_bank;
  wire [BANK_W-1:0] update_bank;

  assign init_done   = init_done_reg & ~rst;
  assign m_init_done = init_done;
  assign lookup_go   = s_lookup_valid & init_done;
  assign update_go   = s_update_valid & init_done;
  assign lookup_bank = s_lookup_set[BANK_W-1:0];
  assign update_bank = s_update_set[BANK_W-1:0];

  // write intake, encoded in the cycle after acceptance to keep the encoder off the writer's path
  reg intake_valid_reg;
  reg [SET_W-1:0] intake_set_reg;
  reg [DATA_LINE_W-1:0] intake_data_reg;
  reg [WAYS-1:0] intake_flip_ways_reg;
  reg [ENTRY_W-1:0] intake_flip_reg;
  reg write_ready_reg;
  reg write_ready_next;

  wire write_accept;
  wire [LINE_W-1:0] intake_line;

  assign s_write_ready = write_ready_reg & ~rst;
  assign write_accept  = s_write_valid & s_write_ready;

  // injected error, bit and its upper neighbour modulo the entry width
  reg [ENTRY_W-1:0] inject_flip;
  reg [WAYS-1:0] inject_ways;

  always @* begin : b_inject
    integer position;
    reg [BIT_W-1:0] second;

    second = (s_write_inject_bit == LAST_BIT) ? {BIT_W{1'b0}} : s_write_inject_bit + 1'b1;
    for (position = 0; position < ENTRY_W; position = position + 1) begin
      inject_flip[position] = (s_write_inject_bit == position[BIT_W-1:0])
          | s_write_inject_double & (second == position[BIT_W-1:0]);
    end
    for (position = 0; position < WAYS; position = position + 1) begin
      inject_ways[position] = s_write_inject & (s_write_inject_way == position[WAY_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      intake_valid_reg <= 1'b0;
    end else begin
      intake_valid_reg <= write_accept;
    end
    if (write_accept) begin
      intake_set_reg <= s_write_set;
      intake_data_reg <= s_write_data;
      intake_flip_ways_reg <= inject_ways;
      intake_flip_reg <= inject_flip;
    end
  end

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_encode
      wire [ENTRY_W-1:0] codeword;

      kmr_secded_enc #(
          .DATA_W(DATA_W)
      ) u_encode (
          .s_data(intake_data_reg[way*DATA_W+:DATA_W]),
          .m_codeword(codeword)
      );

      assign intake_line[way*ENTRY_W+:ENTRY_W] = codeword
          ^ (intake_flip_reg & {ENTRY_W{intake_flip_ways_reg[way]}});
    end
  endgenerate

  // blank entry for the sweep
  wire [ENTRY_W-1:0] blank_entry;
  wire [ LINE_W-1:0] blank_line;

  kmr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_blank (
      .s_data({DATA_W{1'b0}}),
      .m_codeword(blank_entry)
  );

  assign blank_line = {WAYS{blank_entry}};

  // staging
  reg [STAGE-1:0] stage_valid_reg;
  reg [STAGE-1:0] stage_valid_next;
  reg [SET_W-1:0] stage_set_reg[0:STAGE-1];
  reg [LINE_W-1:0] stage_line_reg[0:STAGE-1];

  // lowest staged slot of every bank, chosen a cycle ahead to keep the search off the bank address path
  reg [BANKS*STAGE-1:0] pick_reg;
  reg [BANKS*STAGE-1:0] pick_next;

  wire [STAGE-1:0] intake_slot;
  wire [STAGE-1:0] allocate;
  reg [STAGE-1:0] supersede;
  reg [STAGE-1:0] drained;
  wire [BANKS-1:0] bank_read;
  wire [BANKS-1:0] drain_ready;
  wire [BANKS-1:0] drain_bank;
  wire [2*STAGE-1:0] drain_slots;
  wire [2*ROW_W-1:0] drain_rows;
  wire [2*LINE_W-1:0] write_lines;

  assign intake_slot = lowest_one(~stage_valid_reg);
  assign allocate = intake_slot & {STAGE{intake_valid_reg}};

  // the intake replaces a staged copy of its set, so a set is staged at most once
  always @* begin : b_supersede
    integer slot;

    for (slot = 0; slot < STAGE; slot = slot + 1) begin
      supersede[slot] = intake_valid_reg & stage_valid_reg[slot]
          & (stage_set_reg[slot] == intake_set_reg);
    end
  end

  always @* begin : b_stage_next
    integer bank_index;
    integer slot;
    reg [STAGE-1:0] free_after;
    reg [STAGE-1:0] in_bank_after;
    reg [BANK_W-1:0] bank_after;

    drained = drain_slots[0+:STAGE] | drain_slots[STAGE+:STAGE];
    stage_valid_next = (stage_valid_reg & ~drained & ~supersede) | allocate;
    free_after = ~stage_valid_next;

    // an accepted write needs its slot one cycle later, when the intake moves in
    write_ready_next = init_done_next & (write_accept ? at_least_two(free_after) : |free_after);

    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      for (slot = 0; slot < STAGE; slot = slot + 1) begin
        bank_after = allocate[slot] ? intake_set_reg[BANK_W-1:0] : stage_set_reg[slot][BANK_W-1:0];
        in_bank_after[slot] = stage_valid_next[slot] & (bank_after == bank_index[BANK_W-1:0]);
      end
      pick_next[bank_index*STAGE+:STAGE] = lowest_one(in_bank_after);
    end
  end

  always @(posedge clk) begin : b_stage_regs
    integer slot;

    if (rst) begin
      stage_valid_reg <= {STAGE{1'b0}};
      pick_reg <= {BANKS * STAGE{1'b0}};
      write_ready_reg <= 1'b0;
    end else begin
      stage_valid_reg <= stage_valid_next;
      pick_reg <= pick_next;
      write_ready_reg <= write_ready_next;
    end
    for (slot = 0; slot < STAGE; slot = slot + 1) begin
      if (allocate[slot]) begin
        stage_set_reg[slot]  <= intake_set_reg;
        stage_line_reg[slot] <= intake_line;
      end
    end
  end

  // one drain a cycle among the even banks and one among the odd, each half with one shared line mux

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_drain
      wire [BANKS/2-1:0] ready;
      wire [BANKS/2-1:0] grant;
      wire any;
      wire [BANK_W-2:0] index;
      wire [BANK_W-1:0] drain_bank_index;
      reg [STAGE-1:0] slot_pick;
      reg [SET_W-1:0] drain_set;
      reg [LINE_W-1:0] drain_line;

      genvar member;
      for (member = 0; member < BANKS / 2; member = member + 1) begin : g_member
        assign ready[member] = drain_ready[2*member+half];
        assign drain_bank[2*member+half] = grant[member];
      end

      kmr_rr_arb #(
          .N(BANKS / 2)
      ) u_arb (
          .clk(clk),
          .rst(rst),
          .s_request(ready),
          .s_accept(1'b1),
          .m_valid(any),
          .m_grant(grant),
          .m_index(index)
      );

      assign drain_bank_index = {index, half[0]};

      always @* begin : b_drain
        integer slot;

        slot_pick  = pick_reg[drain_bank_index*STAGE+:STAGE] & {STAGE{any}};
        drain_set  = {SET_W{1'b0}};
        drain_line = {LINE_W{1'b0}};
        for (slot = 0; slot < STAGE; slot = slot + 1) begin
          drain_set  = drain_set | (stage_set_reg[slot] & {SET_W{slot_pick[slot]}});
          drain_line = drain_line | (stage_line_reg[slot] & {LINE_W{slot_pick[slot]}});
        end
      end

      assign drain_slots[half*STAGE+:STAGE] = slot_pick;
      assign drain_rows[half*ROW_W+:ROW_W] = drain_set[SET_W-1:BANK_W];
      assign write_lines[half*LINE_W+:LINE_W] = init_active_reg ? blank_line : drain_line;
    end
  endgenerate

  // flat copies for the read ports
  wire [ STAGE*SET_W-1:0] stage_sets;
  wire [STAGE*LINE_W-1:0] stage_lines;

  genvar stage_slot;
  generate
    for (stage_slot = 0; stage_slot < STAGE; stage_slot = stage_slot + 1) begin : g_stage_flat
      assign stage_sets[stage_slot*SET_W+:SET_W] = stage_set_reg[stage_slot];
      assign stage_lines[stage_slot*LINE_W+:LINE_W] = stage_line_reg[stage_slot];
    end
  endgenerate

  // banks
  wire [BANKS*LINE_W-1:0] bank_lines;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] THIS_BANK = bank;

      reg [STAGE-1:0] in_bank;
      reg [ROW_W-1:0] address;

      wire lookup_here;
      wire update_here;

      assign lookup_here = lookup_go & (lookup_bank == THIS_BANK);
      assign update_here = update_go & (update_bank == THIS_BANK);
      assign bank_read[bank] = lookup_here | update_here;
      assign drain_ready[bank] = |pick_reg[bank*STAGE+:STAGE] & ~bank_read[bank];

      always @* begin : b_pending
        integer slot;

        for (slot = 0; slot < STAGE; slot = slot + 1) begin
          in_bank[slot] = stage_valid_reg[slot] & (stage_set_reg[slot][BANK_W-1:0] == THIS_BANK);
        end
      end

      assign m_bank_pending[bank] = |in_bank | (intake_valid_reg & (intake_set_reg[BANK_W-1:0] == THIS_BANK));

      always @* begin
        if (init_active_reg) begin
          address = init_row_reg;
        end else if (lookup_here) begin
          address = s_lookup_set[SET_W-1:BANK_W];
        end else if (update_here) begin
          address = s_update_set[SET_W-1:BANK_W];
        end else begin
          address = drain_rows[(bank%2)*ROW_W+:ROW_W];
        end
      end

      kmr_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(LINE_W)
      ) u_ram (
          .clk(clk),
          .rst(rst),
          .s_read(bank_read[bank]),
          .s_write(init_active_reg | drain_bank[bank]),
          .s_address(address),
          .s_write_data(write_lines[(bank%2)*LINE_W+:LINE_W]),
          .m_read_data(bank_lines[bank*LINE_W+:LINE_W])
      );
    end
  endgenerate

  // read ports
  kmr_set_array_read #(
      .WAYS  (WAYS),
      .DATA_W(DATA_W),
      .SETS  (SETS),
      .BANKS (BANKS),
      .STAGE (STAGE)
  ) u_lookup (
      .clk(clk),
      .rst(rst),
      .s_valid(lookup_go),
      .s_set(s_lookup_set),
      .stage_valid(stage_valid_reg),
      .stage_sets(stage_sets),
      .stage_lines(stage_lines),
      .intake_valid(intake_valid_reg),
      .intake_set(intake_set_reg),
      .intake_slot(intake_slot),
      .bank_lines(bank_lines),
      .m_valid(m_lookup_valid),
      .m_data(m_lookup_data),
      .m_corrected(m_lookup_corrected),
      .m_uncorrectable(m_lookup_uncorrectable)
  );

  kmr_set_array_read #(
      .WAYS  (WAYS),
      .DATA_W(DATA_W),
      .SETS  (SETS),
      .BANKS (BANKS),
      .STAGE (STAGE)
  ) u_update (
      .clk(clk),
      .rst(rst),
      .s_valid(update_go),
      .s_set(s_update_set),
      .stage_valid(stage_valid_reg),
      .stage_sets(stage_sets),
      .stage_lines(stage_lines),
      .intake_valid(intake_valid_reg),
      .intake_set(intake_set_reg),
      .intake_slot(intake_slot),
      .bank_lines(bank_lines),
      .m_valid(m_update_valid),
      .m_data(m_update_data),
      .m_corrected(m_update_corrected),
      .m_uncorrectable(m_update_uncorrectable)
  );

endmodule
