`include "kmr_defs.vh"

module tb_dbuf_bench #(
    parameter int ENTRIES = `KMR_DBUF_ENGINE_LINES
) (
    output bit done
);

  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int ADDRESSES = 2 * ENTRIES;
  localparam int BEAT_W = `KMR_BEAT_W;
  localparam int LATENCY = 2;
  localparam int WRITE_WAIT_LIMIT = 500;
  localparam longint WATCHDOG_CYCLES = 2000000;

  typedef logic [BEAT_W:0] word_t;
  typedef struct {
    longint cycle;
    int address;
    bit known;
    word_t word;
  } read_t;

  logic clk;
  logic rst;
  logic [1:0] write_valid;
  logic write_ready;
  logic [2*ENTRY_W-1:0] write_entry;
  logic [1:0] write_beat;
  logic [2*BEAT_W-1:0] write_data;
  logic [1:0] write_poison;
  logic [1:0] read_valid;
  logic [2*ENTRY_W-1:0] read_entry;
  logic [1:0] read_beat;
  logic [1:0] read_result_valid;
  logic [2*BEAT_W-1:0] read_data;
  logic [1:0] read_poison;

  kmr_dbuf #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_write_valid(write_valid),
      .s_write_ready(write_ready),
      .s_write_entry(write_entry),
      .s_write_beat(write_beat),
      .s_write_data(write_data),
      .s_write_poison(write_poison),
      .s_read_valid(read_valid),
      .s_read_entry(read_entry),
      .s_read_beat(read_beat),
      .m_read_valid(read_result_valid),
      .m_read_data(read_data),
      .m_read_poison(read_poison)
  );

  initial clk = 0;
  always #2 clk = ~clk;

  // model
  word_t model[ADDRESSES];
  bit known[ADDRESSES];
  read_t read_queue[2][$];
  int recent[$];
  longint cycle;
  longint reads_returned;
  longint reads_checked;
  longint writes_accepted;
  longint ready_low;
  int peak_staging;
  int write_wait;

  // pending writes, held until accepted
  logic [1:0] next_valid;
  int next_address[2];
  word_t next_word[2];

  task automatic fail(input string reason);
    $display("TEST FAILED: %0d lines, cycle %0d: %s", ENTRIES, cycle, reason);
    $fatal(1);
  endtask

  function automatic word_t random_word();
    word_t word;
    for (int chunk = 0; chunk < BEAT_W / 32; chunk++) word[chunk*32+:32] = $urandom();
    word[BEAT_W] = $urandom_range(7) == 0;
    return word;
  endfunction

  task automatic check_port(input int port);
    read_t expected;
    if (read_queue[port].size() > 0 && read_queue[port][0].cycle + longint'(LATENCY) == cycle) begin
      expected = read_queue[port].pop_front();
      if (read_result_valid[port] !== 1'b1)
        fail($sformatf("port %0d read issued at %0d did not return", port, expected.cycle));
      if (expected.known) begin
        reads_checked++;
        if ({read_poison[port], read_data[port*BEAT_W+:BEAT_W]} !== expected.word) begin
          fail($sformatf(
               "port %0d read of entry %0d beat %0d: poison %b data %h, expected poison %b data %h",
               port,
               expected.address / 2,
               expected.address % 2,
               read_poison[port],
               read_data[port*BEAT_W+:BEAT_W],
               expected.word[BEAT_W],
               expected.word[BEAT_W-1:0]
               ));
        end
      end
    end else if (read_result_valid[port] !== 1'b0) begin
      fail($sformatf("port %0d result without a read", port));
    end
  endtask

  // one cycle: check results, drive inputs, update the model
  task automatic step(input logic do_reset, input logic [1:0] do_read, input int read_address[2]);
    int occupancy;
    @(negedge clk);
    cycle++;
    check_port(0);
    check_port(1);
    reads_returned += longint'(read_result_valid[0]) + longint'(read_result_valid[1]);
    occupancy = $countones(dut.g_copy[0].u_copy.stage_valid_reg);
    if (occupancy > peak_staging) peak_staging = occupancy;
    occupancy = $countones(dut.g_copy[1].u_copy.stage_valid_reg);
    if (occupancy > peak_staging) peak_staging = occupancy;

    rst = do_reset;
    read_valid = do_read;
    for (int port = 0; port < 2; port++) begin
      read_entry[port*ENTRY_W+:ENTRY_W] = ENTRY_W'(read_address[port] / 2);
      read_beat[port] = read_address[port][0];
      write_valid[port] = next_valid[port];
      write_entry[port*ENTRY_W+:ENTRY_W] = ENTRY_W'(next_address[port] / 2);
      write_beat[port] = next_address[port][0];
      write_data[port*BEAT_W+:BEAT_W] = next_word[port][BEAT_W-1:0];
      write_poison[port] = next_word[port][BEAT_W];
    end

    // ready depends on reset, so it is sampled once the new inputs have settled
    #1;

    if (do_reset) begin
      // staged writes are lost in reset, so nothing is known afterwards
      for (int address = 0; address < ADDRESSES; address++) known[address] = 0;
      read_queue[0].delete();
      read_queue[1].delete();
      recent.delete();
      next_valid = '0;
      write_wait = 0;
      return;
    end

    // a read sees the writes accepted before its cycle
    for (int port = 0; port < 2; port++) begin
      if (do_read[port]) begin
        read_t expected;
        expected.cycle = cycle;
        expected.address = read_address[port];
        expected.known = known[read_address[port]];
        expected.word = model[read_address[port]];
        read_queue[port].push_back(expected);
      end
    end

    if (!write_ready) ready_low++;
    if (next_valid != '0 && !write_ready && ++write_wait > WRITE_WAIT_LIMIT)
      fail("write not accepted in time");
    if (next_valid != '0 && write_ready) begin
      // port 1 is applied last, so it keeps a beat that both ports write
      for (int port = 0; port < 2; port++) begin
        if (next_valid[port]) begin
          model[next_address[port]] = next_word[port];
          known[next_address[port]] = 1;
          recent.push_back(next_address[port]);
          if (recent.size() > 8) void'(recent.pop_front());
          writes_accepted++;
        end
      end
      next_valid = '0;
      write_wait = 0;
    end
  endtask

  // hammer puts every write in bank 0 of both copies
  function automatic int pick_write(input bit hammer);
    if (hammer) return 4 * $urandom_range(ADDRESSES / 4 - 1);
    return $urandom_range(ADDRESSES - 1);
  endfunction

  function automatic int pick_read(input int recent_percent);
    if (recent.size() > 0 && $urandom_range(99) < recent_percent) begin
      // the newest writes are the likeliest still to be staged
      return recent[recent.size()-1-$urandom_range(recent.size()>3?3 : recent.size()-1)];
    end
    return $urandom_range(ADDRESSES - 1);
  endfunction

  task automatic offer_writes(input int write_percent, input bit hammer);
    for (int port = 0; port < 2; port++) begin
      if (!next_valid[port] && $urandom_range(99) < write_percent) begin
        next_valid[port] = 1;
        next_address[port] = pick_write(hammer);
        next_word[port] = random_word();
      end
    end

    // now and then both ports write one beat
    if (next_valid == 2'b11 && $urandom_range(31) == 0) next_address[0] = next_address[1];
  endtask

  task automatic traffic(input int cycles, input int read_percent, input int write_percent,
                         input int recent_percent, input bit hammer);
    repeat (cycles) begin
      logic [1:0] do_read;
      int address[2];
      for (int port = 0; port < 2; port++) begin
        do_read[port] = $urandom_range(99) < read_percent;
        address[port] = pick_read(recent_percent);
      end
      offer_writes(write_percent, hammer);
      step(0, do_read, address);
    end
  endtask

  task automatic idle(input int cycles);
    int none[2];
    none = '{0, 0};
    repeat (cycles) step(0, 2'b00, none);
  endtask

  // every beat written once, two per cycle
  task automatic fill();
    int none[2];
    none = '{0, 0};
    for (int address = 0; address < ADDRESSES; address += 2) begin
      next_valid = 2'b11;
      next_address[0] = address;
      next_address[1] = address + 1;
      next_word[0] = random_word();
      next_word[1] = random_word();
      do step(0, 2'b00, none); while (next_valid != '0);
    end
  endtask

  task automatic reset_cycles(input int cycles);
    repeat (cycles) begin
      int address[2];
      address = '{$urandom_range(ADDRESSES - 1), $urandom_range(ADDRESSES - 1)};
      next_valid = 2'($urandom_range(3));
      next_address[0] = $urandom_range(ADDRESSES - 1);
      next_address[1] = $urandom_range(ADDRESSES - 1);
      step(1, 2'($urandom_range(3)), address);
    end
  endtask

  // full rate: two reads every cycle and two writes offered every cycle
  task automatic rate_run(input int cycles);
    longint reads_start;
    longint writes_start;
    longint low_start;
    idle(LATENCY);
    reads_start = reads_returned;
    writes_start = writes_accepted;
    low_start = ready_low;
    traffic(cycles, 100, 100, 20, 0);
    next_valid = '0;
    idle(LATENCY);
    $display("MEASURED dbuf%0d_read_beats_per_cycle %0.3f", ENTRIES,
             real'(reads_returned - reads_start) / cycles);
    $display("MEASURED dbuf%0d_write_beats_per_cycle %0.4f", ENTRIES,
             real'(writes_accepted - writes_start) / cycles);
    $display("MEASURED dbuf%0d_write_ready_low_share %0.5f", ENTRIES,
             real'(ready_low - low_start) / cycles);
    $display("MEASURED dbuf%0d_peak_staging %0d", ENTRIES, peak_staging);
    if (reads_returned - reads_start != 2 * longint'(cycles))
      fail("reads fell below two per cycle");
  endtask

  initial begin
    string mode;
    int cycles;
    int first[2];
    cycle = 0;
    reads_returned = 0;
    reads_checked = 0;
    writes_accepted = 0;
    ready_low = 0;
    peak_staging = 0;
    write_wait = 0;
    next_valid = '0;
    next_address = '{0, 0};
    next_word[0] = '0;
    next_word[1] = '0;
    rst = 1;
    write_valid = '0;
    write_entry = '0;
    write_beat = '0;
    write_data = '0;
    write_poison = '0;
    read_valid = '0;
    read_entry = '0;
    read_beat = '0;
    for (int address = 0; address < ADDRESSES; address++) known[address] = 0;
    done = 0;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;

    reset_cycles(4);
    case (mode)
      "random": begin
        fill();
        traffic(cycles, 80, 70, 30, 0);
      end
      "raw": begin
        traffic(cycles, 100, 100, 90, 0);
      end
      "hammer": begin
        fill();
        traffic(cycles / 2, 100, 100, 50, 1);
        traffic(cycles / 2, 100, 100, 50, 0);
        if (ready_low == 0) fail("staging never filled under one-bank writes");
      end
      "reset": begin
        for (int round = 0; round < 10; round++) begin
          fill();
          traffic(cycles / 10, 90, 90, 40, round % 3 == 2);
          reset_cycles(1 + $urandom_range(3));

          // first cycle after reset: both ports write and both read, then read the new beats
          next_valid = 2'b11;
          next_address[0] = pick_write(0);
          next_address[1] = next_address[0] ^ 1;
          next_word[0] = random_word();
          next_word[1] = random_word();
          first = '{next_address[0], next_address[1]};
          step(0, 2'b11, first);
          if (next_valid != '0) fail("write not accepted in the first cycle after reset");
          step(0, 2'b11, first);
        end
      end
      "rate": begin
        fill();
        rate_run(cycles);
      end
      default: fail($sformatf("unknown mode %s", mode));
    endcase
    next_valid = '0;
    idle(LATENCY + 1);
    if (read_queue[0].size() != 0 || read_queue[1].size() != 0) fail("reads still outstanding");
    if (reads_checked == 0) fail("no read was checked");
    $display(
        "%0d lines: %0d reads returned, %0d checked, %0d writes, %0d cycles with ready low, peak staging %0d",
        ENTRIES, reads_returned, reads_checked, writes_accepted, ready_low, peak_staging);
    done = 1;
  end

  initial begin
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: %0d lines, watchdog after %0d cycles", ENTRIES, cycle);
        $fatal(1);
      end
    end
  end

endmodule
