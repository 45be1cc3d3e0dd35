`include "kmr_defs.vh"

module kmr_dbuf_copy #(
    parameter ENTRIES = `KMR_DBUF_ENGINE_LINES,
    parameter BANKS   = 4,
    parameter STAGE   = 16
) (
    input clk,
    input rst,

    input [1:0] s_write_valid,
    input [2*$clog2(ENTRIES)-1:0] s_write_entry,
    input [1:0] s_write_beat,
    input [2*`KMR_BEAT_W-1:0] s_write_data,
    input [1:0] s_write_poison,
    output m_stage_ready,

    input s_read_valid,
    input [$clog2(ENTRIES)-1:0] s_read_entry,
    input s_read_beat,
    output m_read_valid,
    output [`KMR_BEAT_W-1:0] m_read_data,
    output m_read_poison
);

  localparam ENTRY_W = $clog2(ENTRIES);
  localparam ADDRESS_W = ENTRY_W + 1;
  localparam BANK_W = $clog2(BANKS);
  localparam ROW_W = ADDRESS_W - BANK_W;
  localparam ROWS = 2 * ENTRIES / BANKS;
  localparam WORD_W = `KMR_BEAT_W + 1;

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

  function [STAGE-1:0] reverse;
    input [STAGE-1:0] vector;
    integer index;
    reg [STAGE-1:0] reversed;
    begin
      for (index = 0; index < STAGE; index = index + 1) begin
        reversed[index] = vector[STAGE-1-index];
      end
      reverse = reversed;
    end
  endfunction

  // balanced tree, so the ready path stays short at sixteen slots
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

  // the beat and the low entry bits pick the bank, so the two beats of a line never share one
  wire [ADDRESS_W-1:0] write_address[0:1];
  wire [WORD_W-1:0] write_word[0:1];
  wire [ADDRESS_W-1:0] read_address;
  wire [BANK_W-1:0] read_bank;
  wire keep_first;

  assign write_address[0] = {s_write_entry[0+:ENTRY_W], s_write_beat[0]};
  assign write_address[1] = {s_write_entry[ENTRY_W+:ENTRY_W], s_write_beat[1]};
  assign write_word[0] = {s_write_poison[0], s_write_data[0+:`KMR_BEAT_W]};
  assign write_word[1] = {s_write_poison[1], s_write_data[`KMR_BEAT_W+:`KMR_BEAT_W]};
  assign read_address = {s_read_entry, s_read_beat};
  assign read_bank = read_address[BANK_W-1:0];

  // port 1 wins when both ports write one beat in the same cycle
  assign keep_first = s_write_valid[0] & ~(s_write_valid[1] & (write_address[0] == write_address[1]));

  // staging
  reg [STAGE-1:0] stage_valid_reg;
  reg [STAGE-1:0] stage_valid_next;
  wire [STAGE*ADDRESS_W-1:0] stage_addresses;
  wire [STAGE*WORD_W-1:0] stage_words;
  reg stage_ready_reg;
  reg stage_ready_next;

  // lowest staged slot of every bank, chosen a cycle ahead to keep the search off the bank address path
  reg [BANKS*STAGE-1:0] pick_reg;
  reg [BANKS*STAGE-1:0] pick_next;

  reg [STAGE-1:0] lowest_free_reg;
  reg [STAGE-1:0] lowest_free_next;
  reg [STAGE-1:0] highest_free_reg;
  reg [STAGE-1:0] highest_free_next;
  wire [STAGE-1:0] allocate_first;
  wire [STAGE-1:0] allocate_second;
  wire [STAGE-1:0] supersede;
  wire [BANKS-1:0] drain_here;
  wire [BANKS-1:0] read_here;
  reg [STAGE-1:0] drained;

  // port 0 takes the lowest free slot and port 1 the highest, distinct while two are free
  assign allocate_first  = lowest_free_reg & {STAGE{keep_first}};
  assign allocate_second = highest_free_reg & {STAGE{s_write_valid[1]}};

  // one register pair per slot, so no array of staged words is inferred as a memory
  genvar slot;
  generate
    for (slot = 0; slot < STAGE; slot = slot + 1) begin : g_slot
      reg [ADDRESS_W-1:0] address_reg;
      reg [WORD_W-1:0] word_reg;

      always @(posedge clk) begin
        if (allocate_second[slot]) begin
          address_reg <= write_address[1];
          word_reg <= write_word[1];
        end else if (allocate_first[slot]) begin
          address_reg <= write_address[0];
          word_reg <= write_word[0];
        end
      end

      assign stage_addresses[slot*ADDRESS_W+:ADDRESS_W] = address_reg;
      assign stage_words[slot*WORD_W+:WORD_W] = word_reg;

      // a new write replaces the staged copy of its beat
      assign supersede[slot] = stage_valid_reg[slot]
          & ((s_write_valid[0] & (address_reg == write_address[0]))
          | (s_write_valid[1] & (address_reg == write_address[1])));
    end
  endgenerate

  always @* begin : b_stage_next
    integer bank_index;
    integer index;
    reg [STAGE-1:0] in_bank_after;
    reg [STAGE-1:0] free_estimate;

    drained = {STAGE{1'b0}};
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      drained = drained | (pick_reg[bank_index*STAGE+:STAGE] & stage_valid_reg & {STAGE{~read_here[bank_index]}});
    end
    stage_valid_next = (stage_valid_reg & ~drained & ~supersede) | allocate_first | allocate_second;

    // slots freed now are offered from the next cycle, which keeps the compares off the free search
    free_estimate = ~(stage_valid_reg | (lowest_free_reg & {STAGE{s_write_valid[0]}}) | allocate_second);
    lowest_free_next = lowest_one(free_estimate);
    highest_free_next = reverse(lowest_one(reverse(free_estimate)));
    stage_ready_next = at_least_two(free_estimate);

    // the pick skips the check of both ports writing one beat, so a slot it names drains only while valid
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      for (index = 0; index < STAGE; index = index + 1) begin
        in_bank_after[index] = (stage_valid_reg[index] & ~drained[index] & ~supersede[index]
            & (stage_addresses[index*ADDRESS_W+:BANK_W] == bank_index[BANK_W-1:0]))
            | (lowest_free_reg[index] & s_write_valid[0] & (write_address[0][BANK_W-1:0] == bank_index[BANK_W-1:0]))
            | (allocate_second[index] & (write_address[1][BANK_W-1:0] == bank_index[BANK_W-1:0]));
      end
      pick_next[bank_index*STAGE+:STAGE] = lowest_one(in_bank_after);
    end
  end

  // ready is set in reset because staging is empty then, and the parent masks it during reset
  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg <= {STAGE{1'b0}};
      pick_reg <= {BANKS * STAGE{1'b0}};
      lowest_free_reg <= {{(STAGE - 1) {1'b0}}, 1'b1};
      highest_free_reg <= {1'b1, {(STAGE - 1) {1'b0}}};
      stage_ready_reg <= 1'b1;
    end else begin
      stage_valid_reg <= stage_valid_next;
      pick_reg <= pick_next;
      lowest_free_reg <= lowest_free_next;
      highest_free_reg <= highest_free_next;
      stage_ready_reg <= stage_ready_next;
    end
  end

  assign m_stage_ready = stage_ready_reg;

  // banks
  wire [BANKS*WORD_W-1:0] bank_words;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_W-1:0] THIS_BANK = bank;

      reg  [ ROW_W-1:0] drain_row;
      reg  [WORD_W-1:0] drain_word;
      wire [ STAGE-1:0] pick;
      wire [ ROW_W-1:0] row;

      assign pick = pick_reg[bank*STAGE+:STAGE] & stage_valid_reg;

      always @* begin : b_drain
        integer index;

        drain_row  = {ROW_W{1'b0}};
        drain_word = {WORD_W{1'b0}};
        for (index = 0; index < STAGE; index = index + 1) begin
          drain_row = drain_row
              | (stage_addresses[index*ADDRESS_W+BANK_W+:ROW_W] & {ROW_W{pick[index]}});
          drain_word = drain_word | (stage_words[index*WORD_W+:WORD_W] & {WORD_W{pick[index]}});
        end
      end

      assign read_here[bank] = s_read_valid & (read_bank == THIS_BANK);
      assign drain_here[bank] = |pick & ~read_here[bank];
      assign row = read_here[bank] ? read_address[ADDRESS_W-1:BANK_W] : drain_row;

      // Poison sits in its own narrow array so that the data maps to whole macros. It is written at
      // the staged row alone, because a write address muxed with the read address put the input
      // read entry through the write decode of every poison flop.
      kmr_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(`KMR_BEAT_W)
      ) u_data (
          .clk(clk),
          .rst(rst),
          .s_read(read_here[bank]),
          .s_write(drain_here[bank]),
          .s_address(row),
          .s_write_data(drain_word[`KMR_BEAT_W-1:0]),
          .m_read_data(bank_words[bank*WORD_W+:`KMR_BEAT_W])
      );

      kmr_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(1)
      ) u_poison (
          .clk(clk),
          .rst(rst),
          .s_read(read_here[bank]),
          .s_read_address(read_address[ADDRESS_W-1:BANK_W]),
          .m_read_data(bank_words[bank*WORD_W+`KMR_BEAT_W]),
          .s_write(drain_here[bank]),
          .s_write_address(drain_row),
          .s_write_data(drain_word[`KMR_BEAT_W])
      );
    end
  endgenerate

  // read: staging compare, then bank or staged word
  reg [STAGE-1:0] forward;
  reg read_valid_reg;
  reg [BANK_W-1:0] read_bank_reg;
  reg [STAGE-1:0] read_forward_reg;
  reg [WORD_W-1:0] forward_word;
  reg [WORD_W-1:0] read_word;

  always @* begin : b_compare
    integer index;

    for (index = 0; index < STAGE; index = index + 1) begin
      forward[index] = stage_valid_reg[index]
          & (stage_addresses[index*ADDRESS_W+:ADDRESS_W] == read_address);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= s_read_valid;
    end
    read_bank_reg <= read_bank;
    read_forward_reg <= forward;
  end

  always @* begin : b_forward_word
    integer index;

    forward_word = {WORD_W{1'b0}};
    for (index = 0; index < STAGE; index = index + 1) begin
      forward_word = forward_word
          | (stage_words[index*WORD_W+:WORD_W] & {WORD_W{read_forward_reg[index]}});
    end
    read_word = |read_forward_reg ? forward_word : bank_words[read_bank_reg*WORD_W+:WORD_W];
  end

  // result
  reg result_valid_reg;
  reg [WORD_W-1:0] result_word_reg;

  always @(posedge clk) begin
    if (rst) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= read_valid_reg;
    end
    result_word_reg <= read_word;
  end

  assign m_read_valid  = result_valid_reg;
  assign m_read_data   = result_word_reg[`KMR_BEAT_W-1:0];
  assign m_read_poison = result_word_reg[`KMR_BEAT_W];

endmodule
