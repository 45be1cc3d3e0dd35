`include "kmr_defs.vh"

module kmr_sys_env
  import kmr_sys_pkg::*;
  import kmr_ref_pkg::*;
#(
    parameter int SOCKETS = 4
) ();

  localparam int PAIRS = SOCKETS == 2 ? 1 : 6;
  localparam int FLIT_W = `KMR_FLIT_W;
  localparam int REQ_CREDITS = `KMR_CL_REQ_CREDITS;
  localparam int RSP_CREDITS = `KMR_CL_RSP_CREDITS;
  localparam int DAT_CREDITS = `KMR_CL_DAT_CREDITS;
  localparam int RESET_CYCLES = 16;
  localparam int QUIET_CYCLES = 128;

  // a timeout expires up to 512 cycles after its limit, and its containment shows a few cycles later
  localparam int TIMEOUT_SLACK = 512 + 16;

  // TO_REQ after reset and the initialization limit of a link
  localparam int TO_REQ_RESET = 32768;
  localparam int INIT_LIMIT = 65536;

  // A request is taken, and its wait begins, well within the completion bound after it is sent.
  localparam int TAKE_LIMIT = 4000;

  // The clean-up walk reads a set in at most 12 cycles, and so does each clean-up. In a socket
  // without traffic a clean-up waits only for its lookup and its poisoned write, whose response
  // the memory model gives within 30 cycles. The margin covers the 4,096-cycle unit of HOLD.
  localparam int CLEANUP_SET_CYCLES = 12;
  localparam int CLEANUP_WAIT_CYCLES = 200;
  localparam int CLEANUP_MARGIN = 4096;
  localparam int RESULT_FAIL = 1;

  // pair p joins link ka of socket sa (end a) with link kb of socket sb (end b)
  function automatic int pair_a_socket(int p);
    if (SOCKETS == 2) return 0;
    return p < 4 ? p : p - 4;
  endfunction

  function automatic int pair_a_link(int p);
    if (SOCKETS == 2) return 0;
    return p < 4 ? 0 : 1;
  endfunction

  function automatic int pair_b_socket(int p);
    if (SOCKETS == 2) return 1;
    return p < 4 ? (p + 1) % 4 : p - 2;
  endfunction

  function automatic int pair_b_link(int p);
    if (SOCKETS == 2) return 2;
    return p < 4 ? 2 : 1;
  endfunction

  function automatic int pair_of(int s, int k);
    for (int p = 0; p < PAIRS; p++) begin
      if (pair_a_socket(p) == s && pair_a_link(p) == k) return p;
      if (pair_b_socket(p) == s && pair_b_link(p) == k) return p;
    end
    return -1;
  endfunction

  function automatic int side_of(int s, int k);
    for (int p = 0; p < PAIRS; p++) begin
      if (pair_a_socket(p) == s && pair_a_link(p) == k) return 0;
    end
    return 1;
  endfunction

  // link k of socket s reaches socket (s + k + 1) mod 4
  function automatic int link_toward(int s, int other);
    return (other - s + 3) % 4;
  endfunction

  // clock and resets
  logic clk;
  logic system_rst;
  logic [SOCKETS-1:0] lone_rst;
  wire [SOCKETS-1:0] socket_rst = {SOCKETS{system_rst}} | lone_rst;

  initial begin
    clk = 1'b0;
    system_rst = 1'b1;
    lone_rst = '0;
  end

  always #1 clk = ~clk;

  function automatic longint cycle_now();
    return longint'(($time + 1) / 2);
  endfunction

  // link ends
  wire [`KMR_LINKS-1:0] tx_valid[SOCKETS];
  wire [`KMR_LINKS*FLIT_W-1:0] tx_flit[SOCKETS];
  wire [`KMR_LINKS-1:0] rx_valid[SOCKETS];
  wire [`KMR_LINKS*FLIT_W-1:0] rx_flit[SOCKETS];
  wire [`KMR_LINKS-1:0] phy_ready[SOCKETS];
  wire [`KMR_LINKS-1:0] retrain_req[SOCKETS];
  wire [`KMR_LINKS-1:0] retrain_done[SOCKETS];
  wire [`KMR_LINKS-1:0] retrain_ok[SOCKETS];
  wire irq[SOCKETS];

  logic [PAIRS-1:0] phy_a_rst;
  logic [PAIRS-1:0] phy_a_tx_valid;
  logic [PAIRS-1:0][FLIT_W-1:0] phy_a_tx_flit;
  logic [PAIRS-1:0] phy_a_rx_valid;
  logic [PAIRS-1:0][FLIT_W-1:0] phy_a_rx_flit;
  logic [PAIRS-1:0] phy_a_ready;
  logic [PAIRS-1:0] phy_a_retrain_req;
  logic [PAIRS-1:0] phy_a_retrain_done;
  logic [PAIRS-1:0] phy_a_retrain_ok;
  logic [PAIRS-1:0] phy_b_rst;
  logic [PAIRS-1:0] phy_b_tx_valid;
  logic [PAIRS-1:0][FLIT_W-1:0] phy_b_tx_flit;
  logic [PAIRS-1:0] phy_b_rx_valid;
  logic [PAIRS-1:0][FLIT_W-1:0] phy_b_rx_flit;
  logic [PAIRS-1:0] phy_b_ready;
  logic [PAIRS-1:0] phy_b_retrain_req;
  logic [PAIRS-1:0] phy_b_retrain_done;
  logic [PAIRS-1:0] phy_b_retrain_ok;

  for (genvar s = 0; s < SOCKETS; s++) begin : g_socket
    kmr_sys_socket #(
        .SOCKET(s)
    ) u_socket (
        .clk(clk),
        .rst(socket_rst[s]),
        .m_phy_tx_valid(tx_valid[s]),
        .m_phy_tx_flit(tx_flit[s]),
        .s_phy_rx_valid(rx_valid[s]),
        .s_phy_rx_flit(rx_flit[s]),
        .s_phy_ready(phy_ready[s]),
        .m_phy_retrain_req(retrain_req[s]),
        .s_phy_retrain_done(retrain_done[s]),
        .s_phy_retrain_ok(retrain_ok[s]),
        .irq(irq[s])
    );

    // links without a partner see a PHY that never trains
    for (genvar k = 0; k < `KMR_LINKS; k++) begin : g_link
      localparam int P = pair_of(s, k);
      localparam int SIDE = side_of(s, k);
      if (P < 0) begin : g_open
        assign rx_valid[s][k] = 1'b0;
        assign rx_flit[s][k*FLIT_W+:FLIT_W] = '0;
        assign phy_ready[s][k] = 1'b0;
        assign retrain_done[s][k] = 1'b0;
        assign retrain_ok[s][k] = 1'b0;
      end else if (SIDE == 0) begin : g_end_a
        assign rx_valid[s][k] = phy_a_rx_valid[P];
        assign rx_flit[s][k*FLIT_W+:FLIT_W] = phy_a_rx_flit[P];
        assign phy_ready[s][k] = phy_a_ready[P];
        assign retrain_done[s][k] = phy_a_retrain_done[P];
        assign retrain_ok[s][k] = phy_a_retrain_ok[P];
      end else begin : g_end_b
        assign rx_valid[s][k] = phy_b_rx_valid[P];
        assign rx_flit[s][k*FLIT_W+:FLIT_W] = phy_b_rx_flit[P];
        assign phy_ready[s][k] = phy_b_ready[P];
        assign retrain_done[s][k] = phy_b_retrain_done[P];
        assign retrain_ok[s][k] = phy_b_retrain_ok[P];
      end
    end
  end

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    localparam int SA = pair_a_socket(p);
    localparam int KA = pair_a_link(p);
    localparam int SB = pair_b_socket(p);
    localparam int KB = pair_b_link(p);
    assign phy_a_rst[p] = socket_rst[SA];
    assign phy_a_tx_valid[p] = tx_valid[SA][KA];
    assign phy_a_tx_flit[p] = tx_flit[SA][KA*FLIT_W+:FLIT_W];
    assign phy_a_retrain_req[p] = retrain_req[SA][KA];
    assign phy_b_rst[p] = socket_rst[SB];
    assign phy_b_tx_valid[p] = tx_valid[SB][KB];
    assign phy_b_tx_flit[p] = tx_flit[SB][KB*FLIT_W+:FLIT_W];
    assign phy_b_retrain_req[p] = retrain_req[SB][KB];

    kmr_sys_link_monitor #(
        .PAIR(p),
        .A_SOCKET(SA),
        .B_SOCKET(SB)
    ) u_monitor (
        .clk(clk),
        .a_ready(phy_a_ready[p]),
        .b_ready(phy_b_ready[p]),
        .a_tx_valid(phy_a_tx_valid[p]),
        .a_tx_flit(phy_a_tx_flit[p]),
        .b_tx_valid(phy_b_tx_valid[p]),
        .b_tx_flit(phy_b_tx_flit[p]),
        .a_rx_valid(phy_a_rx_valid[p]),
        .a_rx_flit(phy_a_rx_flit[p]),
        .b_rx_valid(phy_b_rx_valid[p]),
        .b_rx_flit(phy_b_rx_flit[p])
    );
  end

  kmr_phy_model #(
      .PAIRS  (PAIRS),
      .LATENCY(8)
  ) u_phy (
      .clk(clk),
      .a_rst(phy_a_rst),
      .a_tx_valid(phy_a_tx_valid),
      .a_tx_flit(phy_a_tx_flit),
      .a_rx_valid(phy_a_rx_valid),
      .a_rx_flit(phy_a_rx_flit),
      .a_ready(phy_a_ready),
      .a_retrain_req(phy_a_retrain_req),
      .a_retrain_done(phy_a_retrain_done),
      .a_retrain_ok(phy_a_retrain_ok),
      .b_rst(phy_b_rst),
      .b_tx_valid(phy_b_tx_valid),
      .b_tx_flit(phy_b_tx_flit),
      .b_rx_valid(phy_b_rx_valid),
      .b_rx_flit(phy_b_rx_flit),
      .b_ready(phy_b_ready),
      .b_retrain_req(phy_b_retrain_req),
      .b_retrain_done(phy_b_retrain_done),
      .b_retrain_ok(phy_b_retrain_ok)
  );

  // configuration written by a test before start_system
  int link_enable[SOCKETS];
  int hold_units;
  int link_timeout;
  int to_core;
  int to_snoop;
  int to_req;
  int scrub;
  bit [CLASSES-1:0] allowed_classes;
  bit [31:0] contain_core_allowed[SOCKETS];
  bit [2:0] contain_link_allowed[SOCKETS];
  longint hang_limit;
  longint max_cycles;
  longint drain_limit;
  bit wait_links_up;
  string test_name;

  // end of the last lone reset of each socket, and its links contained by the request timeout
  longint lone_reset_released[SOCKETS];
  bit [2:0] lone_reset_by_timeout[SOCKETS];

  // progress
  longint last_completions;
  longint last_progress;
  bit running;

  initial begin
    void'(kmr_ref_init());
    void'(kmr_sys_image_pkg::kmr_sys_image_sizes(
        `KMR_SF_SLICE_SETS,
        `KMR_SF_WAYS * `KMR_SF_DATA_W,
        1 << `KMR_DIR_SET_W,
        `KMR_DIR_WAYS,
        `KMR_DIR_DATA_W
    ));
    for (int s = 0; s < SOCKETS; s++) begin
      link_enable[s] = 7;
      for (int k = 0; k < `KMR_LINKS; k++) if (pair_of(s, k) < 0) link_enable[s] &= ~(1 << k);
      contain_core_allowed[s] = '0;
      lone_reset_released[s] = -1;
      lone_reset_by_timeout[s] = '0;
      contain_link_allowed[s] = 3'(~link_enable[s]);
    end
    hold_units = 0;
    link_timeout = -1;
    to_core = 0;
    to_snoop = 0;
    to_req = 0;
    scrub = -1;
    allowed_classes = '0;
    hang_limit  = 20000;
    max_cycles  = 2_000_000;
    drain_limit = 200000;
    wait_links_up = 1'b1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    running = 1'b0;
    last_completions = 0;
    last_progress = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";

    // the completion bound holds unless a test injects a fault or slows its environment
    all_clusters_knob(KNOB_LATENCY_LIMIT, 4000);
  end

  // failure and notes
  function automatic void fail(string text);
    $display("TEST FAILED: %s (cycle %0d)", text, cycle_now());
    $fatal(1);
  endfunction

  function automatic void note(string text);
    $display("%0d: %s", cycle_now(), text);
  endfunction

  function automatic void check_ref(int code, string what);
    if (code != KMR_REF_OK) fail($sformatf("%s: %s", what, kmr_ref_message()));
  endfunction

  task automatic step(int cycles = 1);
    repeat (cycles) @(posedge clk);
  endtask

  // watchdog and hang detection
  function automatic longint total_completions();
    longint total = 0;
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++) total += cluster_status[s][c].completions;
    return total;
  endfunction

  function automatic bit all_idle();
    for (int s = 0; s < SOCKETS; s++) begin
      if (socket_rst[s]) return 1'b0;
      for (int c = 0; c < CLUSTERS; c++)
      if (!cluster_status[s][c].idle || cluster_commands[s][c].size() != 0) return 1'b0;
      for (int p = 0; p < PORTS; p++) if (!memory_status[s][p].idle) return 1'b0;
    end

    // a socket WriteBack or Evict crosses the links after its core has gone quiet
    for (int p = 0; p < PAIRS; p++) begin
      if (link_lost[p]) continue;
      for (int d = 0; d < 2; d++)
      if (link_stats[p][d].new_flits != link_stats[p][d].accepted) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string busy_report();
    string text = "";
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++)
    if (!cluster_status[s][c].idle)
      text = {
        text,
        $sformatf(
            " cluster %0d.%0d (%0d requests outstanding, %0d REQ credits)",
            s,
            c,
            cluster_status[s][c].outstanding,
            cluster_status[s][c].req_credits
        )
      };
    for (int s = 0; s < SOCKETS; s++)
    for (int p = 0; p < PORTS; p++)
    if (!memory_status[s][p].idle) text = {text, $sformatf(" memory %0d.%0d", s, p)};
    return text == "" ? " nothing busy" : text;
  endfunction

  always @(posedge clk) begin
    longint now;
    longint completions;
    now = cycle_now();
    if (now > max_cycles) fail($sformatf("watchdog after %0d cycles", max_cycles));
    if (running) begin
      completions = total_completions();
      if (completions != last_completions || all_idle()) begin
        last_completions = completions;
        last_progress = now;
      end else if (now - last_progress > hang_limit) begin
        fail($sformatf(
             "hang: no request completed for %0d cycles, busy:%s", hang_limit, busy_report()));
      end
    end
  end

  // cluster commands
  function automatic void push(int s, int c, command_t command);
    if (s >= SOCKETS || c >= CLUSTERS) fail($sformatf("no cluster %0d.%0d in this system", s, c));
    cluster_commands[s][c].push_back(command);
  endfunction

  function automatic void core_op(int s, int c, int k, command_e kind, line_t line);
    command_t command = '{kind: kind, core: k, line: line, knob: KNOB_VERBOSE, value: 0};
    push(s, c, command);
  endfunction

  function automatic void ld(int s, int c, int k, line_t line);
    core_op(s, c, k, CMD_LOAD, line);
  endfunction

  function automatic void st(int s, int c, int k, line_t line);
    core_op(s, c, k, CMD_STORE, line);
  endfunction

  function automatic void ev(int s, int c, int k, line_t line);
    core_op(s, c, k, CMD_EVICT, line);
  endfunction

  function automatic void stall(int s, int c, int k, bit snoops, bit compack, bit wbdata);
    command_t command = '{
        kind: CMD_STALL,
        core: k,
        line: '0,
        knob: KNOB_VERBOSE,
        value: {29'd0, wbdata, compack, snoops}
    };
    push(s, c, command);
  endfunction

  function automatic void cluster_knob(int s, int c, knob_e knob, int value);
    command_t command = '{kind: CMD_KNOB, core: 0, line: '0, knob: knob, value: value};
    push(s, c, command);
  endfunction

  function automatic void all_clusters_knob(knob_e knob, int value);
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++) cluster_knob(s, c, knob, value);
  endfunction

  function automatic void memory_knob(int s, int p, memory_knob_e knob, int value);
    memory_command_t command = '{knob: knob, value: value};
    memory_commands[s][p].push_back(command);
  endfunction

  function automatic void socket_memory_knob(int s, memory_knob_e knob, int value);
    for (int p = 0; p < PORTS; p++) memory_knob(s, p, knob, value);
  endfunction

  function automatic void all_memory_knob(memory_knob_e knob, int value);
    for (int s = 0; s < SOCKETS; s++) socket_memory_knob(s, knob, value);
  endfunction

  function automatic void start_random(int s, int c, line_t lines[$], int count);
    command_t command = '{kind: CMD_POOL, core: 0, line: '0, knob: KNOB_VERBOSE, value: 0};
    cluster_pool[s][c] = lines;
    push(s, c, command);
    command.kind  = CMD_RANDOM;
    command.value = count;
    push(s, c, command);
  endfunction

  function automatic void start_random_all(line_t lines[$], int count);
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++) start_random(s, c, lines, count);
  endfunction

  function automatic void report_models();
    command_t command = '{kind: CMD_REPORT, core: 0, line: '0, knob: KNOB_VERBOSE, value: 0};
    for (int s = 0; s < SOCKETS; s++) begin
      for (int c = 0; c < CLUSTERS; c++) push(s, c, command);
      socket_memory_knob(s, MEM_REPORT, 0);
    end
  endfunction

  // register accesses
  task automatic apb_access(int s, bit write, bit [11:0] address, bit [31:0] data,
                            output bit [31:0] read_data, output bit error);
    apb_request request = new(write, address, data);
    apb_queue[s].push_back(request);
    while (!request.done) @(posedge clk);
    read_data = request.read_data;
    error = request.error;
  endtask

  task automatic apb_write(int s, bit [11:0] address, bit [31:0] data, bit expect_error = 1'b0);
    bit [31:0] unused;
    bit error;
    apb_access(s, 1'b1, address, data, unused, error);
    if (error != expect_error)
      fail($sformatf(
           "socket %0d register write of %h to %h answered pslverr %0d, expected %0d",
           s,
           data,
           address,
           error,
           expect_error
           ));
  endtask

  task automatic apb_read(int s, bit [11:0] address, output bit [31:0] data);
    bit error;
    apb_access(s, 1'b0, address, '0, data, error);
    if (error) fail($sformatf("socket %0d register read of %h answered pslverr", s, address));
  endtask

  task automatic expect_register(int s, bit [11:0] address, bit [31:0] expected,
                                 bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    apb_read(s, address, data);
    if ((data & mask) != (expected & mask))
      fail($sformatf(
           "socket %0d register %h%s reads %h, expected %h under mask %h",
           s,
           address,
           what == "" ? "" : {" (", what, ")"},
           data,
           expected,
           mask
           ));
  endtask

  task automatic log_count(int s, int class_index, output int count);
    bit [31:0] data;
    apb_read(s, reg_log_status(class_index), data);
    count = int'(data[31:16]);
  endtask

  task automatic log_info(int s, int class_index, output bit [31:0] info);
    apb_read(s, reg_log_info(class_index), info);
  endtask

  function automatic bit socket_idle(int s);
    if (socket_rst[s]) return 1'b0;
    for (int c = 0; c < CLUSTERS; c++)
    if (!cluster_status[s][c].idle || cluster_commands[s][c].size() != 0) return 1'b0;
    for (int p = 0; p < PORTS; p++) if (!memory_status[s][p].idle) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int lines_homed_at(line_t lines[$], int s);
    int count = 0;
    foreach (lines[index]) if (home_of(lines[index]) == s) count++;
    return count;
  endfunction

  // CLEANUP_DONE of a contained link, waited for until the latest cycle that Kenmare-SCB
  // Architecture, section Home tracker and directory, allows. The walk starts when HOLD has passed,
  // or with the next pass when a pass for another link is under way then, so two passes are
  // allowed. The clean-ups are counted as lines of the test homed at the socket, and the socket
  // is first left to drain, so that no clean-up waits for a transaction of its line.
  task automatic wait_cleanup(int s, int link, longint contained_at, int cleanups, string what);
    longint hold_cycles = longint'(hold_units > 0 ? hold_units : `KMR_HOLD_RESET) * `KMR_HOLD_UNIT;
    longint pass = longint'(CLEANUP_SET_CYCLES) * ((1 << `KMR_DIR_SET_W) + cleanups) +
        longint'(CLEANUP_WAIT_CYCLES) * cleanups;
    longint start = cycle_now();
    longint walk_from;
    longint deadline;
    bit [31:0] mask = 32'(1 << link) << STATUS_CLEANUP_DONE;
    int quiet = 0;

    while (quiet < QUIET_CYCLES) begin
      step(1);
      quiet = socket_idle(s) ? quiet + 1 : 0;
      if (cycle_now() - start > drain_limit)
        fail($sformatf("socket %0d not idle %0d cycles after the containment of link %0d", s,
                       cycle_now() - contained_at, link));
    end
    walk_from = contained_at + hold_cycles;
    if (cycle_now() > walk_from) walk_from = cycle_now();
    deadline = walk_from + 2 * pass + CLEANUP_MARGIN;
    wait_register(s, REG_STATUS, mask, mask, deadline - cycle_now(), what);
    note($sformatf(
         "socket %0d CLEANUP_DONE of link %0d seen %0d cycles after the containment, limit %0d",
         s,
         link,
         cycle_now() - contained_at,
         deadline - contained_at
         ));
  endtask

  // wait until a register field reaches a value
  task automatic wait_register(int s, bit [11:0] address, bit [31:0] mask, bit [31:0] expected,
                               longint limit, string what);
    bit [31:0] data;
    longint start = cycle_now();
    forever begin
      apb_read(s, address, data);
      if ((data & mask) == (expected & mask)) return;
      if (cycle_now() - start > limit)
        fail($sformatf(
             "socket %0d %s: register %h is %h after %0d cycles, expected %h under mask %h",
             s,
             what,
             address,
             data,
             limit,
             expected,
             mask
             ));
      step(16);
    end
  endtask

  // per-socket settings, written while the initialization sweep runs
  task automatic configure_socket(int s);
    if (link_enable[s] != 7) apb_write(s, REG_LINK_ENABLE, 32'(link_enable[s]));
    if (link_timeout >= 0) apb_write(s, REG_LINK_TIMEOUT, 32'(link_timeout));
    if (hold_units > 0) apb_write(s, REG_HOLD, 32'(hold_units));
    if (to_core > 0) apb_write(s, REG_TO_CORE, 32'(to_core));
    if (to_snoop > 0) apb_write(s, REG_TO_SNOOP, 32'(to_snoop));
    if (to_req > 0) apb_write(s, REG_TO_REQ, 32'(to_req));
    if (scrub >= 0) apb_write(s, REG_SCRUB, 32'(scrub));
    apb_write(s, REG_IRQ_ENABLE, 32'((1 << CLASSES) - 1));
  endtask

  task automatic wait_socket_ready(int s, longint limit);
    bit [31:0] expected = '0;
    bit [31:0] mask = '0;
    expected[STATUS_SWEEP_DONE] = 1'b1;
    mask[STATUS_SWEEP_DONE] = 1'b1;

    // a test with a link that never comes up waits for the sweep alone
    if (wait_links_up) begin
      expected[STATUS_HOME_OPEN] = 1'b1;
      expected[STATUS_LINK_UP+:3] = 3'(link_enable[s]);
      mask[STATUS_HOME_OPEN] = 1'b1;
      mask[STATUS_LINK_UP+:3] = 3'b111;
    end
    wait_register(s, REG_STATUS, mask, expected, limit, "start");
  endtask

  task automatic wait_credits(int s, longint limit);
    longint start = cycle_now();
    for (int c = 0; c < CLUSTERS; c++) begin
      while (cluster_status[s][c].req_credits != REQ_CREDITS ||
             cluster_status[s][c].rsp_credits != RSP_CREDITS ||
             cluster_status[s][c].dat_credits != DAT_CREDITS) begin
        if (cycle_now() - start > limit)
          fail($sformatf(
               "cluster %0d.%0d holds %0d/%0d/%0d REQ/RSP/DAT credits %0d cycles after the sweep, expected %0d/%0d/%0d",
               s,
               c,
               cluster_status[s][c].req_credits,
               cluster_status[s][c].rsp_credits,
               cluster_status[s][c].dat_credits,
               limit,
               REQ_CREDITS,
               RSP_CREDITS,
               DAT_CREDITS
               ));
        step(1);
      end
    end
  endtask

  // system reset, register setup and link bring-up
  task automatic start_system();
    system_rst = 1'b1;
    step(RESET_CYCLES);
    @(negedge clk);
    system_rst = 1'b0;
    step(1);
    for (int s = 0; s < SOCKETS; s++) begin
      fork
        automatic int socket = s;
        begin
          expect_register(socket, REG_ID, ID_VALUE, '1, "ID");
          expect_register(socket, REG_PARAM, PARAM_VALUE + 32'(socket), '1, "PARAM");
          configure_socket(socket);
        end
      join_none
    end
    wait fork;
    for (int s = 0; s < SOCKETS; s++) wait_socket_ready(s, 20000);
    for (int s = 0; s < SOCKETS; s++) wait_credits(s, 2000);
    last_progress = cycle_now();
    last_completions = total_completions();
    running = 1'b1;
    note($sformatf("system of %0d sockets up", SOCKETS));
  endtask

  // reset one socket alone, with its clusters, PHY ends and memory
  task automatic reset_socket_alone(int s, int cycles);
    for (int c = 0; c < CLUSTERS; c++) cluster_commands[s][c].delete();
    apb_queue[s].delete();
    @(negedge clk);
    lone_rst[s] = 1'b1;
    // The reference model forgets the socket only now. Done at the calling clock edge, it raced the
    // cluster models, whose accesses in that same edge were then checked against an empty socket.
    check_ref(kmr_ref_reset_socket(s), $sformatf("reset of socket %0d", s));
    step(cycles);
    @(negedge clk);
    lone_rst[s] = 1'b0;
    lone_reset_released[s] = cycle_now();
  endtask

  // first read or WriteBack that the reset socket sent after its reset for a line of one home
  function automatic void first_wait_toward(int reset, int home, output longint cycle,
                                            output line_t line);
    cycle = -1;
    line  = '0;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket != reset || entry.channel != CH_REQ || entry.op == OP_EVICT ||
          entry.cycle < lone_reset_released[reset] || home_of(entry.line) != home)
        continue;
      cycle = entry.cycle;
      line  = entry.line;
      return;
    end
  endfunction

  // Every enabled link of a socket reset alone is contained. A link toward a home that one of the
  // socket's own requests waited TO_REQ for must go by that timeout when the wait can only expire
  // before the initialization limit, and by the limit when no wait can expire first. Between the
  // two bounds either is allowed. The port log must run from the reset on.
  task automatic wait_lone_reset_links(int reset, longint limit);
    longint released = lone_reset_released[reset];
    longint request_limit = to_req > 0 ? to_req : TO_REQ_RESET;
    longint sweep_end = -1;
    longint first_wait[LINKS];
    line_t first_line[LINKS];
    longint contained_at[LINKS];
    bit [2:0] enabled = 3'(link_enable[reset]);
    bit [2:0] must_timeout = '0;
    bit [2:0] must_init = '0;
    bit [2:0] contained;
    bit [2:0] by_timeout;
    bit [2:0] by_init;
    bit [31:0] data;
    longint start = cycle_now();

    // ports return their first credits once the sweep has ended
    for (int c = 0; c < CLUSTERS; c++) begin
      longint credit = socket_status[reset].first_credit[c];
      if (credit >= 0 && (sweep_end < 0 || credit < sweep_end)) sweep_end = credit;
    end
    if (sweep_end < 0) fail($sformatf("socket %0d returned no REQ credit after its reset", reset));

    for (int k = 0; k < LINKS; k++) begin
      int home = (reset + k + 1) % 4;
      contained_at[k] = -1;
      first_wait_toward(reset, home, first_wait[k], first_line[k]);
      if (!enabled[k]) continue;
      if (first_wait[k] >= 0 &&
          first_wait[k] + TAKE_LIMIT + request_limit + TIMEOUT_SLACK < released + INIT_LIMIT)
        must_timeout[k] = 1'b1;
      if (first_wait[k] < 0 || first_wait[k] + request_limit > sweep_end + INIT_LIMIT + 16)
        must_init[k] = 1'b1;
    end

    // poll until every link is contained, noting when each was first seen
    forever begin
      apb_read(reset, REG_CONTAIN_LINK, data);
      contained = data[CONTAIN_CONTAINED+:3];
      for (int k = 0; k < LINKS; k++)
        if (contained[k] && contained_at[k] < 0) contained_at[k] = cycle_now();
      if (contained == 3'b111) break;
      if (cycle_now() - start > limit)
        fail($sformatf(
             "socket %0d links contained after its lone reset: CONTAIN_LINK is %h after %0d cycles, expected every link contained (by the request timeout %b, by initialization %b)",
             reset, data, limit, must_timeout, must_init));
      step(16);
    end

    by_timeout = data[CONTAIN_BY_TIMEOUT+:3];
    by_init = data[CONTAIN_BY_INIT+:3];
    for (int k = 0; k < LINKS; k++) begin
      int home = (reset + k + 1) % 4;
      if (!enabled[k]) continue;
      note($sformatf(
           "socket %0d link %0d toward socket %0d contained %s, seen at cycle %0d, first request at %0d",
           reset, k, home, by_timeout[k] ? "by the request timeout" : "by initialization",
           contained_at[k], first_wait[k]));
      if (by_timeout[k] == by_init[k])
        fail($sformatf(
             "socket %0d link %0d: CONTAIN_LINK is %h, exactly one of BY_TIMEOUT and BY_INIT must be set",
             reset, k, data));
      if (must_timeout[k] && !by_timeout[k])
        fail($sformatf(
             "socket %0d link %0d was contained by initialization, but its read of line %h, sent at cycle %0d, waited TO_REQ (%0d cycles) first",
             reset, k, first_line[k], first_wait[k], request_limit));
      if (must_init[k] && !by_init[k])
        fail($sformatf(
             "socket %0d link %0d was contained by the request timeout, but no request of the socket for a line of socket %0d could have waited TO_REQ (%0d cycles) by the initialization limit (first request at %0d, sweep ended by %0d)",
             reset, k, home, request_limit, first_wait[k], sweep_end));
      if (by_init[k] && contained_at[k] < released + INIT_LIMIT)
        fail($sformatf(
             "socket %0d link %0d was contained by initialization at cycle %0d, before the limit of %0d cycles after the reset ended at %0d",
             reset, k, contained_at[k], INIT_LIMIT, released));
      if (by_timeout[k] && first_wait[k] >= 0 && contained_at[k] < first_wait[k] + request_limit)
        fail($sformatf(
             "socket %0d link %0d was contained by the request timeout at cycle %0d, less than TO_REQ (%0d cycles) after its first request at %0d",
             reset, k, contained_at[k], request_limit, first_wait[k]));
    end
    lone_reset_by_timeout[reset] = by_timeout & enabled;
  endtask

  // After the drain, the reset socket has logged a request timeout exactly when a link went by
  // it, and its reads of lines of other homes completed with error fills. The partners log no
  // timeout.
  task automatic check_lone_reset_end(int reset);
    int count;
    bit [31:0] info;
    bit [31:0] address_lo;
    bit [31:0] address_hi;
    line_t address;
    bit known;

    log_count(reset, ERR_TIMEOUT, count);
    if (lone_reset_by_timeout[reset] == 0 && count != 0)
      fail($sformatf("socket %0d logged %0d timeouts, and no link went by the request timeout",
                     reset, count));
    if (lone_reset_by_timeout[reset] != 0) begin
      if (count == 0)
        fail($sformatf("socket %0d contained links %b by the request timeout and logged no timeout",
                       reset, lone_reset_by_timeout[reset]));
      log_info(reset, ERR_TIMEOUT, info);
      apb_read(reset, reg_log_addr_lo(ERR_TIMEOUT), address_lo);
      apb_read(reset, reg_log_addr_hi(ERR_TIMEOUT), address_hi);
      address = line_t'({address_hi[7:0], address_lo});
      if (info[INFO_DETAIL_LO+:2] != 2)
        fail($sformatf("socket %0d first timeout has level %0d, expected 2 (request)", reset,
                       info[INFO_DETAIL_LO+:2]));
      known = 1'b0;
      foreach (port_log[index]) begin
        port_event_t entry = port_log[index];
        if (entry.socket == reset && entry.channel == CH_REQ && entry.line == address &&
            entry.cycle >= lone_reset_released[reset] && lone_reset_by_timeout[reset][
            link_toward(reset, home_of(entry.line))])
          known = 1'b1;
      end
      if (!known)
        fail($sformatf(
             "socket %0d first timeout names line %h, which no request toward a link contained by the timeout carried",
             reset, address));
    end
    for (int s = 0; s < SOCKETS; s++) begin
      if (s == reset) continue;
      log_count(s, ERR_TIMEOUT, count);
      if (count != 0)
        fail($sformatf("socket %0d logged %0d timeouts while socket %0d was reset alone", s, count,
                       reset));
    end

    // the two fill beats of each read of another home's line
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      int beats = 0;
      int errors = 0;
      int poisoned = 0;
      if (entry.socket != reset || entry.channel != CH_REQ || entry.op == OP_EVICT ||
          entry.op == OP_WRITE_BACK || entry.cycle < lone_reset_released[reset] ||
          home_of(entry.line) == reset)
        continue;
      for (int later = index + 1; later < port_log.size() && beats < 2; later++) begin
        port_event_t fill = port_log[later];
        if (fill.socket != reset || fill.cluster != entry.cluster || fill.channel != CH_DATD ||
            fill.core != entry.core || fill.id != entry.id)
          continue;
        beats++;
        errors += int'(fill.error);
        poisoned += int'(fill.poison);
      end
      if (beats != 2 || errors != 2 || poisoned != 2)
        fail($sformatf(
             "core %0d.%0d.%0d read line %h of the lost socket %0d at cycle %0d and got %0d beats, %0d with ERR and %0d poisoned, expected an error fill",
             reset, entry.cluster, entry.core, entry.line, home_of(entry.line), entry.cycle, beats,
             errors, poisoned));
    end
  endtask

  // idle and drain
  task automatic wait_idle(longint limit = 0);
    longint start;
    int quiet = 0;
    if (limit == 0) limit = drain_limit;
    step(4);
    start = cycle_now();
    while (quiet < QUIET_CYCLES) begin
      step(1);
      if (all_idle()) quiet++;
      else quiet = 0;
      if (cycle_now() - start > limit)
        fail($sformatf("not idle after %0d cycles, busy:%s", limit, busy_report()));
    end
  endtask

  // reference model queries
  function automatic int state_of(int s, int c, int k, line_t line);
    return kmr_ref_core_state(s, c, k, longint'(line));
  endfunction

  function automatic void expect_state(int s, int c, int k, line_t line, int state, string what);
    int actual = state_of(s, c, k, line);
    if (actual != state)
      fail($sformatf(
           "%s: core %0d.%0d.%0d holds line %h in %s, expected %s",
           what,
           s,
           c,
           k,
           line,
           state_name(
               actual
           ),
           state_name(
               state
           )
           ));
  endfunction

  // every core other than the named one holds the line in I
  function automatic void expect_only(int s, int c, int k, line_t line, string what);
    for (int os = 0; os < SOCKETS; os++)
    for (int oc = 0; oc < CLUSTERS; oc++)
    for (int ok = 0; ok < CORES; ok++) begin
      if (os == s && oc == c && ok == k) continue;
      if (state_of(os, oc, ok, line) != CORE_I)
        fail($sformatf(
             "%s: core %0d.%0d.%0d still holds line %h in %s",
             what,
             os,
             oc,
             ok,
             line,
             state_name(
                 state_of(os, oc, ok, line)
             )
             ));
    end
  endfunction

  function automatic void expect_socket_clear(int s, line_t line, string what);
    for (int c = 0; c < CLUSTERS; c++)
    for (int k = 0; k < CORES; k++)
    if (state_of(s, c, k, line) != CORE_I)
      fail($sformatf(
           "%s: core %0d.%0d.%0d holds line %h in %s",
           what,
           s,
           c,
           k,
           line,
           state_name(
               state_of(s, c, k, line)
           )
           ));
  endfunction

  // log queries
  function automatic void start_log();
    log_enable = 1'b1;
    port_log.delete();
    link_log.delete();
    forward_samples.delete();
  endfunction

  function automatic int link_count(int from_socket, int to_socket, int op, line_t line,
                                    bit any_line = 1'b0);
    int count = 0;
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      if (entry.data || entry.from_socket != from_socket || entry.to_socket != to_socket ||
          entry.op != op)
        continue;
      if (!any_line && entry.line != line) continue;
      count++;
    end
    return count;
  endfunction

  function automatic int link_data_count(int from_socket, int to_socket, int op);
    int count = 0;
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      if (entry.data && entry.from_socket == from_socket && entry.to_socket == to_socket &&
          entry.op == op)
        count++;
    end
    return count;
  endfunction

  function automatic int port_count(int s, int c, int channel, int op, line_t line, int core = -1);
    int count = 0;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket != s || entry.cluster != c || entry.channel != channel || entry.op != op ||
          entry.line != line)
        continue;
      if (core >= 0 && entry.core != core) continue;
      count++;
    end
    return count;
  endfunction

  // the fill beats sent to one core for one line, as error and poison flags
  function automatic void fills_of(int s, int c, int k, line_t line, output int beats,
                                   output int errors, output int poisoned);
    beats = 0;
    errors = 0;
    poisoned = 0;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket != s || entry.cluster != c || entry.channel != CH_DATD ||
          entry.core != k || entry.line != line)
        continue;
      beats++;
      errors += int'(entry.error);
      poisoned += int'(entry.poison);
    end
  endfunction

  // cycle of the first fill beat that one core received for one line, or -1
  function automatic longint first_fill_cycle(int s, int c, int k, line_t line);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == CH_DATD && entry.core == k &&
          entry.line == line)
        return entry.cycle;
    end
    return -1;
  endfunction

  // line pools
  function automatic void hot_pool(output line_t lines[$], input int count = 64, int offset = 0);
    lines.delete();
    for (int index = offset; index < offset + count; index++) begin
      if (SOCKETS == 4) begin
        lines.push_back(kmr_case_reader::hot_line(index));
      end else begin
        lines.push_back(
            with_slice(
            kmr_case_reader::home_line(index % 2, 1000 + index), (index / 2) % `KMR_SLICES));
      end
    end
  endfunction

  function automatic line_t home_line(int s, int index);
    return kmr_case_reader::home_line(s, index);
  endfunction

  // A store by a core that took no part makes every other copy go, so a copy that the snoop
  // filters lost shows up as a second holder in the reference model.
  task automatic coherence_sweep(line_t lines[$], int sweeper_socket = -1, int sweeper_cluster = 3,
                                 int sweeper_core = 7);
    foreach (lines[index]) begin
      int s = sweeper_socket >= 0 ? sweeper_socket : (home_of(lines[index]) + 1) % SOCKETS;
      st(s, sweeper_cluster, sweeper_core, lines[index]);
    end
    wait_idle();
    foreach (lines[index]) begin
      int s = sweeper_socket >= 0 ? sweeper_socket : (home_of(lines[index]) + 1) % SOCKETS;
      expect_only(s, sweeper_cluster, sweeper_core, lines[index], "coherence sweep");
    end
  endtask

  // inclusion of every tracked copy, with the system idle
  bit inclusion_enable = 1'b1;
  longint inclusion_runs = 0;
  longint inclusion_copies = 0;

  task automatic check_inclusion(string when);
    int arrays = 0;
    int directories = 0;
    string found;
    if (!inclusion_enable) return;
    step(64);
    if (kmr_sys_image_pkg::kmr_sys_image_problem() != "")
      fail({"inclusion check: ", kmr_sys_image_pkg::kmr_sys_image_problem()});
    if (kmr_sys_image_pkg::kmr_sys_image_sizes(
            `KMR_SF_SLICE_SETS,
            `KMR_SF_WAYS * `KMR_SF_DATA_W,
            1 << `KMR_DIR_SET_W,
            `KMR_DIR_WAYS,
            `KMR_DIR_DATA_W
        ) == 0)
      fail("inclusion check: the array sizes differ from those of the C images");
    for (int s = 0; s < SOCKETS; s++)
      for (int q = 0; q < `KMR_SLICES; q++) begin
        directories += kmr_sys_image_pkg::kmr_sys_image_dir_known(s, q);
        arrays += kmr_sys_image_pkg::kmr_sys_image_sf_known(s, q);
      end
    if (arrays != SOCKETS * `KMR_SLICES || directories != SOCKETS * `KMR_SLICES)
      fail($sformatf(
           "inclusion check %s sees the snoop filters of %0d slices and %0d directories, expected %0d",
           when, arrays, directories, SOCKETS * `KMR_SLICES));

    copies.delete();
    snapshot_request++;
    step(2);
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++)
        if (snapshot_done[s][c] != snapshot_request)
          fail($sformatf("cluster %0d.%0d gave no snapshot of its caches", s, c));
    foreach (copies[index]) begin
      copy_t copy = copies[index];
      if (socket_rst[copy.socket]) continue;
      if (!sf_covers(copy, found))
        fail($sformatf(
             "inclusion %s: core %0d.%0d.%0d holds line %h in %s, its snoop filter has %s for it",
             when, copy.socket, copy.cluster, copy.core, copy.line, state_name(copy.state), found));
      if (home_of(copy.line) != copy.socket && home_of(copy.line) < SOCKETS &&
          !dir_covers(copy, found))
        fail($sformatf(
             "inclusion %s: core %0d.%0d.%0d holds line %h in %s, the directory of socket %0d has %s for it",
             when, copy.socket, copy.cluster, copy.core, copy.line, state_name(copy.state),
             home_of(copy.line), found));
    end
    inclusion_runs++;
    inclusion_copies += copies.size();
    note($sformatf("inclusion %s: %0d copies covered", when, copies.size()));
  endtask

  // checks at the end of every test
  task automatic check_drained();
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++) begin
        cluster_status_t status = cluster_status[s][c];
        if (status.req_credits != REQ_CREDITS || status.rsp_credits != RSP_CREDITS ||
          status.dat_credits != DAT_CREDITS)
          fail($sformatf(
               "cluster %0d.%0d ends with %0d/%0d/%0d REQ/RSP/DAT credits, expected %0d/%0d/%0d",
               s,
               c,
               status.req_credits,
               status.rsp_credits,
               status.dat_credits,
               REQ_CREDITS,
               RSP_CREDITS,
               DAT_CREDITS
               ));
      end
  endtask

  function automatic void check_links_drained();
    string problem;
    for (int p = 0; p < PAIRS; p++) begin
      if (link_lost[p]) continue;
      for (int d = 0; d < 2; d++) begin
        if (link_stats[p][d].new_flits != link_stats[p][d].accepted)
          fail($sformatf(
               "pair %0d direction %0d sent %0d new flits and delivered %0d in sequence",
               p,
               d,
               link_stats[p][d].new_flits,
               link_stats[p][d].accepted
               ));
      end
    end
  endfunction

  task automatic check_registers();
    bit [31:0] data;
    bit [31:0] irq_status;
    bit [ 2:0] contained;
    for (int s = 0; s < SOCKETS; s++) begin
      for (int n = 0; n < CLASSES; n++) begin
        if (allowed_classes[n]) continue;
        apb_read(s, reg_log_status(n), data);
        if (data[LOG_VALID] || data[31:16] != 0) begin
          bit [31:0] info;
          bit [31:0] address;
          apb_read(s, reg_log_info(n), info);
          apb_read(s, reg_log_addr_lo(n), address);
          fail($sformatf(
               "socket %0d logged %0d errors of class %s (first at line bits 31:0 %h, info %h)",
               s,
               data[31:16],
               class_name(
                   n
               ),
               address,
               info
               ));
        end
      end
      apb_read(s, REG_CONTAIN_CORE, data);
      if ((data & ~contain_core_allowed[s]) != 0)
        fail($sformatf(
             "socket %0d contained cores %h, expected none of them",
             s,
             data & ~contain_core_allowed[s]
             ));
      apb_read(s, REG_CONTAIN_LINK, data);
      contained = data[CONTAIN_CONTAINED+:3];
      if ((contained & ~contain_link_allowed[s]) != 0)
        fail($sformatf(
             "socket %0d contained links %b, only %b may be", s, contained, contain_link_allowed[s]
             ));
      if (data[CONTAIN_BY_SOFTWARE+:3] != 3'(~link_enable[s]))
        fail($sformatf(
             "socket %0d CONTAIN_LINK BY_SOFTWARE is %b, expected %b",
             s,
             data[CONTAIN_BY_SOFTWARE+:3],
             3'(~link_enable[s])
             ));
      apb_read(s, REG_IRQ_STATUS, irq_status);
      step(2);
      if (socket_status[s].irq != (irq_status[CLASSES-1:0] != 0))
        fail($sformatf(
             "socket %0d irq is %0d with IRQ_STATUS %h and every class enabled",
             s,
             socket_status[s].irq,
             irq_status
             ));
    end
  endtask

  task automatic finish_test();
    int code;
    wait_idle();
    check_inclusion("at the end");
    running = 1'b0;
    step(200);
    check_drained();
    check_links_drained();
    check_registers();
    code = kmr_ref_final();
    if (code != KMR_REF_OK) fail($sformatf("reference model end check: %s", kmr_ref_message()));
    report_models();
    step(2);
    for (int p = 0; p < PAIRS; p++)
      for (int d = 0; d < 2; d++)
        $display(
            "link pair %0d direction %0d: %0d flits carried, %0d new, %0d replayed, %0d delivered, %0d bad crc, %0d out of sequence, %0d messages",
            p,
            d,
            link_stats[p][d].carried,
            link_stats[p][d].new_flits,
            link_stats[p][d].replayed,
            link_stats[p][d].accepted,
            link_stats[p][d].bad_crc,
            link_stats[p][d].out_of_sequence,
            link_stats[p][d].messages
        );
    $display("reference model: %s", kmr_ref_summary());
    $display("TEST PASSED");
    $finish;
  endtask

  // directed crossings

  function automatic race_op_t race_op(int s, int c, int k, command_e kind);
    race_op_t op = '{s: s, c: c, k: k, kind: kind};
    return op;
  endfunction

  function automatic void race_issue(race_op_t op, line_t line);
    core_op(op.s, op.c, op.k, op.kind, line);
  endfunction

  // Cycles of the request of one core for one line at its port and of its end there. A read ends
  // at its requester's CompAck and a WriteBack at its WbData, because a read forwarded inside the
  // cluster gets no answer at the port. An Evict ends at its Comp.
  function automatic void request_window(race_op_t op, line_t line, output longint sent,
                                         output longint ended);
    int id = -1;
    bit closed = 1'b0;
    sent = -1;
    ended = -1;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket != op.s || entry.cluster != op.c || entry.core != op.k) continue;
      if (entry.channel == CH_REQ && entry.line == line && sent < 0) begin
        sent = entry.cycle;
        id = entry.id;
      end
      if (entry.channel == CH_RSPU && sent >= 0 && !closed && entry.id == id &&
          (entry.op == OP_COMP_ACK || entry.op == OP_WB_DATA)) begin
        closed = 1'b1;
        if (entry.cycle > ended) ended = entry.cycle;
      end
      if ((entry.channel == CH_RSPD || entry.channel == CH_DATD) && entry.line == line &&
          entry.cycle > ended)
        ended = entry.cycle;
    end
  endfunction

  // The two operations on one fresh line are offered offset cycles apart (second after first for a
  // positive offset), once per offset in [low, high], after the setup operations have completed.
  // The sweep must make the two requests overlap at the ports at least once, and it ends with an
  // inclusion check and a coherence sweep of its lines.
  task automatic race_sweep(string name, int home, int index_base, race_op_t setup[$],
                            race_op_t first, race_op_t second, int low, int high);
    line_t lines[$];
    int overlapped = 0;
    int first_ahead = 0;
    int second_ahead = 0;
    int sweeper_socket = (first.s + 1) % SOCKETS == second.s ? (first.s + 2) % SOCKETS :
        (first.s + 1) % SOCKETS;
    start_log();
    for (int offset = low; offset <= high; offset++) begin
      line_t line = home_line(home, index_base + offset - low);
      longint first_sent;
      longint first_answered;
      longint second_sent;
      longint second_answered;
      lines.push_back(line);
      foreach (setup[index]) begin
        race_issue(setup[index], line);
        wait_idle();
      end
      port_log.delete();
      link_log.delete();
      if (offset >= 0) begin
        race_issue(first, line);
        step(offset);
        race_issue(second, line);
      end else begin
        race_issue(second, line);
        step(-offset);
        race_issue(first, line);
      end
      wait_idle();
      check_inclusion($sformatf("after race %s at offset %0d", name, offset));
      request_window(first, line, first_sent, first_answered);
      request_window(second, line, second_sent, second_answered);
      if (first_sent >= 0 && second_sent >= 0 && first_sent <= second_answered &&
          second_sent <= first_answered)
        overlapped++;
      if (first_answered >= 0 && second_answered >= 0) begin
        if (first_answered < second_answered) first_ahead++;
        else second_ahead++;
      end
    end
    $display("RACE %s: %0d offsets, requests overlapped in %0d, first answered first in %0d, second first in %0d",
             name, high - low + 1, overlapped, first_ahead, second_ahead);
    if (overlapped == 0) fail($sformatf("race %s never made the two requests overlap", name));
    check_inclusion({"after race ", name});
    coherence_sweep(lines, sweeper_socket, 3, 7);
  endtask

  // shared tests

  // fixed-seed random traffic from every core over a pool of lines
  // The traffic pauses every +inclusion_every operations per core (50 by default) for an inclusion
  // check.
  task automatic run_random(line_t lines[$], int count, int latency_limit);
    int every;
    int done = 0;
    if (!$value$plusargs("inclusion_every=%d", every)) every = 50;
    all_clusters_knob(KNOB_LATENCY_LIMIT, latency_limit);
    start_system();
    while (done < count) begin
      int chunk = count - done < every ? count - done : every;
      start_random_all(lines, chunk);
      wait_idle();
      done += chunk;
      check_inclusion($sformatf("after %0d operations per core", done));
    end
    if (lines.size() <= 64) coherence_sweep(lines, 0, 3, 7);
  endtask

  task automatic test_random(line_t lines[$], int count, int latency_limit);
    run_random(lines, count, latency_limit);
    finish_test();
  endtask

  // A core that stops answering is contained by its own socket, and the sockets waiting on that
  // socket see an answer, not a timeout.
  task automatic test_stalled_core_contained();
    line_t dirty_remote = home_line(1, 700);
    line_t dirty_local = home_line(0, 701);
    line_t slow_remote = home_line(1, 702);
    longint fill_cycle;
    int beats;
    int errors;
    int poisoned;
    int count;
    bit [31:0] info;
    bit [31:0] data;

    to_core = `KMR_TIMEOUT_GAP;
    to_snoop = 2 * `KMR_TIMEOUT_GAP;
    to_req = 3 * `KMR_TIMEOUT_GAP;
    allowed_classes[ERR_TIMEOUT] = 1'b1;
    allowed_classes[ERR_CONTAIN] = 1'b1;
    allowed_classes[ERR_POISON] = 1'b1;
    contain_core_allowed[0] = (32'd1 << 3) | (32'd1 << (8 + 4));
    hang_limit = 30000;
    all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    start_system();
    start_log();

    // nesting is enforced
    apb_write(0, REG_TO_SNOOP, 32'(2 * `KMR_TIMEOUT_GAP - 1), 1'b1);
    expect_register(0, REG_TO_SNOOP, 32'(2 * `KMR_TIMEOUT_GAP), 32'hf_ffff,
                    "TO_SNOOP after a refused write");

    st(0, 0, 3, dirty_remote);
    st(0, 0, 3, dirty_local);
    wait_idle();

    // snoops to a core that never answers
    stall(0, 0, 3, 1'b1, 1'b0, 1'b0);
    cluster_knob(1, 0, KNOB_ALLOW_ERRORS, 1);
    cluster_knob(0, 2, KNOB_ALLOW_ERRORS, 1);
    ld(1, 0, 0, dirty_remote);
    ld(0, 2, 0, dirty_local);

    // a core that never sends its CompAck, stalled after its request left
    socket_memory_knob(1, MEM_READ_LATENCY, 300);
    ld(0, 1, 4, slow_remote);
    step(40);
    stall(0, 1, 4, 1'b0, 1'b1, 1'b0);
    wait_idle(60000);

    // The traffic drains once the snooped core is contained, before the CompAck wait, which starts
    // only at the slow fill, has reached its timeout. Wait for its latest expiry.
    fill_cycle = first_fill_cycle(0, 1, 4, slow_remote);
    if (fill_cycle < 0) fail("core 0.1.4 received no fill for its read");
    while (cycle_now() < fill_cycle + to_core + TIMEOUT_SLACK) step(1);
    wait_idle();

    expect_register(0, REG_CONTAIN_CORE, contain_core_allowed[0], '1, "CONTAIN_CORE");
    for (int s = 1; s < SOCKETS; s++) expect_register(s, REG_CONTAIN_CORE, 0, '1, "CONTAIN_CORE");
    for (int s = 0; s < SOCKETS; s++) begin
      expect_register(s, REG_CONTAIN_LINK, 32'(~link_enable[s] & 7), 32'h7, "CONTAIN_LINK");
      expect_register(s, REG_CONTAIN_LINK, 0, 32'h70, "CONTAIN_LINK BY_TIMEOUT");
    end
    log_count(0, ERR_TIMEOUT, count);
    if (count < 2) fail($sformatf("socket 0 logged %0d timeouts, expected at least 2", count));
    log_info(0, ERR_TIMEOUT, info);
    if (info[INFO_DETAIL_LO+:2] != 0)
      fail($sformatf(
           "socket 0 first timeout has level %0d, expected 0 (core)", info[INFO_DETAIL_LO+:2]));
    for (int s = 1; s < SOCKETS; s++) begin
      log_count(s, ERR_TIMEOUT, count);
      if (count != 0) fail($sformatf("socket %0d logged %0d timeouts, expected none", s, count));
    end
    log_count(0, ERR_CONTAIN, count);
    if (count < 2) fail($sformatf("socket 0 logged %0d containments, expected 2", count));

    // what the waiting readers received
    fills_of(1, 0, 0, dirty_remote, beats, errors, poisoned);
    if (beats != 2 || errors != 0 || poisoned != 2)
      fail($sformatf(
           "remote reader of the contained core's dirty line got %0d beats, %0d with ERR, %0d poisoned; expected a poisoned fill without ERR",
           beats,
           errors,
           poisoned
           ));
    fills_of(0, 2, 0, dirty_local, beats, errors, poisoned);
    if (beats != 2 || errors != 2)
      fail($sformatf(
           "reader in the contained core's socket got %0d beats, %0d with ERR; expected an error fill",
           beats,
           errors
           ));
    apb_read(1, reg_log_status(ERR_POISON), data);
    note($sformatf("socket 1 POISON log %h", data));
    finish_test();
  endtask

  // one bridge reset in mid-traffic, with accesses queued for its first cycle out of reset
  task automatic test_lone_reset_mid_traffic(int count);
    int reset = SOCKETS - 1;
    line_t lines[$];
    line_t own_line = home_line(reset, 900);
    line_t own_store = home_line(reset, 901);
    line_t other_line = home_line(0, 900);
    line_t other_store = home_line(0, 901);
    bit [31:0] data;
    bit [2:0] partner_links;
    longint contained_at[SOCKETS];

    hold_units = 8;
    allowed_classes[ERR_LINK_DOWN] = 1'b1;
    allowed_classes[ERR_CONTAIN] = 1'b1;
    allowed_classes[ERR_POISON] = 1'b1;
    allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    allowed_classes[ERR_TIMEOUT] = 1'b1;
    for (int s = 0; s < SOCKETS; s++) begin
      contain_link_allowed[s] = 3'b111;
      if (s != reset)
        contain_link_allowed[s] = 3'(~link_enable[s]) | 3'(1 << link_toward(s, reset));
    end
    hang_limit  = 120000;
    drain_limit = 400000;
    all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    start_system();
    hot_pool(lines);
    start_random_all(lines, count);
    step(3000);

    note($sformatf("resetting socket %0d alone", reset));
    for (int p = 0; p < PAIRS; p++)
      if (pair_a_socket(p) == reset || pair_b_socket(p) == reset) link_lost[p] = 1'b1;
    reset_socket_alone(reset, RESET_CYCLES);
    start_log();

    // accesses waiting for the first credit
    for (int c = 0; c < CLUSTERS; c++) cluster_knob(reset, c, KNOB_ALLOW_ERRORS, 1);
    ld(reset, 0, 0, own_line);
    st(reset, 2, 0, own_store);
    ld(reset, 1, 0, other_line);
    st(reset, 3, 1, other_store);
    configure_socket(reset);
    wait_register(reset, REG_STATUS, 32'h1, 32'h1, 5000, "sweep after the lone reset");
    for (int c = 0; c < CLUSTERS; c++) begin
      longint start = cycle_now();
      while (socket_status[reset].first_request[c] < 0) begin
        if (cycle_now() - start > 2000)
          fail($sformatf("cluster %0d.%0d sent no request within 2000 cycles of the sweep", reset, c
               ));
        step(1);
      end
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      longint credit = socket_status[reset].first_credit[c];
      longint request = socket_status[reset].first_request[c];
      if (credit < 0 || request < 0 || request > credit + 2)
        fail($sformatf(
             "cluster %0d.%0d sent its first request at cycle %0d, its first REQ credit came at %0d",
             reset,
             c,
             request,
             credit
             ));
    end

    // the partners contain the reset socket and remove it from their directories
    for (int s = 0; s < SOCKETS; s++) begin
      if (s == reset) continue;
      partner_links = 3'(1 << link_toward(s, reset));
      wait_register(s, REG_CONTAIN_LINK, 32'(partner_links), 32'(partner_links), 20000,
                    "containment of the reset socket");
      contained_at[s] = cycle_now();
    end
    for (int s = 0; s < SOCKETS; s++) begin
      if (s == reset) continue;
      wait_cleanup(s, link_toward(s, reset), contained_at[s], lines_homed_at(lines, s),
                   "directory cleanup of the reset socket");
    end

    // the reset socket gives up on its partners and opens its home
    wait_lone_reset_links(reset, 80000);
    wait_register(reset, REG_STATUS, 32'h2, 32'h2, 40000, "home open after the lone reset");
    wait_idle(drain_limit);
    check_lone_reset_end(reset);
    apb_read(reset, REG_STATUS, data);
    note($sformatf("socket %0d STATUS %h after the lone reset", reset, data));
    finish_test();
  endtask

  // The link between sockets 0 and 1 fails its retrain while both hold lines of the other in S
  // and M and requests are in flight.
  task automatic test_retrain_fail_shared_owned(int count);
    line_t shared_1[$];
    line_t owned_1[$];
    line_t shared_0[$];
    line_t owned_0[$];
    line_t lines[$];
    line_t pool[$];
    int beats;
    int errors;
    int poisoned;
    int retrains;
    bit [1:0] poison;
    longint down_at[2];

    hold_units = 8;
    allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    allowed_classes[ERR_LINK_RETRAIN] = 1'b1;
    allowed_classes[ERR_LINK_DOWN] = 1'b1;
    allowed_classes[ERR_CONTAIN] = 1'b1;
    allowed_classes[ERR_POISON] = 1'b1;
    contain_link_allowed[0] |= 3'(1 << link_toward(0, 1));
    contain_link_allowed[1] |= 3'(1 << link_toward(1, 0));
    hang_limit = 80000;
    all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    start_system();
    start_log();

    for (int i = 0; i < 4; i++) begin
      shared_1.push_back(home_line(1, 910 + i));
      owned_1.push_back(home_line(1, 920 + i));
      shared_0.push_back(home_line(0, 930 + i));
      owned_0.push_back(home_line(0, 940 + i));
    end
    for (int i = 0; i < 4; i++) begin
      ld(0, 0, i, shared_1[i]);
      ld(1, 1, i, shared_1[i]);
      st(0, 1, i, owned_1[i]);
      ld(1, 2, i, shared_0[i]);
      ld(0, 2, i, shared_0[i]);
      st(1, 3, i, owned_0[i]);
    end
    wait_idle();
    for (int i = 0; i < 4; i++) begin
      expect_state(0, 1, i, owned_1[i], CORE_M, "setup");
      expect_state(1, 3, i, owned_0[i], CORE_M, "setup");
    end

    // traffic in flight on other lines, and requests that need the other socket
    all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    for (int i = 0; i < 32; i++) pool.push_back(home_line(i % SOCKETS, 950 + i));
    start_random_all(pool, count);
    step(300);
    note("link between sockets 0 and 1 starts failing");
    check_ref(kmr_ref_lose_link(0, 1), "loss of the link between sockets 0 and 1");
    link_lost[0] = 1'b1;
    u_phy.set_retrain(0, 64, RESULT_FAIL, RESULT_FAIL);
    u_phy.set_corrupt_all(0, 0, 1'b1, 1'b1);
    u_phy.set_corrupt_all(0, 1, 1'b1, 1'b1);
    st(1, 1, 0, shared_1[0]);
    ld(1, 0, 0, owned_1[0]);
    ld(0, 0, 5, owned_0[0]);
    st(0, 0, 6, shared_0[0]);

    wait_register(0, REG_STATUS, 32'h1 << (STATUS_LINK_DOWN + link_toward(0, 1)),
                  32'h1 << (STATUS_LINK_DOWN + link_toward(0, 1)), 80000, "link down at socket 0");
    down_at[0] = cycle_now();
    wait_register(1, REG_STATUS, 32'h1 << (STATUS_LINK_DOWN + link_toward(1, 0)),
                  32'h1 << (STATUS_LINK_DOWN + link_toward(1, 0)), 20000, "link down at socket 1");
    down_at[1] = cycle_now();
    retrains = u_phy.retrains[0][0] + u_phy.retrains[0][1];
    if (retrains == 0) fail("the link went down without a retrain request");
    foreach (pool[index]) lines.push_back(pool[index]);
    for (int i = 0; i < 4; i++) begin
      lines.push_back(shared_0[i]);
      lines.push_back(owned_0[i]);
      lines.push_back(shared_1[i]);
      lines.push_back(owned_1[i]);
    end
    wait_cleanup(1, link_toward(1, 0), down_at[1], lines_homed_at(lines, 1),
                 "home cleanup at socket 1");
    wait_cleanup(0, link_toward(0, 1), down_at[0], lines_homed_at(lines, 0),
                 "home cleanup at socket 0");
    wait_idle();

    // each side has dropped the lines of the lost home, and each home poisoned what the other owned
    for (int i = 0; i < 4; i++) begin
      expect_socket_clear(0, shared_1[i], "walk of socket 0");
      expect_socket_clear(0, owned_1[i], "walk of socket 0");
      expect_socket_clear(1, shared_0[i], "walk of socket 1");
      expect_socket_clear(1, owned_0[i], "walk of socket 1");
    end
    for (int i = 1; i < 4; i++) begin
      poison = g_socket[1].u_socket.memory_poison(owned_1[i]);
      if (poison != 2'b11)
        fail($sformatf(
             "line %h owned by the lost socket 0 has poison %b in socket 1 memory",
             owned_1[i],
             poison
             ));
      poison = g_socket[0].u_socket.memory_poison(owned_0[i]);
      if (poison != 2'b11)
        fail($sformatf(
             "line %h owned by the lost socket 1 has poison %b in socket 0 memory",
             owned_0[i],
             poison
             ));
    end

    // later requests toward the lost home fail, and the poisoned lines are served poisoned
    ld(0, 0, 7, shared_1[1]);
    ld(1, 0, 7, owned_1[1]);
    wait_idle();
    fills_of(0, 0, 7, shared_1[1], beats, errors, poisoned);
    if (beats != 2 || errors != 2)
      fail($sformatf("read of a line of the lost home got %0d beats, %0d with ERR", beats, errors));
    fills_of(1, 0, 7, owned_1[1], beats, errors, poisoned);
    if (beats != 2 || poisoned != 2)
      fail($sformatf(
           "read of a line the lost socket owned got %0d beats, %0d poisoned", beats, poisoned));
    finish_test();
  endtask

  // a directed case file, then a coherence sweep over its lines
  task automatic test_case(string path);
    kmr_case_reader reader = new();
    line_t lines[$];
    bit named[SOCKETS_MAX][CLUSTERS][CORES];
    bit seen;
    bit stalls = 1'b0;
    longint last = 0;
    int sweeper_socket;
    int sweeper_cluster;
    int sweeper_core;
    int write_latency;
    bit slow_memory = 1'b0;

    reader.read(path);
    foreach (named[s, c, k]) named[s][c][k] = 1'b0;
    foreach (reader.commands[index]) begin
      kmr_case_reader::command_t command = reader.commands[index];
      if (command.socket >= SOCKETS)
        fail($sformatf(
             "%s:%0d names socket %0d, which this system of %0d sockets lacks",
             path,
             command.source_line,
             command.socket,
             SOCKETS
             ));
      named[command.socket][command.cluster][command.core] = 1'b1;
      if (command.at > last) last = command.at;
      if (command.op == kmr_case_reader::STALL_SNOOP) begin
        stalls = 1'b1;
        contain_core_allowed[command.socket] |= 32'd1 << (8 * command.cluster + command.core);
        continue;
      end
      if (home_of(command.line) >= SOCKETS)
        fail($sformatf(
             "%s:%0d names line %h, homed at socket %0d outside this system",
             path,
             command.source_line,
             command.line,
             home_of(
                 command.line
             )
             ));
      seen = 1'b0;
      foreach (lines[other]) if (lines[other] == command.line) seen = 1'b1;
      if (!seen) lines.push_back(command.line);
    end
    $display("case %s: %0d commands over %0d cycles, %0d lines", path, reader.commands.size(),
             last, lines.size());
    $display("case expectation: %s", reader.expect_text);
    $display(
        "checked here: every event against the reference model, the completion bound when no fault is injected, drain, RAS logs and a coherence sweep of the case's lines");

    // memory that holds write responses back and serves reads past open writes
    if ($test$plusargs("stale_reads")) begin
      all_memory_knob(MEM_STALE_READS, 1);
      slow_memory = 1'b1;
    end
    if ($value$plusargs("write_latency=%d", write_latency)) begin
      all_memory_knob(MEM_WRITE_LATENCY, write_latency);
      all_memory_knob(MEM_WRITE_JITTER, 0);
      slow_memory = 1'b1;
    end
    if (stalls || slow_memory) all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    if (stalls) begin
      to_core = `KMR_TIMEOUT_GAP;
      to_snoop = 2 * `KMR_TIMEOUT_GAP;
      to_req = 3 * `KMR_TIMEOUT_GAP;
      hang_limit = 30000;
      allowed_classes[ERR_TIMEOUT] = 1'b1;
      allowed_classes[ERR_CONTAIN] = 1'b1;
      allowed_classes[ERR_POISON] = 1'b1;
      all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    end
    start_system();
    start_log();
    kmr_sys_case_holder::reader = reader;
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++) begin
        command_t command = '{kind: CMD_CASE, core: 0, line: '0, knob: KNOB_VERBOSE, value: 0};
        push(s, c, command);
      end
    step(int'(last) + 8);
    wait_idle();
    check_inclusion("after the case");

    // the sweeper is a core the case does not use
    sweeper_socket = -1;
    for (int s = SOCKETS - 1; s >= 0; s--)
      for (int c = CLUSTERS - 1; c >= 0; c--)
        for (int k = CORES - 1; k >= 0; k--)
          if (!named[s][c][k] && sweeper_socket < 0) begin
            sweeper_socket = s;
            sweeper_cluster = c;
            sweeper_core = k;
          end
    if (sweeper_socket < 0) fail("every core takes part in the case, none is left for the sweep");
    coherence_sweep(lines, sweeper_socket, sweeper_cluster, sweeper_core);
    finish_test();
  endtask

endmodule
