module tb_set_array_unit #(
    parameter string NAME = "sf",
    parameter int WAYS = 20,
    parameter int DATA_W = 37,
    parameter int SETS = 2048,
    parameter int BANKS = 8
) (
    input  logic clk,
    output logic done
);

  localparam int CHECK_W = 7;
  localparam int ENTRY_W = DATA_W + CHECK_W;
  localparam int LINE_W = WAYS * ENTRY_W;
  localparam int DATA_LINE_W = WAYS * DATA_W;
  localparam int SET_W = $clog2(SETS);
  localparam int ROWS = SETS / BANKS;
  localparam int LATENCY = 3;
  localparam int WRITE_WAIT_LIMIT = 500;
  localparam int WAY_W = $clog2(WAYS);
  localparam int BIT_W = $clog2(ENTRY_W);

  typedef logic [DATA_LINE_W-1:0] line_t;
  typedef struct {
    longint cycle;
    int set;
    line_t data;
    logic [WAYS-1:0] corrected;
    logic [WAYS-1:0] uncorrectable;
  } read_t;

  // dut
  logic rst;
  logic init_done;
  logic lookup_valid;
  logic [SET_W-1:0] lookup_set;
  logic lookup_result_valid;
  line_t lookup_data;
  logic [WAYS-1:0] lookup_corrected;
  logic [WAYS-1:0] lookup_uncorrectable;
  logic update_valid;
  logic [SET_W-1:0] update_set;
  logic update_result_valid;
  line_t update_data;
  logic [WAYS-1:0] update_corrected;
  logic [WAYS-1:0] update_uncorrectable;
  logic write_valid;
  logic write_ready;
  logic [SET_W-1:0] write_set;
  line_t write_data;
  logic write_inject;
  logic [WAY_W-1:0] write_inject_way;
  logic [BIT_W-1:0] write_inject_bit;
  logic write_inject_double;
  logic [BANKS-1:0] bank_pending;

  kmr_set_array #(
      .WAYS  (WAYS),
      .DATA_W(DATA_W),
      .SETS  (SETS),
      .BANKS (BANKS)
  ) dut (
      .clk(clk),
      .rst(rst),
      .m_init_done(init_done),
      .s_lookup_valid(lookup_valid),
      .s_lookup_set(lookup_set),
      .m_lookup_valid(lookup_result_valid),
      .m_lookup_data(lookup_data),
      .m_lookup_corrected(lookup_corrected),
      .m_lookup_uncorrectable(lookup_uncorrectable),
      .s_update_valid(update_valid),
      .s_update_set(update_set),
      .m_update_valid(update_result_valid),
      .m_update_data(update_data),
      .m_update_corrected(update_corrected),
      .m_update_uncorrectable(update_uncorrectable),
      .s_write_valid(write_valid),
      .s_write_ready(write_ready),
      .s_write_set(write_set),
      .s_write_data(write_data),
      .s_write_inject(write_inject),
      .s_write_inject_way(write_inject_way),
      .s_write_inject_bit(write_inject_bit),
      .s_write_inject_double(write_inject_double),
      .m_bank_pending(bank_pending)
  );

  // model state, with the flipped stored bits of each injected way
  line_t model[int];
  int flips[int];
  logic [ENTRY_W-1:0] flip_masks[int];
  read_t lookup_queue[$];
  read_t update_queue[$];
  int recent_sets[$];
  int hot_sets[8];
  longint cycle;
  longint lookups_returned;
  longint updates_returned;
  longint writes_accepted;
  longint write_stalls;
  int injected_single;
  int write_wait;
  int back_to_back;
  longint last_write_cycle;
  int last_write_set;
  int injected_double;

  // pending write, held until accepted, and the error it carries
  logic next_write_valid;
  int next_write_set;
  line_t next_write_data;
  logic next_write_inject;
  int next_write_inject_way;
  int next_write_inject_bit;
  logic next_write_inject_double;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s cycle %0d: %s", NAME, cycle, reason);
    $fatal(1);
  endtask

  function automatic line_t random_line();
    line_t line;
    /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
      logic [63:0] value;
      value = {$urandom(), $urandom()};
      // some ways stay empty, as in a real set
      if ($urandom_range(3) == 0) value = '0;
      line[way*DATA_W+:DATA_W] = value[DATA_W-1:0];
    end
    return line;
  endfunction

  function automatic int bank_of(input int set);
    return set % BANKS;
  endfunction

  // a quarter of picks land on eight sets in two banks, so banks collide and sets stay staged
  function automatic int pick_set();
    int choice;
    choice = $urandom_range(99);
    if (choice < 25) return hot_sets[$urandom_range(7)];
    if (choice < 45 && recent_sets.size() > 0)
      return recent_sets[$urandom_range(recent_sets.size()-1)];
    return $urandom_range(SETS - 1);
  endfunction

  function automatic read_t expect_read(input int set);
    read_t expected;
    expected.cycle = cycle;
    expected.set   = set;
    expected.data  = model.exists(set) ? model[set] : '0;
    /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
      int count;
      count = flips.exists(set * WAYS + way) ? flips[set*WAYS+way] : 0;
      expected.corrected[way] = count == 1;
      expected.uncorrectable[way] = count == 2;

      // a double error reads back raw, which places the flipped data bits
      if (count == 2) expected.data[way*DATA_W+:DATA_W] ^= flip_masks[set*WAYS+way][DATA_W-1:0];
    end
    return expected;
  endfunction

  task automatic check_result(input string port, input logic valid, input line_t data,
                              input logic [WAYS-1:0] corrected,
                              input logic [WAYS-1:0] uncorrectable, ref read_t queue[$]);
    read_t expected;
    if (queue.size() > 0 && queue[0].cycle + longint'(LATENCY) == cycle) begin
      expected = queue.pop_front();
      if (valid !== 1'b1)
        fail($sformatf(
             "%s read of set %0d issued at %0d did not return", port, expected.set, expected.cycle
             ));
      if (corrected !== expected.corrected || uncorrectable !== expected.uncorrectable) begin
        fail($sformatf(
             "%s read of set %0d: flags ce %h ue %h, expected ce %h ue %h",
             port,
             expected.set,
             corrected,
             uncorrectable,
             expected.corrected,
             expected.uncorrectable
             ));
      end
      /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
        if (data[way*DATA_W+:DATA_W] !== expected.data[way*DATA_W+:DATA_W]) begin
          fail($sformatf(
               "%s read of set %0d way %0d: data %h, expected %h",
               port,
               expected.set,
               way,
               data[way*DATA_W+:DATA_W],
               expected.data[way*DATA_W+:DATA_W]
               ));
        end
      end
    end else if (valid !== 1'b0) begin
      fail($sformatf("%s result without a read", port));
    end
  endtask

  // flipped stored bits of an error on bit `first`, with its upper neighbour when double
  function automatic logic [ENTRY_W-1:0] flip_mask(input int first, input bit double_flip);
    logic [ENTRY_W-1:0] mask;
    mask = '0;
    mask[first] = 1;
    if (double_flip) mask[(first+1)%ENTRY_W] = 1;
    return mask;
  endfunction

  function automatic void set_inject(input int way, input int first, input bit double_flip);
    next_write_inject = 1;
    next_write_inject_way = way;
    next_write_inject_bit = first;
    next_write_inject_double = double_flip;
  endfunction

  // one cycle: check results, drive inputs, update the model
  task automatic step(input logic do_reset, input logic do_lookup, input int lookup_index,
                      input logic do_update, input int update_index);
    @(negedge clk);
    cycle++;
    check_result("lookup", lookup_result_valid, lookup_data, lookup_corrected, lookup_uncorrectable,
                 lookup_queue);
    check_result("update", update_result_valid, update_data, update_corrected, update_uncorrectable,
                 update_queue);
    lookups_returned += lookup_result_valid;
    updates_returned += update_result_valid;

    rst = do_reset;
    lookup_valid = do_lookup;
    lookup_set = lookup_index[SET_W-1:0];
    update_valid = do_update;
    update_set = update_index[SET_W-1:0];
    write_valid = next_write_valid;
    write_set = next_write_set[SET_W-1:0];
    write_data = next_write_data;
    write_inject = next_write_inject;
    write_inject_way = WAY_W'(next_write_inject_way);
    write_inject_bit = BIT_W'(next_write_inject_bit);
    write_inject_double = next_write_inject_double;

    // ready depends on reset, so it is sampled once the new inputs have settled
    #1;

    if (do_reset) begin
      model.delete();
      flips.delete();
      flip_masks.delete();
      lookup_queue.delete();
      update_queue.delete();
      recent_sets.delete();
      next_write_valid = 0;
      write_wait = 0;
      return;
    end

    // a read sees the writes accepted before its cycle
    if (do_lookup && last_write_cycle == cycle && lookup_index == last_write_set) back_to_back++;
    if (do_lookup) lookup_queue.push_back(expect_read(lookup_index));
    if (do_update) update_queue.push_back(expect_read(update_index));

    if (next_write_valid && write_ready) begin
      model[next_write_set] = next_write_data;
      for (int way = 0; way < WAYS; way++) flips.delete(next_write_set * WAYS + way);
      if (next_write_inject) begin
        int key;
        key = next_write_set * WAYS + next_write_inject_way;
        flips[key] = next_write_inject_double ? 2 : 1;
        flip_masks[key] = flip_mask(next_write_inject_bit, next_write_inject_double);
        if (next_write_inject_double) injected_double++;
        else injected_single++;
      end
      next_write_inject = 0;
      recent_sets.push_back(next_write_set);
      if (recent_sets.size() > 4) void'(recent_sets.pop_front());
      writes_accepted++;
      last_write_cycle = cycle + 1;
      last_write_set = next_write_set;
      next_write_valid = 0;
      write_wait = 0;
    end else if (next_write_valid) begin
      write_stalls++;
      if (++write_wait > WRITE_WAIT_LIMIT) fail("write not accepted in time");
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step(0, 0, 0, 0, 0);
  endtask

  task automatic offer_write(input int set);
    if (!next_write_valid) begin
      next_write_valid  = 1;
      next_write_set    = set;
      next_write_data   = random_line();
      next_write_inject = 0;
    end
  endtask

  task automatic wait_drained();
    int limit;
    limit = 0;

    // an accepted write shows in bank_pending from the next cycle
    idle(1);
    while (next_write_valid || bank_pending != '0) begin
      idle(1);
      if (++limit > 1000) fail("staging did not drain");
    end
  endtask

  // reset, then the sweep must take exactly one cycle per row
  task automatic reset_and_init(input int cycles);
    int sweep;
    repeat (cycles) begin
      // inputs toggle during reset and must be ignored
      next_write_valid = 1'($urandom_range(1));
      next_write_set   = $urandom_range(SETS - 1);
      next_write_data  = random_line();
      next_write_inject = 1'($urandom_range(1));
      step(1, 1'($urandom_range(1)), $urandom_range(SETS - 1), 0, 0);
    end
    next_write_valid = 0;
    next_write_inject = 0;
    sweep = 0;
    do begin
      idle(1);
      if (write_ready && !init_done) fail("write ready during the initialization sweep");
      sweep++;
    end while (!init_done && sweep <= ROWS + 1);
    if (sweep != ROWS + 1) fail($sformatf("sweep took %0d cycles, expected %0d", sweep - 1, ROWS));
  endtask

  task automatic random_traffic(input int cycles, input int inject_period, input int lookup_percent,
                                input int update_percent, input int write_percent);
    repeat (cycles) begin
      logic do_lookup;
      logic do_update;
      int   lookup_index;
      int   update_index;
      do_lookup = $urandom_range(99) < lookup_percent;
      do_update = $urandom_range(99) < update_percent;
      lookup_index = pick_set();
      update_index = pick_set();

      // the set written in the previous cycle, or the one whose write is offered now
      if (last_write_cycle == cycle + 1 && $urandom_range(4) == 0) lookup_index = last_write_set;
      else if (next_write_valid && $urandom_range(9) == 0) lookup_index = next_write_set;
      if (do_lookup && bank_of(update_index) == bank_of(lookup_index))
        update_index = update_index ^ 1;
      if (!next_write_valid && $urandom_range(99) < write_percent) begin
        offer_write(pick_set());
        if (inject_period > 0 && $urandom_range(inject_period - 1) == 0)
          set_inject($urandom_range(WAYS - 1), $urandom_range(ENTRY_W - 1), 1'($urandom_range(1)));
      end
      step(0, do_lookup, lookup_index, do_update, update_index);
    end
  endtask

  // a single and a double error carried by writes, each read on both ports from staging and from
  // the bank, then cleared by a clean write; the double wraps from the top check bit to bit 0 in
  // every fourth round
  task automatic directed_injection();
    /*verilator unroll_disable*/ for (int round = 0; round < 16; round++) begin
      int set;
      int way;
      int first;
      set = round < 8 ? hot_sets[round] : $urandom_range(SETS - 1);
      /*verilator unroll_disable*/ for (int count = 1; count <= 2; count++) begin
        way = $urandom_range(WAYS - 1);
        first = count == 2 && round % 4 == 0 ? ENTRY_W - 1 : $urandom_range(ENTRY_W - 1);
        offer_write(set);
        set_inject(way, first, count == 2);
        step(0, 0, 0, 0, 0);
        step(0, 1, set, 0, 0);
        wait_drained();
        if (!flips.exists(set * WAYS + way)) fail("injected write not taken");
        step(0, 1, set, 1, set ^ 1);
        step(0, 0, 0, 1, set);
        idle(LATENCY);
      end
      offer_write(set);
      idle(1);
      step(0, 1, set, 0, 0);
      wait_drained();
      step(0, 1, set, 1, set ^ 1);
      idle(LATENCY);
    end
  endtask

  // lookups every cycle, updates in another bank, writes offered every cycle
  task automatic rate_run(input int cycles, input int write_percent, input string load);
    longint lookups_start;
    longint updates_start;
    longint writes_start;
    longint stalls_start;
    idle(LATENCY);
    lookups_start = lookups_returned;
    updates_start = updates_returned;
    writes_start  = writes_accepted;
    stalls_start  = write_stalls;
    repeat (cycles) begin
      int lookup_index;
      int update_index;
      lookup_index = $urandom_range(SETS - 1);
      update_index = $urandom_range(SETS - 1);
      if (bank_of(update_index) == bank_of(lookup_index)) update_index = update_index ^ 1;
      if ($urandom_range(99) < write_percent) offer_write($urandom_range(SETS - 1));
      step(0, 1, lookup_index, 1, update_index);
    end
    next_write_valid = 0;
    idle(LATENCY);
    $display("MEASURED set_array_%s_%s_lookups_per_cycle %0.3f", NAME, load,
             real'(lookups_returned - lookups_start) / cycles);
    $display("MEASURED set_array_%s_%s_updates_per_cycle %0.3f", NAME, load,
             real'(updates_returned - updates_start) / cycles);
    $display("MEASURED set_array_%s_%s_writes_per_cycle %0.3f", NAME, load,
             real'(writes_accepted - writes_start) / cycles);
    $display("MEASURED set_array_%s_%s_write_stall_share %0.4f", NAME, load,
             real'(write_stalls - stalls_start) / cycles);
    if (lookups_returned - lookups_start != longint'(cycles))
      fail("lookups fell below one per cycle");
  endtask

  initial begin
    string mode;
    int cycles;
    done = 0;
    cycle = 0;
    rst = 1;
    lookup_valid = 0;
    lookup_set = '0;
    update_valid = 0;
    update_set = '0;
    write_valid = 0;
    write_set = '0;
    write_data = '0;
    next_write_valid = 0;
    next_write_set = 0;
    next_write_data = '0;
    next_write_inject = 0;
    next_write_inject_way = 0;
    next_write_inject_bit = 0;
    next_write_inject_double = 0;
    lookups_returned = 0;
    updates_returned = 0;
    writes_accepted = 0;
    write_stalls = 0;
    injected_single = 0;
    write_wait = 0;
    back_to_back = 0;
    last_write_cycle = -1;
    last_write_set = 0;
    injected_double = 0;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;

    // hot sets in banks 0 and 1
    /*verilator unroll_disable*/ for (int index = 0; index < 8; index++) begin
      hot_sets[index] = ($urandom_range(SETS / BANKS - 1) * BANKS) + (index % 2);
    end

    reset_and_init(4);
    case (mode)
      "random": begin
        random_traffic(cycles, 0, 85, 50, 60);
        random_traffic(cycles / 4, 0, 30, 20, 95);
        if (back_to_back == 0) fail("no lookup in the cycle after a write of its set");
      end
      "inject": begin
        directed_injection();
        random_traffic(cycles, 20, 85, 50, 60);
        if (injected_single < 20 || injected_double < 20)
          fail($sformatf("only %0d single and %0d double errors written", injected_single,
                         injected_double));
      end
      "reset": begin
        /*verilator unroll_disable*/ for (int round = 0; round < 8; round++) begin
          random_traffic(cycles / 8, 50, 85, 50, 60);
          reset_and_init(1 + $urandom_range(4));

          // first cycle after the sweep: lookup, update and write together
          offer_write(pick_set());
          step(0, 1, next_write_set, 1, next_write_set ^ 1);
          if (next_write_valid) fail("write not accepted in the first cycle after the sweep");
          step(0, 1, recent_sets[0], 0, 0);
        end
      end
      "rate": begin
        // writes offered every cycle, then in half the cycles
        rate_run(cycles, 100, "full");
        rate_run(cycles, 50, "half");
      end
      default: fail($sformatf("unknown mode %s", mode));
    endcase
    next_write_valid = 0;
    idle(LATENCY + 1);
    if (lookup_queue.size() != 0 || update_queue.size() != 0) fail("reads still outstanding");
    $display(
        "%s: %0d lookups, %0d of them right after a write of their set, %0d updates, %0d writes",
        NAME, lookups_returned, back_to_back, updates_returned, writes_accepted);
    $display("%s: %0d single and %0d double flips", NAME, injected_single, injected_double);
    done = 1;
  end

endmodule
