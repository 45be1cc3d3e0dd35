`include "kmr_defs.vh"

module tb_four_socket
  import kmr_sys_pkg::*;
  import kmr_ref_pkg::*;
;

  localparam int SOCKETS = 4;
  localparam int PAIRS = 6;
  localparam longint COMPLETION_LIMIT = 4000;
  localparam longint FORWARD_LIMIT = 14;
  localparam real LOOKUP_LIMIT = 0.9;
  localparam real LINK_LOSS_LIMIT = 0.05;
  localparam real REMOTE_RATE_BUDGET = 1.3;
  localparam int CORRUPT_ONE_IN = 1000;
  localparam longint LOOKUPS_PER_ERROR = 10000;
  localparam int RATE_WARMUP = 3000;
  localparam longint RATE_WINDOW = 4000;
  localparam int FLIT_DATA = int'(`KMR_FLIT_DATA);
  localparam int SF_ENTRY_BITS = `KMR_SF_ENTRY_W;
  localparam int DIR_ENTRY_BITS = `KMR_DIR_ENTRY_W;
  localparam int PHY_OK = 0;
  localparam int PHY_FAIL = 1;
  localparam int ALIAS_LINES = 2 * `KMR_SF_WAYS;

  // race classes as the race counter numbers them
  localparam int RACE_FORWARD = 0;
  localparam int RACE_CROSS_CLUSTER = 1;
  localparam int RACE_WRITEBACK = 2;
  localparam int RACE_EVICT = 3;
  localparam int RACE_UPGRADE = 4;
  localparam int RACE_SF_EVICT = 5;
  localparam int RACE_DIR_EVICT = 6;

  kmr_sys_env #(.SOCKETS(SOCKETS)) u_env ();

  // port and memory taps of every socket
  localparam int ADDR_W = `KMR_AXI_ADDR_W;
  logic [SOCKETS-1:0][CLUSTERS-1:0] tap_req_valid;
  logic [SOCKETS-1:0][CLUSTERS*`KMR_CREQ_W-1:0] tap_req_msg;
  logic [SOCKETS-1:0][CLUSTERS-1:0] tap_snp_valid;
  logic [SOCKETS-1:0][CLUSTERS*`KMR_CSNP_W-1:0] tap_snp_msg;
  logic [SOCKETS-1:0][CLUSTERS-1:0] tap_rspu_valid;
  logic [SOCKETS-1:0][CLUSTERS*`KMR_CRSPU_W-1:0] tap_rspu_msg;
  logic [SOCKETS-1:0][CLUSTERS-1:0] tap_rspd_valid;
  logic [SOCKETS-1:0][CLUSTERS*`KMR_CRSPD_W-1:0] tap_rspd_msg;
  logic [SOCKETS-1:0][CLUSTERS-1:0] tap_datd_valid;
  logic [SOCKETS-1:0][CLUSTERS*`KMR_CDATD_W-1:0] tap_datd_msg;
  logic [SOCKETS-1:0][PORTS-1:0] tap_aw_valid;
  logic [SOCKETS-1:0][PORTS-1:0] tap_aw_ready;
  logic [SOCKETS-1:0][PORTS*ADDR_W-1:0] tap_aw_addr;
  logic [SOCKETS-1:0][PORTS-1:0] tap_ar_valid;
  logic [SOCKETS-1:0][PORTS-1:0] tap_ar_ready;
  logic [SOCKETS-1:0][PORTS*ADDR_W-1:0] tap_ar_addr;

  for (genvar s = 0; s < SOCKETS; s++) begin : g_tap
    assign tap_req_valid[s] = u_env.g_socket[s].u_socket.req_valid;
    assign tap_req_msg[s] = u_env.g_socket[s].u_socket.req_msg;
    assign tap_snp_valid[s] = u_env.g_socket[s].u_socket.snp_valid;
    assign tap_snp_msg[s] = u_env.g_socket[s].u_socket.snp_msg;
    assign tap_rspu_valid[s] = u_env.g_socket[s].u_socket.rspu_valid;
    assign tap_rspu_msg[s] = u_env.g_socket[s].u_socket.rspu_msg;
    assign tap_rspd_valid[s] = u_env.g_socket[s].u_socket.rspd_valid;
    assign tap_rspd_msg[s] = u_env.g_socket[s].u_socket.rspd_msg;
    assign tap_datd_valid[s] = u_env.g_socket[s].u_socket.datd_valid;
    assign tap_datd_msg[s] = u_env.g_socket[s].u_socket.datd_msg;
    assign tap_aw_valid[s] = u_env.g_socket[s].u_socket.awvalid;
    assign tap_aw_ready[s] = u_env.g_socket[s].u_socket.awready;
    assign tap_aw_addr[s] = u_env.g_socket[s].u_socket.awaddr;
    assign tap_ar_valid[s] = u_env.g_socket[s].u_socket.arvalid;
    assign tap_ar_ready[s] = u_env.g_socket[s].u_socket.arready;
    assign tap_ar_addr[s] = u_env.g_socket[s].u_socket.araddr;
  end

  kmr_sys4_link_ledger #(
      .PAIRS(PAIRS)
  ) u_ledger (
      .clk(u_env.clk),
      .a_ready(u_env.phy_a_ready),
      .b_ready(u_env.phy_b_ready),
      .a_tx_valid(u_env.phy_a_tx_valid),
      .a_tx_flit(u_env.phy_a_tx_flit),
      .b_tx_valid(u_env.phy_b_tx_valid),
      .b_tx_flit(u_env.phy_b_tx_flit),
      .a_rx_valid(u_env.phy_a_rx_valid),
      .a_rx_flit(u_env.phy_a_rx_flit),
      .b_rx_valid(u_env.phy_b_rx_valid),
      .b_rx_flit(u_env.phy_b_rx_flit)
  );

  kmr_sys4_race_count #(
      .SOCKETS(SOCKETS),
      .PAIRS  (PAIRS)
  ) u_races (
      .clk(u_env.clk),
      .rst(u_env.socket_rst),
      .req_valid(tap_req_valid),
      .req_msg(tap_req_msg),
      .snp_valid(tap_snp_valid),
      .snp_msg(tap_snp_msg),
      .rspu_valid(tap_rspu_valid),
      .rspu_msg(tap_rspu_msg),
      .rspd_valid(tap_rspd_valid),
      .rspd_msg(tap_rspd_msg),
      .datd_valid(tap_datd_valid),
      .datd_msg(tap_datd_msg),
      .aw_valid(tap_aw_valid),
      .aw_ready(tap_aw_ready),
      .aw_addr(tap_aw_addr),
      .ar_valid(tap_ar_valid),
      .ar_ready(tap_ar_ready),
      .ar_addr(tap_ar_addr),
      .a_tx_valid(u_env.phy_a_tx_valid),
      .a_tx_flit(u_env.phy_a_tx_flit),
      .b_tx_valid(u_env.phy_b_tx_valid),
      .b_tx_flit(u_env.phy_b_tx_flit)
  );

  final u_ledger.summary();

  // calls into one cluster model that the command queue does not carry
  typedef enum int {
    CALL_POISON,
    CALL_HOLD_DATA,
    CALL_SURPLUS,
    CALL_LOOP,
    CALL_END_LOOPS,
    CALL_RELEASE,
    CALL_CHAIN,
    CALL_STOP_LOOPS
  } model_call_e;

  typedef struct {
    model_call_e kind;
    int index;
    line_t line;
    int value;
  } model_call_t;

  // down channels as the cluster model numbers them
  localparam int DOWN_SNP = 0;
  localparam int DOWN_RSP = 1;
  localparam int DOWN_DAT = 2;

  model_call_t model_calls[SOCKETS][CLUSTERS][$];

  // cycles from a CompAck of a store chain to the next store of the chain
  localparam int CHAIN_GAP_MIN = 2;
  localparam int CHAIN_GAP_MAX = 6;

  for (genvar s = 0; s < SOCKETS; s++) begin : g_call
    for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
      always @(posedge u_env.clk) begin
        model_call_t call;
        while (model_calls[s][c].size() != 0) begin
          call = model_calls[s][c].pop_front();
          case (call.kind)
            CALL_POISON:
            u_env.g_socket[s].u_socket.g_cluster[c].u_cluster.poison_beats(call.index, call.line,
                                                                           2'(call.value));
            CALL_HOLD_DATA:
            u_env.g_socket[s].u_socket.g_cluster[c].u_cluster.hold_data(call.index,
                                                                        call.value != 0);
            CALL_LOOP:
            u_env.g_socket[s].u_socket.g_cluster[c].u_cluster.loop_store(call.index, call.line,
                                                                         call.value);
            CALL_END_LOOPS: u_env.g_socket[s].u_socket.g_cluster[c].u_cluster.end_loops();
            CALL_RELEASE:
            u_env.g_socket[s].u_socket.g_cluster[c].u_cluster.loop_release(call.index, call.line,
                                                                           call.value != 0);
            CALL_CHAIN:
            u_env.g_socket[s].u_socket.g_cluster[c].u_cluster.loop_chain(call.index, call.line,
                                                                         CHAIN_GAP_MIN,
                                                                         CHAIN_GAP_MAX,
                                                                         call.value != 0);
            CALL_STOP_LOOPS: u_env.g_socket[s].u_socket.g_cluster[c].u_cluster.stop_loops();
            default:
            u_env.g_socket[s].u_socket.g_cluster[c].u_cluster.surplus_credits(call.index,
                                                                              call.value);
          endcase
        end
      end
    end
  end

  // error rates of the memory models, read and write, and the bursts they answered with an error
  int memory_error_rate[SOCKETS][PORTS][2];
  longint memory_errors[SOCKETS][PORTS][2];

  for (genvar s = 0; s < SOCKETS; s++) begin : g_memory_call
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      always @(posedge u_env.clk) begin
        u_env.g_socket[s].u_socket.g_memory[p].u_memory.read_error_per_million =
            memory_error_rate[s][p][0];
        u_env.g_socket[s].u_socket.g_memory[p].u_memory.write_error_per_million =
            memory_error_rate[s][p][1];
        memory_errors[s][p][0] = u_env.g_socket[s].u_socket.g_memory[p].u_memory.read_errors;
        memory_errors[s][p][1] = u_env.g_socket[s].u_socket.g_memory[p].u_memory.write_errors;
      end
    end
  end

  function automatic void model_call(int s, int c, model_call_e kind, int index, line_t line,
                                     int value);
    model_call_t call = '{kind: kind, index: index, line: line, value: value};
    model_calls[s][c].push_back(call);
  endfunction

  // the message ledger must balance before a link test ends
  function automatic void check_ledger(string when);
    string problem = u_ledger.check();
    if (problem != "") fail($sformatf("message ledger %s: %s", when, problem));
    u_ledger.summary();
  endfunction

  function automatic line_t home_line(int s, int index);
    return u_env.home_line(s, index);
  endfunction

  function automatic void fail(string text);
    u_env.fail(text);
  endfunction

  function automatic longint worst_completion();
    longint worst = 0;
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++)
    if (cluster_status[s][c].latency_max > worst) worst = cluster_status[s][c].latency_max;
    return worst;
  endfunction

  function automatic longint requests_sent();
    longint total = 0;
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++) total += cluster_status[s][c].requests;
    return total;
  endfunction

  // every core of the system issues one operation on one line in the same cycle
  task automatic one_line_burst(line_t line, int reading_socket, bit mixed);
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++)
        for (int k = 0; k < CORES; k++) begin
          if (!mixed) u_env.st(s, c, k, line);
          else if (s == reading_socket || (c == 0 && k == 0)) u_env.ld(s, c, k, line);
          else u_env.st(s, c, k, line);
        end
    u_env.wait_idle();
  endtask

  // The request that waited longest at the ports for its completion, which is its fill, Comp or
  // WbGo, or for a forward the requester's CompAck, sent within 2 cycles of the forwarded data.
  function automatic void find_slowest(output port_event_t slowest, output longint worst,
                                      output longint finished);
    worst = -1;
    finished = -1;
    foreach (port_log[index]) begin
      port_event_t request = port_log[index];
      longint done = -1;
      if (request.channel != CH_REQ) continue;
      for (int later = index + 1; later < port_log.size() && done < 0; later++) begin
        port_event_t entry = port_log[later];
        if (entry.socket != request.socket || entry.cluster != request.cluster ||
            entry.id != request.id)
          continue;
        if (entry.channel == CH_DATD || entry.channel == CH_RSPD ||
            (entry.channel == CH_RSPU && entry.op == OP_COMP_ACK && entry.core == request.core))
          done = entry.cycle;
      end
      if (done >= 0 && done - request.cycle > worst) begin
        worst = done - request.cycle;
        finished = done;
        slowest = request;
      end
    end
  endfunction

  function automatic string slowest_request();
    port_event_t slowest;
    longint worst;
    longint finished;
    find_slowest(slowest, worst, finished);
    if (worst < 0) return "no request completed";
    return $sformatf(
        "core %0d.%0d.%0d, request %0d of op %0d for line %h, sent at cycle %0d and completed at %0d",
        slowest.socket,
        slowest.cluster,
        slowest.core,
        slowest.id,
        slowest.op,
        slowest.line,
        slowest.cycle,
        finished
    );
  endfunction

  // every logged port and link event, for +line_trace
  function automatic void print_trace();
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      $display(
          "TRACE port %0d %0d.%0d ch %0d op %0d core %0d id %0d req_core %0d line %h state %0d",
          entry.cycle, entry.socket, entry.cluster, entry.channel, entry.op, entry.core, entry.id,
          entry.req_core, entry.line, entry.state);
    end
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      $display("TRACE link %0d %0d>%0d op %0d data %0d beat %0d line %h tag %0d src %0d state %0d",
               entry.cycle, entry.from_socket, entry.to_socket, entry.op, entry.data, entry.beat,
               entry.line, entry.tag, entry.src_tag, entry.state);
    end
  endfunction

  task automatic check_completion_bound();
    longint worst = worst_completion();
    $display("MEASURED worst_completion %0d", worst);
    if ($test$plusargs("line_trace")) print_trace();
    if (worst > COMPLETION_LIMIT)
      fail($sformatf(
           "a request took %0d cycles to complete, the specification's bound is %0d (slowest at the ports: %s)",
           worst,
           COMPLETION_LIMIT,
           slowest_request()
           ));
  endtask

  // every core stores to one line, once per home socket
  task automatic all_cores_one_line();
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.start_system();
    u_env.start_log();
    for (int home = 0; home < SOCKETS; home++) one_line_burst(home_line(home, 800), 0, 1'b0);
    check_completion_bound();
    u_env.finish_test();
  endtask

  // one socket reads while the three others mostly write, all on one line
  task automatic one_line_mixed();
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.start_system();
    u_env.start_log();
    for (int round = 0; round < SOCKETS; round++)
      one_line_burst(home_line((round + 1) % SOCKETS, 810 + round), round, 1'b1);
    check_completion_bound();
    u_env.finish_test();
  endtask

  // corruption of one flit in CORRUPT_ONE_IN on every link, against clean phases of the same shape
  task automatic set_corruption(int one_in);
    for (int p = 0; p < PAIRS; p++)
      for (int d = 0; d < 2; d++) u_env.u_phy.set_corrupt_rate(p, d, one_in);
  endtask

  task automatic traffic_phase(int pool_offset, int count, output longint requests,
                               output longint cycles);
    line_t  lines [$];
    longint start;
    u_env.hot_pool(lines, 64, pool_offset);
    requests = -requests_sent();
    start = u_env.cycle_now();
    u_env.start_random_all(lines, count);
    u_env.wait_idle();
    cycles = u_env.cycle_now() - start;
    requests += requests_sent();
  endtask

  task automatic link_errors(int count);
    longint requests;
    longint cycles;
    longint clean_requests = 0;
    longint clean_cycles = 0;
    longint noisy_requests = 0;
    longint noisy_cycles = 0;
    longint corrupted = 0;
    longint carried = 0;
    longint replayed = 0;
    longint second_beats = 0;
    real clean_rate;
    real noisy_rate;
    real loss;
    int replay_logs;

    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 4000);
    u_ledger.strict = 1'b1;
    u_env.start_system();

    // clean and corrupted phases alternate on fresh pools of the same shape
    for (int phase = 0; phase < 4; phase++) begin
      longint delivered[PAIRS][2];
      set_corruption(phase % 2 == 1 ? CORRUPT_ONE_IN : 0);
      foreach (delivered[p, d]) delivered[p][d] = link_stats[p][d].accepted;
      traffic_phase(64 * (phase + 1), count, requests, cycles);
      note_phase(phase, requests, cycles);
      foreach (delivered[p, d])
      $display(
          "phase %0d link pair %0d direction %0d: %0.3f flits delivered per cycle",
          phase,
          p,
          d,
          real'(link_stats[p][d].accepted - delivered[p][d]) / real'(cycles)
      );
      if (phase % 2 == 1) begin
        noisy_requests += requests;
        noisy_cycles += cycles;
      end else begin
        clean_requests += requests;
        clean_cycles += cycles;
      end
    end
    set_corruption(0);
    for (int p = 0; p < PAIRS; p++)
      for (int d = 0; d < 2; d++) begin
        corrupted += u_env.u_phy.corrupted_total(p, d);
        carried += u_env.u_phy.carried_total(p, d);
        replayed += link_stats[p][d].replayed;
      end

    // flits in the middle of data, forced on every link
    for (int p = 0; p < PAIRS; p++)
      for (int d = 0; d < 2; d++) u_env.u_phy.corrupt_next(p, d, FLIT_DATA, 1);
    traffic_phase(64 * 5, count / 4 + 1, requests, cycles);
    for (int p = 0; p < PAIRS; p++)
      for (int d = 0; d < 2; d++) second_beats += u_env.u_phy.corrupted_beat[p][d][1];

    clean_rate = real'(clean_requests) / real'(clean_cycles);
    noisy_rate = real'(noisy_requests) / real'(noisy_cycles);
    loss = 1.0 - noisy_rate / clean_rate;
    $display(
        "link errors: %0d of %0d flits corrupted, %0d replayed, %0d second data beats corrupted",
        corrupted, carried, replayed, second_beats);
    $display(
        "MEASURED link_error_throughput_loss %0.2f%% (clean %0.4f, corrupted %0.4f requests per cycle)",
        100.0 * loss, clean_rate, noisy_rate);
    if (corrupted == 0) fail("the PHY corrupted no flit");
    if (second_beats == 0) fail("no second data beat was corrupted");
    replay_logs = 0;
    for (int s = 0; s < SOCKETS; s++) begin
      int count_logged;
      u_env.log_count(s, ERR_LINK_REPLAY, count_logged);
      replay_logs += count_logged;
    end
    if (replay_logs == 0) fail("corrupted flits were not logged in LINK_REPLAY");
    if (loss > LINK_LOSS_LIMIT)
      fail($sformatf("throughput loss %0.2f%% is above the specification's 5%%", 100.0 * loss));
    check_ledger("after the corrupted phases");
    u_env.finish_test();
  endtask

  function automatic void note_phase(int phase, longint requests, longint cycles);
    u_env.note($sformatf(
               "phase %0d (%s): %0d requests in %0d cycles",
               phase,
               phase % 2 == 1 ? "corrupted" : "clean",
               requests,
               cycles
               ));
  endfunction

  // array errors armed through INJECT at one per LOOKUPS_PER_ERROR request lookups of a socket
  int injected[SOCKETS][4];
  int armed_count;
  int abandoned;
  bit injecting;
  bit abandon;

  task automatic injector(int s);
    longint next_at = LOOKUPS_PER_ERROR;
    bit armed = 1'b0;
    int armed_class = 0;
    bit [31:0] data;
    bit [31:0] value;
    longint lookups;
    while (injecting || armed) begin
      u_env.step(500);
      if (armed) begin
        u_env.apb_read(s, REG_INJECT, data);
        if (!data[INJECT_ARM]) begin
          injected[s][armed_class]++;
          armed = 1'b0;
          armed_count--;
        end else if (abandon) begin
          u_env.apb_write(s, REG_INJECT, 0);
          armed = 1'b0;
          armed_count--;
          abandoned++;
        end
        continue;
      end
      if (!injecting) break;
      lookups = 0;
      for (int k = 0; k < CLUSTERS; k++) begin
        u_env.apb_read(s, reg_perf_lookup(k), data);
        lookups += longint'(data);
      end
      if (lookups < next_at) continue;
      next_at += LOOKUPS_PER_ERROR;
      value = '0;
      value[INJECT_ARM] = 1'b1;
      value[INJECT_TARGET] = $urandom_range(3) == 0;
      value[INJECT_DOUBLE] = $urandom_range(3) == 0;
      value[INJECT_SLICE_LO+:2] = 2'($urandom_range(3));
      value[INJECT_CLUSTER_LO+:2] = 2'($urandom_range(3));
      value[INJECT_BIT_LO+:6] =
          6'($urandom_range(value[INJECT_TARGET] ? DIR_ENTRY_BITS - 1 : SF_ENTRY_BITS - 1));
      armed_class = value[INJECT_TARGET] ? (value[INJECT_DOUBLE] ? ERR_DIR_UE : ERR_DIR_CE) :
          (value[INJECT_DOUBLE] ? ERR_SF_UE : ERR_SF_CE);
      u_env.apb_write(s, REG_INJECT, value);
      armed = 1'b1;
      armed_count++;
    end
  endtask

  task automatic array_errors(int count);
    line_t lines[$];
    line_t aliases[$];
    int logged;
    int total = 0;
    int rounds = 0;

    u_env.allowed_classes[ERR_SF_CE]  = 1'b1;
    u_env.allowed_classes[ERR_SF_UE]  = 1'b1;
    u_env.allowed_classes[ERR_DIR_CE] = 1'b1;
    u_env.allowed_classes[ERR_DIR_UE] = 1'b1;
    foreach (injected[s, n]) injected[s][n] = 0;
    armed_count = 0;
    abandoned = 0;
    abandon = 1'b0;
    u_env.start_system();
    for (int s = 0; s < SOCKETS; s++) u_env.apb_write(s, REG_PERF_CTRL, 32'h3);
    u_env.hot_pool(lines);
    kmr_case_reader::alias_pool(aliases, ALIAS_LINES);
    foreach (aliases[i]) lines.push_back(aliases[i]);

    injecting = 1'b1;
    for (int s = 0; s < SOCKETS; s++) begin
      fork
        automatic int socket = s;
        injector(socket);
      join_none
    end
    u_env.start_random_all(lines, count);
    u_env.wait_idle();
    injecting = 1'b0;

    // an armed error waits for the next write to its array
    while (rounds < 5) begin
      u_env.step(1200);
      if (armed_count == 0) break;
      u_env.start_random_all(lines, 20);
      u_env.wait_idle();
      rounds++;
    end
    abandon = 1'b1;
    wait fork;
    if (abandoned != 0)
      $display("%0d armed errors were never written to their array and were disarmed", abandoned);
    u_env.coherence_sweep(lines, 0, 3, 7);

    // a scrub pass reads every set, so every injected error must be in the logs
    for (int s = 0; s < SOCKETS; s++) u_env.apb_write(s, REG_SCRUB, 1);
    u_env.step(2 * `KMR_DIR_SLICE_SETS + 1000);
    for (int s = 0; s < SOCKETS; s++)
      for (int n = 0; n < 4; n++) begin
        u_env.log_count(s, n, logged);
        total += injected[s][n];
        $display("socket %0d %s: %0d injected, %0d logged", s, class_name(n), injected[s][n],
                 logged);
        if (logged != injected[s][n])
          fail($sformatf(
               "socket %0d logged %0d %s errors, %0d were injected",
               s,
               logged,
               class_name(
                   n
               ),
               injected[s][n]
               ));
      end
    $display("MEASURED array_errors_injected %0d", total);
    if (total == 0) fail("no array error was injected");
    u_env.finish_test();
  endtask

  // every port offers a conflict-free request each cycle: half ReadShared forwarded inside the
  // cluster, half Evict, on lines homed at the requesting socket and spread over the four slices
  task automatic lookup_rate(int lines_per_cluster);
    localparam int DISTANCE = 64;
    localparam int IDS = 1 << `KMR_REQID_W;
    line_t lines[SOCKETS][CLUSTERS][$];
    bit [31:0] cycles[SOCKETS];
    bit [31:0] lookups[SOCKETS][CLUSTERS];
    real worst[CLUSTERS];
    longint target[SOCKETS][CLUSTERS];
    bit issued;

    // what each port saw in the window, from its REQ, SNP and RSP channels and the cluster's credits
    longint window = 0;
    longint sent[SOCKETS][CLUSTERS];
    longint starved[SOCKETS][CLUSTERS];
    longint held[SOCKETS][CLUSTERS];
    longint rsp_up[SOCKETS][CLUSTERS];
    longint rsp_starved[SOCKETS][CLUSTERS];
    longint sent_at[SOCKETS][CLUSTERS][IDS];
    longint snooped_at[SOCKETS][CLUSTERS][IDS];
    bit reading[SOCKETS][CLUSTERS][IDS];
    longint to_snoop[SOCKETS][CLUSTERS][2];
    longint to_compack[SOCKETS][CLUSTERS][2];
    longint to_comp[SOCKETS][CLUSTERS][2];

    u_env.start_system();
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++)
        for (int j = 0; j < lines_per_cluster; j++) begin
          lines[s][c].push_back(spread_line(s, (j + c) % `KMR_SLICES, 100000 + 4096 * c + j));
          u_env.ld(s, c, j % CORES, lines[s][c][j]);
        end
    u_env.wait_idle();

    for (int s = 0; s < SOCKETS; s++) u_env.apb_write(s, REG_PERF_CTRL, 32'h3);
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++) begin
        target[s][c] = socket_status[s].requests[c] + 2 * lines_per_cluster;
        for (int j = 0; j < lines_per_cluster + DISTANCE; j++) begin
          if (j < lines_per_cluster) u_env.ld(s, c, (j + 1) % CORES, lines[s][c][j]);
          if (j >= DISTANCE) u_env.ev(s, c, (j - DISTANCE) % CORES, lines[s][c][j-DISTANCE]);
        end
      end

    foreach (sent[s, c]) begin
      sent[s][c] = 0;
      starved[s][c] = 0;
      held[s][c] = 0;
      rsp_up[s][c] = 0;
      rsp_starved[s][c] = 0;
      for (int k = 0; k < 2; k++) begin
        to_snoop[s][c][k] = 0;
        to_compack[s][c][k] = 0;
        to_comp[s][c][k] = 0;
      end
      for (int id = 0; id < IDS; id++) reading[s][c][id] = 1'b0;
    end

    // the window closes when every port has sent its last request
    do begin
      u_env.step(1);
      window++;
      for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++) begin
        cluster_status_t status = cluster_status[s][c];
        bit [`KMR_CREQ_W-1:0] req = tap_req_msg[s][c*`KMR_CREQ_W+:`KMR_CREQ_W];
        bit [`KMR_CSNP_W-1:0] snp = tap_snp_msg[s][c*`KMR_CSNP_W+:`KMR_CSNP_W];
        bit [`KMR_CRSPU_W-1:0] rspu = tap_rspu_msg[s][c*`KMR_CRSPU_W+:`KMR_CRSPU_W];
        bit [`KMR_CRSPD_W-1:0] rspd = tap_rspd_msg[s][c*`KMR_CRSPD_W+:`KMR_CRSPD_W];
        int id;
        if (tap_req_valid[s][c]) begin
          id = int'(req[`KMR_CREQ_REQID]);
          sent[s][c]++;
          sent_at[s][c][id] = window;
          snooped_at[s][c][id] = -1;
          reading[s][c][id] = int'(req[`KMR_CREQ_OP]) == OP_READ_SHARED;
        end else if (status.req_credits == 0) starved[s][c]++;
        held[s][c] += longint'(`KMR_CL_REQ_CREDITS) - longint'(status.req_credits);
        if (tap_snp_valid[s][c] && int'(snp[`KMR_CSNP_OP]) == OP_SNP_FWD_SHARED) begin
          id = int'(snp[`KMR_CSNP_REQID]);
          if (reading[s][c][id] && snooped_at[s][c][id] < 0) begin
            snooped_at[s][c][id] = window;
            to_snoop[s][c][0] += window - sent_at[s][c][id];
            to_snoop[s][c][1]++;
          end
        end
        if (tap_rspu_valid[s][c]) begin
          rsp_up[s][c]++;
          id = int'(rspu[`KMR_REQID_W-1:0]);
          if (int'(rspu[`KMR_CRSPU_OP]) == int'(`KMR_OP_COMP_ACK) && reading[s][c][id] &&
              snooped_at[s][c][id] >= 0) begin
            to_compack[s][c][0] += window - snooped_at[s][c][id];
            to_compack[s][c][1]++;
            reading[s][c][id] = 1'b0;
          end
        end
        if (status.rsp_credits == 0) rsp_starved[s][c]++;
        if (tap_rspd_valid[s][c] && rspd[`KMR_CRSPD_OP] == `KMR_OP_COMP) begin
          id = int'(rspd[`KMR_CRSPD_REQID]);
          if (!reading[s][c][id]) begin
            to_comp[s][c][0] += window - sent_at[s][c][id];
            to_comp[s][c][1]++;
          end
        end
      end
      issued = 1'b1;
      for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++)
      if (socket_status[s].requests[c] < target[s][c]) issued = 1'b0;
    end while (!issued);
    for (int s = 0; s < SOCKETS; s++) u_env.apb_write(s, REG_PERF_CTRL, 32'h0);
    for (int s = 0; s < SOCKETS; s++) begin
      u_env.apb_read(s, REG_PERF_CYCLES, cycles[s]);
      for (int c = 0; c < CLUSTERS; c++) u_env.apb_read(s, reg_perf_lookup(c), lookups[s][c]);
    end
    u_env.wait_idle();

    for (int c = 0; c < CLUSTERS; c++) begin
      worst[c] = 2.0;
      for (int s = 0; s < SOCKETS; s++) begin
        real rate = cycles[s] == 0 ? 0.0 : real'(lookups[s][c]) / real'(cycles[s]);
        real request_rate = real'(sent[s][c]) / real'(window);
        $display("socket %0d port %0d: %0d lookups in %0d cycles (%0.3f)", s, c, lookups[s][c],
                 cycles[s], rate);
        $display("socket %0d port %0d: %0d requests in %0d cycles (%0.3f), no REQ credit in %0.1f%% of cycles, a credit and no request in %0.1f%%",
                 s, c, sent[s][c], window, request_rate, 100.0 * real'(starved[s][c]) / real'(window),
                 100.0 * real'(window - sent[s][c] - starved[s][c]) / real'(window));
        $display("socket %0d port %0d: %0.1f requests held, %0.1f cycles each, ReadShared to SnpFwdShared %0.1f cycles, SnpFwdShared to CompAck %0.1f, Evict to Comp %0.1f",
                 s, c, real'(held[s][c]) / real'(window), real'(held[s][c]) / real'(sent[s][c]),
                 real'(to_snoop[s][c][0]) / real'(to_snoop[s][c][1]),
                 real'(to_compack[s][c][0]) / real'(to_compack[s][c][1]),
                 real'(to_comp[s][c][0]) / real'(to_comp[s][c][1]));
        $display("socket %0d port %0d: RSP up %0.3f messages per cycle, no RSP up credit in %0.1f%% of cycles",
                 s, c, real'(rsp_up[s][c]) / real'(window), 100.0 * real'(rsp_starved[s][c]) / real'(window));
        if (rate < worst[c]) worst[c] = rate;
      end
    end
    for (int c = 0; c < CLUSTERS; c++) $display("MEASURED lookup_rate_port%0d %0.3f", c, worst[c]);
    for (int c = 0; c < CLUSTERS; c++)
      if (worst[c] < LOOKUP_LIMIT)
        fail($sformatf(
             "port %0d made %0.3f lookups per cycle, the specification's minimum is %0.1f",
             c,
             worst[c],
             LOOKUP_LIMIT
             ));
    u_env.finish_test();
  endtask

  // remote fills of socket 0 from the three other homes, with evictions in steady state
  task automatic remote_line_rate(int count);
    line_t lines[$];
    longint fills_start;
    longint fills_end;
    longint window;
    real rate;

    for (int c = 0; c < CLUSTERS; c++) begin
      u_env.cluster_knob(0, c, KNOB_ISSUE_PERCENT, 100);
      u_env.cluster_knob(0, c, KNOB_LOAD_PERCENT, 100);
      u_env.cluster_knob(0, c, KNOB_STORE_PERCENT, 0);
      u_env.cluster_knob(0, c, KNOB_CAPACITY, 16);
    end
    u_env.start_system();
    for (int i = 0; i < 30000; i++)
      lines.push_back(spread_line(1 + i % 3, (i / 3) % 4, 200000 + i));
    for (int c = 0; c < CLUSTERS; c++) u_env.start_random(0, c, lines, count);

    // skip the warm-up, then count fills over the middle of the run
    u_env.step(RATE_WARMUP);
    fills_start = socket_fills(0);
    window = RATE_WINDOW;
    u_env.step(int'(RATE_WINDOW));
    fills_end = socket_fills(0);
    for (int c = 0; c < CLUSTERS; c++)
      if (cluster_status[0][c].idle)
        fail($sformatf(
             "cluster 0.%0d ran out of traffic inside the window, +ops=%0d is too small", c, count
             ));
    rate = real'(fills_end - fills_start) / real'(window);
    u_env.wait_idle();
    $display("MEASURED remote_line_rate %0.3f (%0d fills in %0d cycles)", rate,
             fills_end - fills_start, window);
    $display("remote line rate %0.3f against the sizing figure of about %0.1f lines per cycle (%s)",
             rate, REMOTE_RATE_BUDGET, rate < REMOTE_RATE_BUDGET ? "below" : "met");
    u_env.finish_test();
  endtask

  function automatic longint socket_fills(int s);
    longint total = 0;
    for (int c = 0; c < CLUSTERS; c++) total += cluster_status[s][c].fills;
    return total;
  endfunction

  // two sockets park cross-cluster reads on sets that their own escalated reads filled, while
  // home snoops for those lines cross
  task automatic parked_alias_crossed();
    localparam int WAYS = `KMR_SF_WAYS;
    line_t lines[$];
    u_env.hang_limit = 40000;
    u_env.start_system();
    kmr_case_reader::alias_pool(lines, 2 * WAYS);
    for (int i = 0; i < WAYS; i++) begin
      u_env.ld(0, 0, i % CORES, lines[i]);
      u_env.ld(0, 1, i % CORES, lines[WAYS+i]);
      u_env.ld(1, 0, i % CORES, lines[WAYS+i]);
      u_env.ld(1, 1, i % CORES, lines[i]);
    end
    u_env.wait_idle();
    for (int i = 0; i < WAYS; i++) begin
      u_env.ld(0, 1, i % CORES, lines[i]);
      u_env.ld(1, 1, i % CORES, lines[WAYS+i]);
      u_env.st(0, 2, i % CORES, lines[i]);
      u_env.st(1, 2, i % CORES, lines[WAYS+i]);
    end
    u_env.wait_idle();
    u_env.coherence_sweep(lines, 3, 3, 7);
    u_env.finish_test();
  endtask

  // After a lone reset of socket 1, its home opens only when the others can no longer hold its
  // lines.
  task automatic lone_reset_home_lines();
    localparam int RESET = 1;
    line_t owned[$];
    line_t shared[$];
    longint sweep_done = -1;
    longint home_open = -1;
    bit [31:0] data;
    longint hold_cycles;

    u_env.hold_units = 8;
    hold_cycles = 8 * `KMR_HOLD_UNIT;
    u_env.allowed_classes[ERR_LINK_DOWN] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    for (int s = 0; s < SOCKETS; s++)
      u_env.contain_link_allowed[s] = s == RESET ? 3'b111 : 3'(1 << u_env.link_toward(s, RESET));
    u_env.hang_limit = 120000;
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.start_system();
    u_env.start_log();
    for (int i = 0; i < 8; i++) begin
      owned.push_back(home_line(RESET, 960 + i));
      shared.push_back(home_line(RESET, 970 + i));
      u_env.st(i < 4 ? 0 : 2, i % CLUSTERS, i, owned[i]);
      u_env.ld(3, i % CLUSTERS, i, shared[i]);
      u_env.ld(0, (i + 1) % CLUSTERS, i, shared[i]);
    end
    u_env.wait_idle();
    for (int p = 0; p < PAIRS; p++)
      if (u_env.pair_a_socket(p) == RESET || u_env.pair_b_socket(p) == RESET) link_lost[p] = 1'b1;
    u_env.reset_socket_alone(RESET, 16);
    for (int i = 0; i < 8; i++) begin
      u_env.ld(RESET, i % CLUSTERS, i, owned[i]);
      u_env.ld(RESET, (i + 2) % CLUSTERS, i, shared[i]);
    end
    u_env.configure_socket(RESET);

    // watch the sweep end and the home open
    while (home_open < 0) begin
      u_env.apb_read(RESET, REG_STATUS, data);
      if (data[STATUS_SWEEP_DONE] && sweep_done < 0) sweep_done = u_env.cycle_now();
      if (data[STATUS_HOME_OPEN]) begin
        home_open = u_env.cycle_now();
        for (int i = 0; i < 8; i++)
        for (int s = 0; s < SOCKETS; s++) begin
          if (s == RESET) continue;
          u_env.expect_socket_clear(s, owned[i], "home open after a lone reset");
          u_env.expect_socket_clear(s, shared[i], "home open after a lone reset");
        end
      end
      if (u_env.cycle_now() - sweep_done > 200000 && sweep_done >= 0)
        fail("the home of the reset socket did not open");
    end
    if (sweep_done < 0 || home_open - sweep_done < hold_cycles - 32)
      fail($sformatf(
           "the reset socket's home opened %0d cycles after its sweep, HOLD is %0d",
           home_open - sweep_done,
           hold_cycles
           ));
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == RESET && entry.channel == CH_DATD && entry.cycle < home_open - 32)
        foreach (owned[i])
        if (entry.line == owned[i] || entry.line == shared[i])
          fail($sformatf(
               "line %h of the reset home was filled at cycle %0d, before the home opened at %0d",
               entry.line,
               entry.cycle,
               home_open
               ));
    end
    u_env.wait_idle(400000);
    u_env.finish_test();
  endtask

  // Every flit from socket 0 toward socket 1 is corrupted until the link retrains. The sending end
  // must start eight replays in a row, retrain, and resume with the oldest unacknowledged flit.
  task automatic link_retrain_resume(int count);
    localparam int PAIR = 0;
    line_t lines[$];
    longint start;
    longint requested = -1;
    longint last_ack_change;
    int in_a_row = 0;
    int logged;
    bit [31:0] data;

    u_env.allowed_classes[ERR_LINK_REPLAY]  = 1'b1;
    u_env.allowed_classes[ERR_LINK_RETRAIN] = 1'b1;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.hang_limit = 40000;
    u_ledger.strict  = 1'b1;
    u_env.start_system();
    u_env.hot_pool(lines);
    u_env.start_random_all(lines, count);
    u_env.step(500);

    // reads of socket 1 lines keep flits of socket 0 unacknowledged
    u_env.u_phy.set_retrain(PAIR, 64, PHY_OK, PHY_OK);
    start = u_env.cycle_now();
    u_env.u_phy.set_corrupt_all(PAIR, 0, 1'b1, 1'b1);
    for (int c = 0; c < CLUSTERS; c++) u_env.ld(0, c, 7, home_line(1, 1200 + c));
    while (requested < 0) begin
      u_env.step(1);
      if (u_env.phy_a_retrain_req[PAIR] === 1'b1) requested = u_env.cycle_now();
      else if (u_env.phy_b_retrain_req[PAIR] === 1'b1)
        fail("socket 1, whose flits arrive intact, asked for the retrain");
      else if (u_env.cycle_now() - start > 40000)
        fail("no retrain within 40000 cycles of a lane that corrupts every flit");
    end

    // replays since the last advance of ACK seen by socket 0
    last_ack_change = u_ledger.ack_changed[PAIR][0];
    foreach (u_ledger.replay_cycles[PAIR][0][i])
      if (u_ledger.replay_cycles[PAIR][0][i] > last_ack_change &&
        u_ledger.replay_cycles[PAIR][0][i] < requested)
        in_a_row++;
    $display(
        "MEASURED retrain_after_replays %0d (retrain requested %0d cycles after the first bad flit)",
        in_a_row, requested - start);
    if (in_a_row != 8)
      fail($sformatf(
           "socket 0 retrained after %0d replays in a row, the specification's count is 8", in_a_row
           ));

    u_env.wait_idle();
    if (u_env.u_phy.retrains[PAIR][0] != 1 || u_env.u_phy.retrains[PAIR][1] != 0)
      fail($sformatf(
           "the pair saw %0d retrains at socket 0 and %0d at socket 1, expected 1 and 0",
           u_env.u_phy.retrains[PAIR][0],
           u_env.u_phy.retrains[PAIR][1]
           ));
    if (u_ledger.resumes[PAIR][0] == 0) fail("socket 0 sent no sequenced flit after the retrain");
    if (!u_ledger.resume_replayed[PAIR][0] ||
        u_ledger.resume_seq[PAIR][0] != u_ledger.resume_oldest[PAIR][0])
      fail($sformatf(
           "socket 0 resumed with sequence %0d (%s), the oldest unacknowledged flit was %0d",
           u_ledger.resume_seq[PAIR][0],
           u_ledger.resume_replayed[PAIR][0] ? "replayed" : "new",
           u_ledger.resume_oldest[PAIR][0]
           ));
    u_env.log_count(0, ERR_LINK_RETRAIN, logged);
    if (logged != 1) fail($sformatf("socket 0 logged %0d retrains, expected 1", logged));
    for (int s = 1; s < SOCKETS; s++) begin
      u_env.log_count(s, ERR_LINK_RETRAIN, logged);
      if (logged != 0) fail($sformatf("socket %0d logged %0d retrains, expected none", s, logged));
    end
    for (int s = 0; s < SOCKETS; s++)
      u_env.expect_register(s, REG_STATUS, 32'h7 << STATUS_LINK_UP, 32'h77 << STATUS_LINK_UP,
                            "links up and none down after the retrain");
    check_ledger("after the retrain");
    u_env.finish_test();
  endtask

  // Clean and corrupted phases run exactly the same operations on pools of the same shape. The
  // flits that one link direction carries in a phase follow the protocol's timing and differ by a
  // few percent between clean phases, so the clean comparison is made on requests per cycle, and
  // each link direction is judged by the share of its sent flits that replays take.
  int unsigned draw_state;

  function automatic int draw(int range);
    draw_state = draw_state * 32'd1664525 + 32'd1013904223;
    return int'(draw_state >> 8) % range;
  endfunction

  task automatic same_traffic(int pool_offset, int count, output longint requests,
                              output longint cycles, output longint flits[PAIRS][2],
                              output longint sent[PAIRS][2]);
    line_t lines[$];
    longint start;
    longint first_flits[PAIRS][2];
    longint first_sent[PAIRS][2];
    u_env.hot_pool(lines, 64, pool_offset);
    draw_state = 32'h4b4d_0001;
    foreach (first_flits[p, d]) begin
      first_flits[p][d] = link_stats[p][d].accepted;
      first_sent[p][d]  = link_stats[p][d].new_flits + link_stats[p][d].replayed;
    end
    requests = -requests_sent();
    start = u_env.cycle_now();
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++)
        for (int k = 0; k < CORES; k++)
          for (int i = 0; i < count; i++) begin
            int pick = draw(100);
            line_t line = lines[draw(64)];
            if (pick < 55) u_env.ld(s, c, k, line);
            else if (pick < 90) u_env.st(s, c, k, line);
            else u_env.ev(s, c, k, line);
          end
    u_env.wait_idle();
    cycles = u_env.cycle_now() - start;
    requests += requests_sent();
    foreach (flits[p, d]) begin
      flits[p][d] = link_stats[p][d].accepted - first_flits[p][d];
      sent[p][d]  = link_stats[p][d].new_flits + link_stats[p][d].replayed - first_sent[p][d];
    end
  endtask

  task automatic link_error_links(int count);
    longint requests;
    longint cycles;
    longint flits[PAIRS][2];
    longint sent[PAIRS][2];
    longint clean_flits[PAIRS][2];
    longint noisy_flits[PAIRS][2];
    longint clean_sent[PAIRS][2];
    longint noisy_sent[PAIRS][2];
    longint clean_cycles = 0;
    longint noisy_cycles = 0;
    longint clean_requests = 0;
    longint noisy_requests = 0;
    real clean_share;
    real noisy_share;
    real loss;
    real worst = 0.0;

    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 4000);
    u_ledger.strict = 1'b1;
    u_env.start_system();
    foreach (clean_flits[p, d]) begin
      clean_flits[p][d] = 0;
      noisy_flits[p][d] = 0;
      clean_sent[p][d]  = 0;
      noisy_sent[p][d]  = 0;
    end

    for (int phase = 0; phase < 4; phase++) begin
      set_corruption(phase % 2 == 1 ? CORRUPT_ONE_IN : 0);
      same_traffic(64 * (phase + 8), count, requests, cycles, flits, sent);
      note_phase(phase, requests, cycles);
      foreach (flits[p, d]) begin
        if (phase % 2 == 1) begin
          noisy_flits[p][d] += flits[p][d];
          noisy_sent[p][d] += sent[p][d];
        end else begin
          clean_flits[p][d] += flits[p][d];
          clean_sent[p][d] += sent[p][d];
        end
      end
      if (phase % 2 == 1) begin
        noisy_cycles += cycles;
        noisy_requests += requests;
      end else begin
        clean_cycles += cycles;
        clean_requests += requests;
      end
    end
    set_corruption(0);

    // per link direction
    for (int p = 0; p < PAIRS; p++)
      for (int d = 0; d < 2; d++) begin
        if (clean_sent[p][d] == 0 || noisy_sent[p][d] == 0)
          fail($sformatf(
               "link pair %0d direction %0d sent no flit in the clean or the corrupted phases", p, d
               ));
        clean_share = real'(clean_flits[p][d]) / real'(clean_sent[p][d]);
        noisy_share = real'(noisy_flits[p][d]) / real'(noisy_sent[p][d]);
        loss = 1.0 - noisy_share / clean_share;
        $display(
            "link pair %0d direction %0d: clean %0.4f, corrupted %0.4f flits delivered per cycle, %0d of %0d sent flits lost and replayed, loss %0.2f%%",
            p, d, real'(clean_flits[p][d]) / real'(clean_cycles),
            real'(noisy_flits[p][d]) / real'(noisy_cycles), noisy_sent[p][d] - noisy_flits[p][d],
            noisy_sent[p][d], 100.0 * loss);
        if (loss > worst) worst = loss;
        if (loss > LINK_LOSS_LIMIT)
          fail($sformatf(
               "link pair %0d direction %0d lost %0.2f%% of its clean throughput to replays, the specification's limit is 5%%",
               p,
               d,
               100.0 * loss
               ));
      end

    // all cores, against the same operations run clean
    loss = 1.0 - (real'(noisy_requests) / real'(noisy_cycles)) /
        (real'(clean_requests) / real'(clean_cycles));
    $display("MEASURED link_error_worst_link_loss %0.2f%% (requests per cycle loss %0.2f%%)",
             100.0 * worst, 100.0 * loss);
    if (clean_requests != noisy_requests)
      $display(
          "clean phases sent %0d requests and corrupted phases %0d", clean_requests, noisy_requests
      );
    if (loss > LINK_LOSS_LIMIT)
      fail($sformatf(
           "the corrupted phases made %0.2f%% fewer requests per cycle than the clean ones, the specification's limit is 5%%",
           100.0 * loss
           ));
    check_ledger("after the corrupted phases");
    u_env.finish_test();
  endtask

  // The link between sockets 0 and 1 fails its retrain. Every read bound for the lost home must end
  // with an error fill, both beats poisoned, while sockets 2 and 3 keep completing their own traffic.
  task automatic retrain_fail_errors(int count);
    localparam int PAIR = 0;
    line_t held_1[$];
    line_t held_0[$];
    line_t fresh_1[$];
    line_t fresh_0[$];
    line_t others[$];
    longint failing;
    longint down;
    longint running_before;
    longint running_after;
    int logged;
    bit [31:0] data;

    u_env.hold_units = 8;
    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.allowed_classes[ERR_LINK_RETRAIN] = 1'b1;
    u_env.allowed_classes[ERR_LINK_DOWN] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.contain_link_allowed[0] |= 3'(1 << u_env.link_toward(0, 1));
    u_env.contain_link_allowed[1] |= 3'(1 << u_env.link_toward(1, 0));
    u_env.hang_limit = 80000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_ledger.strict = 1'b1;
    u_env.start_system();
    u_env.start_log();

    // each of sockets 0 and 1 holds lines of the other, shared and dirty
    for (int i = 0; i < 4; i++) begin
      held_1.push_back(home_line(1, 1300 + i));
      held_0.push_back(home_line(0, 1310 + i));
      u_env.ld(0, 0, i, held_1[i]);
      u_env.st(0, 1, i, home_line(1, 1320 + i));
      u_env.ld(1, 0, i, held_0[i]);
      u_env.st(1, 1, i, home_line(0, 1330 + i));
    end
    for (int i = 0; i < 32; i++) others.push_back(home_line(2 + i % 2, 1400 + i));
    u_env.wait_idle();

    // the lane fails, with traffic of every socket in flight
    u_env.start_random_all(others, count);
    u_env.step(300);
    u_env.check_ref(kmr_ref_lose_link(0, 1), "loss of the link between sockets 0 and 1");
    link_lost[PAIR] = 1'b1;
    u_env.u_phy.set_retrain(PAIR, 64, PHY_FAIL, PHY_FAIL);
    u_env.u_phy.set_corrupt_all(PAIR, 0, 1'b1, 1'b1);
    u_env.u_phy.set_corrupt_all(PAIR, 1, 1'b1, 1'b1);
    failing = u_env.cycle_now();
    for (int i = 0; i < 4; i++) begin
      fresh_1.push_back(home_line(1, 1340 + i));
      fresh_0.push_back(home_line(0, 1350 + i));
      u_env.ld(0, 2, i, fresh_1[i]);
      u_env.ld(1, 2, i, fresh_0[i]);
    end

    u_env.wait_register(0, REG_STATUS, 32'h1 << (STATUS_LINK_DOWN + u_env.link_toward(0, 1)),
                        32'h1 << (STATUS_LINK_DOWN + u_env.link_toward(0, 1)), 80000,
                        "link down at socket 0");
    u_env.wait_register(1, REG_STATUS, 32'h1 << (STATUS_LINK_DOWN + u_env.link_toward(1, 0)),
                        32'h1 << (STATUS_LINK_DOWN + u_env.link_toward(1, 0)), 20000,
                        "link down at socket 1");
    down = u_env.cycle_now();
    if (u_env.u_phy.retrains[PAIR][0] + u_env.u_phy.retrains[PAIR][1] == 0)
      fail("the link went down without a retrain request");

    // new reads of lines cached in the socket, and traffic of sockets 2 and 3 during the hold
    for (int i = 0; i < 4; i++) begin
      u_env.ld(0, 3, i, held_1[i]);
      u_env.ld(1, 3, i, held_0[i]);
    end
    running_before = 0;
    for (int s = 2; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++) begin
        running_before += cluster_status[s][c].completions;
        u_env.start_random(s, c, others, count);
      end
    u_env.wait_register(1, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + u_env.link_toward(1, 0)),
                        32'h1 << (STATUS_CLEANUP_DONE + u_env.link_toward(1, 0)), 80000,
                        "home cleanup at socket 1");
    running_after = 0;
    for (int s = 2; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++) running_after += cluster_status[s][c].completions;
    $display("sockets 2 and 3 completed %0d requests between the link going down and the cleanup",
             running_after - running_before);
    if (running_after - running_before < longint'(2 * CLUSTERS * CORES))
      fail("sockets 2 and 3 stopped while the link between sockets 0 and 1 was down");
    u_env.wait_register(0, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + u_env.link_toward(0, 1)),
                        32'h1 << (STATUS_CLEANUP_DONE + u_env.link_toward(0, 1)), 80000,
                        "home cleanup at socket 0");
    u_env.wait_idle();

    // reads that needed the lost home
    for (int i = 0; i < 4; i++) begin
      expect_error_fill(0, 2, i, fresh_1[i], "read sent as the link failed");
      expect_error_fill(1, 2, i, fresh_0[i], "read sent as the link failed");
      expect_error_fill(0, 3, i, held_1[i], "read after the link went down");
      expect_error_fill(1, 3, i, held_0[i], "read after the link went down");
    end

    // error fills only for lines of the two sockets that lost each other, always poisoned
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.channel != CH_DATD || !entry.error) continue;
      if (!entry.poison || entry.state != CORE_I)
        fail($sformatf(
             "error fill beat to core %0d.%0d.%0d for line %h at cycle %0d has poison %0d and state %0d",
             entry.socket,
             entry.cluster,
             entry.core,
             entry.line,
             entry.cycle,
             entry.poison,
             entry.state
             ));
      if (home_of(entry.line) >= 2)
        fail($sformatf(
             "core %0d.%0d.%0d got an error fill for line %h of home %0d at cycle %0d, which needs neither lost socket",
             entry.socket,
             entry.cluster,
             entry.core,
             entry.line,
             home_of(
                 entry.line
             ),
             entry.cycle
             ));
    end

    // logs of the loss at both ends, and none elsewhere
    for (int s = 0; s < SOCKETS; s++) begin
      u_env.log_count(s, ERR_LINK_DOWN, logged);
      if ((s < 2) != (logged > 0))
        fail($sformatf("socket %0d logged %0d LINK_DOWN errors", s, logged));
      u_env.log_count(s, ERR_CONTAIN, logged);
      if ((s < 2) != (logged > 0))
        fail($sformatf("socket %0d logged %0d CONTAIN errors", s, logged));
      u_env.log_count(s, ERR_LINK_RETRAIN, logged);
      if (s >= 2 && logged != 0)
        fail($sformatf("socket %0d logged %0d LINK_RETRAIN errors", s, logged));
    end
    $display("MEASURED lost_link_down_after %0d (cycles from the first bad flit to LINK_DOWN)",
             down - failing);
    check_ledger("after the loss of pair 0");
    u_env.finish_test();
  endtask

  function automatic void expect_error_fill(int s, int c, int k, line_t line, string what);
    int beats;
    int errors;
    int poisoned;
    u_env.fills_of(s, c, k, line, beats, errors, poisoned);
    if (beats != 2 || errors != 2 || poisoned != 2)
      fail($sformatf(
           "%s: core %0d.%0d.%0d got %0d beats for line %h, %0d with ERR and %0d poisoned, expected an error fill",
           what,
           s,
           c,
           k,
           beats,
           line,
           errors,
           poisoned
           ));
  endfunction

  // one directed crossing: setup operations, the two operations that cross, the first line number
  // and the race class that the crossing must hit
  typedef struct {
    int index_base;
    bit forward;
    int race_class;
    int setups;
    race_op_t setup[2];
    race_op_t first;
    race_op_t second;
  } race_plan_t;

  localparam race_op_t NO_MOVE = '{s: -1, c: 0, k: 0, kind: CMD_LOAD};

  function automatic race_plan_t plan(int index_base, bit forward, int race_class, race_op_t first,
                                      race_op_t second, race_op_t setup,
                                      race_op_t more_setup = NO_MOVE);
    race_plan_t result;
    result.index_base = index_base;
    result.forward = forward;
    result.race_class = race_class;
    result.setups = more_setup.s < 0 ? 1 : 2;
    result.setup[0] = setup;
    result.setup[1] = more_setup;
    result.first = first;
    result.second = second;
    return result;
  endfunction

  // Socket 0 holds the line, socket 1 is its home and socket 2 asks for it.
  function automatic race_plan_t race_plan(string which);
    race_plan_t none;
    none.index_base = -1;
    case (which)

      // intra-cluster forward from M, E and S while the home takes the line for socket 2
      "race_forward_m_vs_home":
      return plan(
          2000,
          1'b1,
          RACE_FORWARD,
          '{0, 0, 1, CMD_LOAD},
          '{2, 1, 0, CMD_STORE},
          '{0, 0, 0, CMD_STORE}
      );
      "race_forward_e_vs_home":
      return plan(
          2100,
          1'b1,
          RACE_FORWARD,
          '{0, 0, 1, CMD_STORE},
          '{2, 1, 0, CMD_STORE},
          '{0, 0, 0, CMD_LOAD}
      );
      "race_forward_s_vs_home_inv":
      return plan(
          2200,
          1'b1,
          RACE_FORWARD,
          '{0, 0, 1, CMD_LOAD},
          '{2, 1, 0, CMD_STORE},
          '{0, 0, 0, CMD_LOAD},
          '{3, 0, 0, CMD_LOAD}
      );

      // cross-cluster read through the bridge while the home invalidates or asks for the line shared
      "race_cross_cluster_vs_home":
      return plan(
          2300,
          1'b0,
          RACE_CROSS_CLUSTER,
          '{0, 2, 0, CMD_LOAD},
          '{2, 1, 0, CMD_STORE},
          '{0, 0, 0, CMD_STORE}
      );
      "race_cross_cluster_vs_home_shared":
      return plan(
          2400,
          1'b0,
          RACE_CROSS_CLUSTER,
          '{0, 2, 0, CMD_LOAD},
          '{2, 1, 0, CMD_LOAD},
          '{0, 0, 0, CMD_STORE}
      );

      // a dirty core WriteBack, which is also the socket's WriteBack, against a home snoop from a
      // read of the home's own core and from a store of socket 2
      "race_writeback_vs_home_read":
      return plan(
          2500,
          1'b0,
          RACE_WRITEBACK,
          '{0, 0, 0, CMD_EVICT},
          '{1, 1, 0, CMD_LOAD},
          '{0, 0, 0, CMD_STORE}
      );
      "race_writeback_vs_remote_store":
      return plan(
          2600,
          1'b0,
          RACE_WRITEBACK,
          '{0, 0, 0, CMD_EVICT},
          '{2, 1, 0, CMD_STORE},
          '{0, 0, 0, CMD_STORE}
      );

      // an upgrade from S against the home's invalidation for another sharer's upgrade
      "race_upgrade_vs_home_inv":
      return plan(
          2800,
          1'b0,
          RACE_UPGRADE,
          '{0, 0, 0, CMD_STORE},
          '{2, 0, 0, CMD_STORE},
          '{0, 0, 0, CMD_LOAD},
          '{2, 0, 0, CMD_LOAD}
      );

      // an Evict of the socket's last clean copy against a read of another socket
      "race_evict_vs_remote_read":
      return plan(
          2900, 1'b0, RACE_EVICT, '{0, 0, 0, CMD_EVICT}, '{2, 1, 0, CMD_LOAD}, '{0, 0, 0, CMD_LOAD}
      );

      // the holder of a clean line sends Evict while a read of its own cluster, or of another
      // cluster, is about to be served from it
      "race_forward_vs_evict":
      return plan(
          3000, 1'b0, -1, '{0, 0, 1, CMD_LOAD}, '{0, 0, 0, CMD_EVICT}, '{0, 0, 0, CMD_LOAD}
      );
      "race_cross_cluster_vs_evict":
      return plan(
          3100, 1'b0, -1, '{0, 2, 1, CMD_LOAD}, '{0, 0, 0, CMD_EVICT}, '{0, 0, 0, CMD_LOAD}
      );
      default: return none;
    endcase
  endfunction

  // Directed crossings of issue order at cycle level, each swept over the offsets of its second
  // operation, or aimed across a forward inside socket 0.
  task automatic races(string which);
    race_plan_t crossing = race_plan(which);
    race_op_t setup[$];
    u_env.start_system();
    if (crossing.index_base < 0) fail($sformatf("unknown race '%s'", which));
    for (int index = 0; index < crossing.setups; index++) setup.push_back(crossing.setup[index]);
    if (crossing.forward)
      forward_crossing(which, crossing.index_base, setup, crossing.first, crossing.second);
    else
      u_env.race_sweep(which, 1, crossing.index_base, setup, crossing.first, crossing.second, -40,
                       40);

    // a snoop that needs the data of a core that has sent Evict is seen by the reference model
    if (crossing.race_class < 0) begin
      $display("RACE %s: %0d snoops reached a core after its Evict, %0d of them not SnpInv", which,
               kmr_ref_counter(KMR_REF_CNT_EVICT_SNOOPS), kmr_ref_counter(
               KMR_REF_CNT_EVICT_SNOOPS_DATA));
      if (kmr_ref_counter(KMR_REF_CNT_EVICT_SNOOPS_DATA) == 0)
        fail($sformatf("race %s never sent a forward or data snoop to a core after its Evict", which
             ));
    end else if (u_races.hits_of(crossing.race_class) == 0)
      fail($sformatf("race %s never hit its race class (%0d)", which, crossing.race_class + 1));
    u_env.finish_test();
  endtask


  // one core operation of a crossing, at a cycle relative to the others
  typedef struct {
    race_op_t op;
    line_t line;
    int at;
  } timed_op_t;

  function automatic timed_op_t timed(int s, int c, int k, command_e kind, line_t line, int at);
    timed_op_t item;
    item.op = u_env.race_op(s, c, k, kind);
    item.line = line;
    item.at = at;
    return item;
  endfunction

  // Operations are handed to their cores in the order of their cycles, the earliest at once, and in
  // the given order among equal cycles.
  task automatic issue_timed(timed_op_t ops[$]);
    timed_op_t ordered[$];
    longint start;
    int first;
    ordered.delete();
    foreach (ops[i]) begin
      int place;
      place = ordered.size();
      while (place > 0 && ordered[place-1].at > ops[i].at) place--;
      ordered.insert(place, ops[i]);
    end
    if (ordered.size() == 0) return;
    first = ordered[0].at;
    start = u_env.cycle_now();
    foreach (ordered[i]) begin
      while (u_env.cycle_now() < start + longint'(ordered[i].at) - longint'(first)) u_env.step(1);
      u_env.race_issue(ordered[i].op, ordered[i].line);
    end
  endtask

  // distinct cores of one cluster that were sent a snoop of one kind for a line since a cycle
  function automatic int snooped_cores(int s, int c, line_t line, int op, longint since);
    bit [CORES-1:0] seen = '0;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == CH_SNP && entry.op == op &&
          entry.line == line && entry.cycle >= since)
        seen[entry.core] = 1'b1;
    end
    return $countones(seen);
  endfunction

  function automatic int link_messages_since(int from_socket, int to_socket, int op, line_t line,
                                             longint since);
    int count = 0;
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      if (!entry.data && entry.from_socket == from_socket && entry.to_socket == to_socket &&
          entry.op == op && entry.line == line && entry.cycle >= since)
        count++;
    end
    return count;
  endfunction

  // The cycle of the CompAck that ends the request of one core for one line, found through the
  // request id of its REQ transfer no later than a given cycle.
  function automatic longint compack_after(int s, int c, int k, line_t line, longint latest);
    int reqid = -1;
    longint sent = -1;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == CH_REQ && entry.core == k &&
          entry.line == line && entry.cycle <= latest && entry.cycle > sent) begin
        reqid = entry.id;
        sent  = entry.cycle;
      end
    end
    if (reqid < 0) return -1;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == CH_RSPU &&
          entry.op == OP_COMP_ACK && entry.core == k && entry.id == reqid && entry.cycle > latest)
        return entry.cycle;
    end
    return -1;
  endfunction

  // A snoop filter eviction must not choose a line whose forward is between its SnpFwd and the
  // requester's CompAck. Returns the number of lines of the list that were back-invalidated.
  function automatic int check_evictions_avoid_forwards(int s, int c, line_t lines[$],
                                                        longint since, string what);
    int evicted = 0;
    foreach (lines[i]) begin
      bit hit;
      hit = 1'b0;
      foreach (port_log[index]) begin
        port_event_t entry = port_log[index];
        if (entry.socket != s || entry.cluster != c || entry.channel != CH_SNP ||
            entry.op != OP_SNP_INV || entry.line != lines[i] || entry.cycle < since)
          continue;
        hit = 1'b1;
        foreach (port_log[other]) begin
          port_event_t forward = port_log[other];
          longint ack;
          if (forward.socket != s || forward.cluster != c || forward.channel != CH_SNP ||
              (forward.op != OP_SNP_FWD_SHARED && forward.op != OP_SNP_FWD_UNIQUE) ||
              forward.line != lines[i] || forward.cycle < since || forward.cycle > entry.cycle)
            continue;
          ack = compack_after(s, c, forward.req_core, lines[i], forward.cycle);
          if (ack < 0 || ack > entry.cycle)
            fail($sformatf(
                 "%s: SnpInv of line %h to core %0d.%0d.%0d at cycle %0d falls inside its forward to core %0d (SnpFwd at %0d, CompAck at %0d)",
                 what,
                 lines[i],
                 s,
                 c,
                 entry.core,
                 entry.cycle,
                 forward.req_core,
                 forward.cycle,
                 ack
                 ));
        end
      end
      evicted += int'(hit);
    end
    return evicted;
  endfunction

  // timing of the forced crossings
  localparam int SNOOP_DELAY = 3;
  localparam int FORCED_READ = `KMR_SF_WAYS + 4;
  localparam int FORCED_SETS = 16;
  localparam int EVICTION_ENTRY_LO = `KMR_LTT_REQ_ENTRIES + `KMR_LTT_SNP_ENTRIES;

  // operations that prepare a fresh line, each completed before the next
  task automatic run_setup(race_op_t setup[$], line_t line);
    foreach (setup[index]) begin
      u_env.race_issue(setup[index], line);
      u_env.wait_idle();
    end
  endtask

  // first SnpFwd of a line that names core k of cluster c in socket s as requester, or -1
  function automatic longint forward_sent(int s, int c, int k, line_t line);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == CH_SNP &&
          (entry.op == OP_SNP_FWD_SHARED || entry.op == OP_SNP_FWD_UNIQUE) &&
          entry.line == line && entry.req_core == k)
        return entry.cycle;
    end
    return -1;
  endfunction

  // first arrival at socket s of a snoop of the line from its home, or -1
  function automatic longint home_snoop_arrival(int home, int s, line_t line);
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      if (!entry.data && entry.from_socket == home && entry.to_socket == s && entry.line == line &&
          (entry.op == LOP_SNP_SHARED || entry.op == LOP_SNP_UNIQUE || entry.op == LOP_SNP_INV))
        return entry.cycle;
    end
    return -1;
  endfunction

  // snoops of a line sent to socket s strictly between two cycles
  function automatic int snoops_between(int s, line_t line, longint opened, longint closed);
    int count = 0;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.channel == CH_SNP && entry.line == line &&
          entry.cycle > opened && entry.cycle < closed)
        count++;
    end
    return count;
  endfunction

  // cycle of the first request of core k for a line, or -1
  function automatic longint request_sent(int s, int c, int k, line_t line);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == CH_REQ && entry.core == k &&
          entry.line == line)
        return entry.cycle;
    end
    return -1;
  endfunction

  // A home snoop reaches socket 0 while a forward of its line is in flight there. With the system
  // idle, one fresh line measures the cycles from handing the first operation to its core to its
  // SnpFwd and on to the CompAck, and another those from handing the second to the arrival of the
  // home's snoop at socket 0. Each offset then aims that arrival at one cycle from SPREAD cycles
  // before the SnpFwd to SPREAD cycles after the CompAck, on a fresh line. Snoop answers take a
  // fixed 3 cycles so that the measured cycles repeat.
  task automatic forward_crossing(string which, int index_base, race_op_t setup[$], race_op_t first,
                                  race_op_t second);
    localparam int HOME = 1;
    localparam int SPREAD = 4;
    line_t lines[$];
    line_t line;
    longint start;
    longint forward;
    longint ack;
    longint arrival;
    int to_forward;
    int window;
    int to_snoop;
    int crossed = 0;
    int offsets = 0;
    int sweeper = (first.s + 1) % SOCKETS == second.s ? (first.s + 2) % SOCKETS :
        (first.s + 1) % SOCKETS;

    u_env.all_clusters_knob(KNOB_SNOOP_DELAY_MIN, SNOOP_DELAY);
    u_env.all_clusters_knob(KNOB_SNOOP_DELAY_MAX, SNOOP_DELAY);
    u_env.start_log();

    // each operation alone
    line = home_line(HOME, index_base);
    lines.push_back(line);
    run_setup(setup, line);
    port_log.delete();
    link_log.delete();
    start = u_env.cycle_now();
    u_env.race_issue(first, line);
    u_env.wait_idle();
    forward = forward_sent(first.s, first.c, first.k, line);
    ack = forward < 0 ? -1 : compack_after(first.s, first.c, first.k, line, forward);
    if (forward < 0 || ack < 0)
      fail($sformatf("race %s: the first operation alone was not served by a forward", which));
    to_forward = int'(forward - start);
    window = int'(ack - forward);

    line = home_line(HOME, index_base + 1);
    lines.push_back(line);
    run_setup(setup, line);
    port_log.delete();
    link_log.delete();
    start = u_env.cycle_now();
    u_env.race_issue(second, line);
    u_env.wait_idle();
    arrival = home_snoop_arrival(HOME, first.s, line);
    if (arrival < 0)
      fail($sformatf(
           "race %s: the second operation alone sent no home snoop to socket %0d", which, first.s));
    to_snoop = int'(arrival - start);
    $display(
        "RACE %s: SnpFwd %0d cycles after the first operation and CompAck %0d cycles later, home snoop at socket %0d %0d cycles after the second",
        which, to_forward, window, first.s, to_snoop);

    for (int at = -SPREAD; at <= window + SPREAD; at++) begin
      timed_op_t ops[$];
      bit hit;
      int early;
      line = home_line(HOME, index_base + 2 + offsets);
      lines.push_back(line);
      run_setup(setup, line);
      port_log.delete();
      link_log.delete();
      ops.push_back(timed(first.s, first.c, first.k, first.kind, line, 0));
      ops.push_back(timed(
                    second.s, second.c, second.k, second.kind, line, to_forward + at - to_snoop));
      issue_timed(ops);
      u_env.wait_idle();
      u_env.check_inclusion($sformatf("after race %s with the home snoop aimed at %0d", which, at));

      forward = forward_sent(first.s, first.c, first.k, line);
      ack = forward < 0 ? -1 : compack_after(first.s, first.c, first.k, line, forward);
      arrival = home_snoop_arrival(HOME, first.s, line);
      hit = forward >= 0 && ack >= 0 && arrival >= forward && arrival <= ack;
      if (forward < 0)
        $display("RACE %s aimed at %0d: no forward, the home snoop arrived first", which, at);
      else
        $display(
            "RACE %s aimed at %0d: home snoop %0d cycles after the SnpFwd, CompAck after %0d%s",
            which,
            at,
            arrival - forward,
            ack - forward,
            hit ? ", crossed" : ""
        );

      // the snoop waits for the CompAck of the forward
      if (hit) begin
        crossed++;
        early = snoops_between(first.s, line, forward, ack);
        if (early != 0)
          fail($sformatf(
               "race %s aimed at %0d: %0d snoops of line %h reached socket %0d between the SnpFwd at %0d and the CompAck at %0d",
               which,
               at,
               early,
               line,
               first.s,
               forward,
               ack
               ));
      end
      offsets++;
    end
    $display("RACE %s: %0d offsets, the home snoop arrived during the forward in %0d", which,
             offsets, crossed);
    if (crossed == 0)
      fail($sformatf(
           "race %s never brought the home snoop into socket %0d during the forward", which, first.s
           ));
    u_env.check_inclusion({"after race ", which});
    u_env.coherence_sweep(lines, sweeper, 3, 7);
  endtask

  // One snoop filter set of cluster 0 in socket 0 is filled with lines of home 2 in slice 1. Core 0
  // holds the first line alone, in M when dirty and otherwise in E, and every other line is shared
  // with socket 3, so that an upgrade of it by cluster 0 escalates.
  task automatic fill_forced_set(line_t lines[$], bit dirty);
    if (dirty) u_env.st(0, 0, 0, lines[0]);
    else u_env.ld(0, 0, 0, lines[0]);
    for (int i = 1; i < `KMR_SF_WAYS; i++) u_env.ld(0, 0, i % CORES, lines[i]);
    u_env.wait_idle();
    for (int i = 1; i < `KMR_SF_WAYS; i++) u_env.ld(3, i % CLUSTERS, i % CORES, lines[i]);
    u_env.wait_idle();
  endtask

  // Cluster 0 upgrades every shared line of the set, one per cycle from cycle 0, and each upgrade
  // keeps its way busy for a round trip to the home. A read of a new line of the set at FORCED_READ
  // then has only the first line's way to take, so its back-invalidation starts at a known cycle.
  function automatic void forced_victim_ops(line_t lines[$], bit with_read,
                                            output timed_op_t ops[$]);
    ops.delete();
    for (int i = 1; i < `KMR_SF_WAYS; i++) begin
      ops.push_back(timed(0, 0, i % CORES, CMD_STORE, lines[i], i - 1));
    end
    if (with_read) ops.push_back(timed(0, 0, 7, CMD_LOAD, lines[`KMR_SF_WAYS], FORCED_READ));
  endfunction

  function automatic void forced_set_lines(int set, output line_t lines[$]);
    lines.delete();
    for (int i = 0; i <= `KMR_SF_WAYS; i++) lines.push_back(sf_alias_line(2, 1, set, i));
  endfunction

  // The back-invalidation of a line by an eviction of cluster c in socket s: the cycle of its SnpInv
  // and that of the answer, or -1. Eviction entries follow the request and snoop entries of the
  // LTT in the snoop id.
  function automatic void back_invalidation(int s, int c, line_t line, output longint sent,
                                            output longint answered);
    sent = -1;
    answered = -1;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket != s || entry.cluster != c || entry.channel != CH_SNP ||
          entry.op != OP_SNP_INV || entry.line != line || entry.id % 128 < EVICTION_ENTRY_LO)
        continue;
      sent = entry.cycle;
      foreach (port_log[other]) begin
        port_event_t answer = port_log[other];
        if (answer.socket == s && answer.cluster == c && answer.channel == CH_RSPU &&
            answer.core == entry.core && answer.id == entry.id && answer.cycle >= entry.cycle &&
            answer.op != OP_COMP_ACK && answer.op != OP_WB_DATA) begin
          answered = answer.cycle;
          break;
        end
      end
      return;
    end
  endfunction

  // Calibration on a fresh forced set: cycles from the start of the upgrades to the SnpInv of the
  // first line, the length of its back-invalidation at the port, and the cycles from handing the read
  // to its core to its REQ transfer.
  task automatic calibrate_forced_set(string which, int set, output int to_inv, output int window,
                                      output int to_request);
    line_t lines[$];
    timed_op_t ops[$];
    longint start;
    longint sent;
    longint answered;
    longint request;
    forced_set_lines(set, lines);
    fill_forced_set(lines, 1'b1);
    port_log.delete();
    link_log.delete();
    forced_victim_ops(lines, 1'b1, ops);
    start = u_env.cycle_now();
    issue_timed(ops);
    u_env.wait_idle();
    back_invalidation(0, 0, lines[0], sent, answered);
    request = request_sent(0, 0, 7, lines[`KMR_SF_WAYS]);
    if (sent < 0 || answered < 0 || request < 0)
      fail($sformatf(
           "race %s: the read of a new line into a set with one idle way did not back-invalidate that way's line %h",
           which,
           lines[0]
           ));
    to_inv = int'(sent - start);
    window = int'(answered - sent);
    to_request = int'(request - start) - FORCED_READ;
    $display(
        "RACE %s: SnpInv of the forced victim %0d cycles after the first upgrade, answered %0d cycles later, REQ %0d cycles after an operation is handed to a core",
        which, to_inv, window, to_request);
  endtask

  // A read of the forced victim reaches the REQ channel at each cycle from SPREAD before its SnpInv
  // to SPREAD after the answer, on a fresh set each time, with the victim dirty and clean in turn.
  // A read that arrives during the back-invalidation must wait for it and then find the line gone,
  // so no forward may serve it.
  task automatic race_sf_evict_vs_forward();
    localparam int SPREAD = 4;
    localparam int SET_BASE = 'h140;
    line_t swept[$];
    int sets = 1;
    int to_inv;
    int window;
    int to_request;
    int crossed = 0;
    u_env.all_clusters_knob(KNOB_SNOOP_DELAY_MIN, SNOOP_DELAY);
    u_env.all_clusters_knob(KNOB_SNOOP_DELAY_MAX, SNOOP_DELAY);
    u_env.start_system();
    u_env.start_log();
    calibrate_forced_set("race_sf_evict_vs_forward", SET_BASE, to_inv, window, to_request);

    for (int at = -SPREAD; at <= window + SPREAD && sets < FORCED_SETS; at++) begin
      line_t lines[$];
      timed_op_t ops[$];
      longint sent;
      longint answered;
      longint request;
      longint forward;
      bit hit;
      forced_set_lines(SET_BASE + sets, lines);
      fill_forced_set(lines, sets % 2 == 1);
      port_log.delete();
      link_log.delete();
      forced_victim_ops(lines, 1'b1, ops);
      ops.push_back(timed(0, 0, 4, CMD_LOAD, lines[0], to_inv + at - to_request));
      issue_timed(ops);
      u_env.wait_idle();
      u_env.check_inclusion($sformatf("after the eviction with the read aimed at %0d", at));
      void'(check_evictions_avoid_forwards(0, 0, lines, 0, $sformatf("read aimed at %0d", at)));

      back_invalidation(0, 0, lines[0], sent, answered);
      request = request_sent(0, 0, 4, lines[0]);
      forward = forward_sent(0, 0, 4, lines[0]);
      hit = sent >= 0 && answered >= 0 && request >= sent && request <= answered;
      $display(
          "RACE race_sf_evict_vs_forward aimed at %0d: REQ at %0d, SnpInv at %0d, answer at %0d, SnpFwd at %0d%s",
          at, request, sent, answered, forward, hit ? ", crossed" : "");
      if (hit) begin
        crossed++;
        if (forward >= 0)
          fail($sformatf(
               "read aimed at %0d: core 0.0.4 read line %h during its back-invalidation (REQ at %0d, SnpInv at %0d) and was served by a forward at %0d",
               at,
               lines[0],
               request,
               sent,
               forward
               ));
      end
      foreach (lines[i]) swept.push_back(lines[i]);
      sets++;
    end
    $display(
        "RACE race_sf_evict_vs_forward: %0d sets, the read arrived during the back-invalidation in %0d",
        sets - 1, crossed);
    if (crossed == 0) fail("no read of a line arrived during its back-invalidation");
    u_env.check_inclusion("after the eviction sweeps");
    u_env.coherence_sweep(swept, 3, 3, 7);
    if (u_races.hits_of(RACE_SF_EVICT) == 0)
      fail("no snoop filter eviction met a forward of its line");
    u_env.finish_test();
  endtask

  // A store of socket 3 to the forced victim, whose home snoop reaches socket 0 at each cycle from
  // SPREAD before the SnpInv of its back-invalidation to SPREAD after the answer. The cycles from the
  // store to that arrival are measured once on an idle line and once on a forced set without the
  // read, with the store aimed by the idle figure.
  task automatic race_home_snoop_vs_sf_evict();
    localparam int SPREAD = 4;
    localparam int SET_BASE = 'h1c0;
    line_t swept[$];
    line_t lines[$];
    timed_op_t ops[$];
    line_t idle_line = spread_line(2, 1, 3000);
    longint start;
    longint arrival;
    int sets = 1;
    int to_inv;
    int window;
    int to_request;
    int to_snoop;
    int crossed = 0;
    u_env.all_clusters_knob(KNOB_SNOOP_DELAY_MIN, SNOOP_DELAY);
    u_env.all_clusters_knob(KNOB_SNOOP_DELAY_MAX, SNOOP_DELAY);
    u_env.start_system();
    u_env.start_log();
    calibrate_forced_set("race_home_snoop_vs_sf_evict", SET_BASE, to_inv, window, to_request);

    // store to home snoop at socket 0, idle and beside the upgrades
    u_env.st(0, 1, 0, idle_line);
    u_env.wait_idle();
    port_log.delete();
    link_log.delete();
    start = u_env.cycle_now();
    u_env.st(3, 1, 0, idle_line);
    u_env.wait_idle();
    arrival = home_snoop_arrival(2, 0, idle_line);
    if (arrival < 0)
      fail("a store of socket 3 to a line that socket 0 held in M sent no home snoop");
    to_snoop = int'(arrival - start);
    swept.push_back(idle_line);
    forced_set_lines(SET_BASE + sets, lines);
    fill_forced_set(lines, 1'b1);
    port_log.delete();
    link_log.delete();
    forced_victim_ops(lines, 1'b0, ops);
    ops.push_back(timed(3, 1, 0, CMD_STORE, lines[0], to_inv - to_snoop));
    start = u_env.cycle_now();
    issue_timed(ops);
    u_env.wait_idle();
    arrival = home_snoop_arrival(2, 0, lines[0]);
    if (arrival < 0) fail("a store of socket 3 to the forced line sent no home snoop");
    $display(
        "RACE race_home_snoop_vs_sf_evict: home snoop at socket 0 %0d cycles after the store when idle, %0d beside the upgrades",
        to_snoop, arrival - start - (to_inv > to_snoop ? to_inv - to_snoop : 0));
    to_snoop = int'(arrival - start) - (to_inv > to_snoop ? to_inv - to_snoop : 0);
    foreach (lines[i]) swept.push_back(lines[i]);
    sets++;

    for (int at = -SPREAD; at <= window + SPREAD && sets < FORCED_SETS; at++) begin
      longint sent;
      longint answered;
      bit hit;
      int early;
      forced_set_lines(SET_BASE + sets, lines);
      fill_forced_set(lines, sets % 2 == 0);
      port_log.delete();
      link_log.delete();
      forced_victim_ops(lines, 1'b1, ops);
      ops.push_back(timed(3, 1, 0, CMD_STORE, lines[0], to_inv + at - to_snoop));
      issue_timed(ops);
      u_env.wait_idle();
      u_env.expect_only(3, 1, 0, lines[0], $sformatf("home snoop aimed at %0d", at));
      u_env.check_inclusion($sformatf("after the crossing aimed at %0d", at));

      // the snoop waits for the back-invalidation
      back_invalidation(0, 0, lines[0], sent, answered);
      arrival = home_snoop_arrival(2, 0, lines[0]);
      hit = sent >= 0 && answered >= 0 && arrival >= sent && arrival <= answered;
      $display(
          "RACE race_home_snoop_vs_sf_evict aimed at %0d: home snoop at %0d, SnpInv at %0d, answer at %0d%s",
          at, arrival, sent, answered, hit ? ", crossed" : "");
      if (hit) begin
        crossed++;
        early = snoops_between(0, lines[0], sent, answered);
        if (early != 0)
          fail($sformatf(
               "home snoop aimed at %0d: %0d more snoops of line %h reached socket 0 during its back-invalidation (%0d to %0d)",
               at,
               early,
               lines[0],
               sent,
               answered
               ));
      end
      foreach (lines[i]) swept.push_back(lines[i]);
      sets++;
    end
    $display(
        "RACE race_home_snoop_vs_sf_evict: %0d sets, the home snoop arrived during the back-invalidation in %0d",
        sets - 2, crossed);
    if (crossed == 0) fail("no home snoop arrived during the back-invalidation of its line");
    u_env.check_inclusion("after the eviction sweeps");
    u_env.coherence_sweep(swept, 1, 3, 7);
    if (u_races.hits_of(RACE_SF_EVICT) == 0)
      fail("no snoop filter eviction met a home snoop or request of its line");
    u_env.finish_test();
  endtask

  // Sockets 0 and 3 share sixteen lines of socket 1 that fill one directory set of slice 3. Cores of
  // both sockets upgrade them, one line per cycle and socket, while socket 2 reads two more lines of
  // the set, which must evict ways. The reads are offered at each offset from 8 cycles before the
  // first upgrade to 8 cycles after the last, each time on a fresh set.
  task automatic race_dir_evict_vs_request();
    localparam int WAYS = `KMR_DIR_WAYS;
    localparam int HALF = `KMR_DIR_WAYS / 2;
    line_t swept[$];
    int sweeps = 0;
    int evicted = 0;
    u_env.start_system();
    u_env.start_log();
    for (int offset = -8; offset <= HALF + 8; offset += 4) begin
      line_t lines[$];
      timed_op_t ops[$];
      longint start;
      int count;
      lines.delete();
      ops.delete();
      count = 0;
      for (int i = 0; i < WAYS + 2; i++) lines.push_back(dir_alias_line(1, 3, 'h2c0 + sweeps, i));
      for (int i = 0; i < WAYS; i++) begin
        u_env.ld(0, i % CLUSTERS, i % CORES, lines[i]);
        u_env.ld(3, i % CLUSTERS, (i + 3) % CORES, lines[i]);
      end
      u_env.wait_idle();
      start = u_env.cycle_now();
      for (int i = 0; i < HALF; i++) begin
        ops.push_back(timed(0, i % CLUSTERS, i % CORES, CMD_STORE, lines[i], i));
        ops.push_back(timed(3, (i + HALF) % CLUSTERS, (i + HALF + 3) % CORES, CMD_STORE,
                            lines[i+HALF], i));
      end
      ops.push_back(timed(2, 0, 0, CMD_LOAD, lines[WAYS], offset));
      ops.push_back(timed(2, 1, 0, CMD_LOAD, lines[WAYS+1], offset + 1));
      issue_timed(ops);
      u_env.wait_idle();

      // the upgrading socket is sent a SnpInv for its own line only by a back-invalidation
      for (int i = 0; i < WAYS; i++)
        count += int'(link_messages_since(1, i < HALF ? 0 : 3, LOP_SNP_INV, lines[i], start) != 0);
      $display("RACE race_dir_evict_vs_request offset %0d: %0d upgraded lines back-invalidated",
               offset, count);
      u_env.check_inclusion($sformatf("after the directory eviction at offset %0d", offset));
      evicted += count;
      foreach (lines[i]) swept.push_back(lines[i]);
      sweeps++;
    end
    $display("RACE race_dir_evict_vs_request: %0d sweeps, %0d upgraded lines back-invalidated",
             sweeps, evicted);
    if (evicted == 0) fail("no directory eviction chose a line that was being upgraded");
    u_env.check_inclusion("after the directory sweeps");
    u_env.coherence_sweep(swept, 2, 3, 7);
    if (u_races.hits_of(RACE_DIR_EVICT) == 0)
      fail("no directory eviction met an outstanding request of its line");
    u_env.finish_test();
  endtask

  // array errors placed through INJECT into one chosen entry
  localparam int INJECT_BIT = 4;

  task automatic arm_double_error(int s, bit directory, line_t line, int c);
    arm_error(s, directory, 1'b1, line, c);
  endtask

  task automatic arm_error(int s, bit directory, bit double, line_t line, int c);
    bit [31:0] value = '0;
    value[INJECT_ARM] = 1'b1;
    value[INJECT_TARGET] = directory;
    value[INJECT_DOUBLE] = double;
    value[INJECT_SLICE_LO+:2] = slice_of(line);
    value[INJECT_CLUSTER_LO+:2] = 2'(c);
    value[INJECT_BIT_LO+:6] = 6'(INJECT_BIT);
    u_env.apb_write(s, REG_INJECT, value);
  endtask

  // the armed error must have gone into the entry that the last operation changed
  task automatic expect_injected(int s, string what);
    bit [31:0] data;
    u_env.apb_read(s, REG_INJECT, data);
    if (data[INJECT_ARM]) begin
      u_env.apb_write(s, REG_INJECT, 0);
      fail($sformatf("socket %0d: %s changed no entry of the armed array, INJECT still armed", s,
                     what));
    end
  endtask

  task automatic expect_log_count(int s, int class_index, int expected, string what);
    int count;
    u_env.log_count(s, class_index, count);
    if (count != expected)
      fail($sformatf(
           "socket %0d logged %0d %s errors %s, expected %0d",
           s,
           count,
           class_name(
               class_index
           ),
           what,
           expected
           ));
  endtask

  // count of the broadcast way of the snoop filter set of a line, or -1 when the set has none
  function automatic int sf_broadcast_count(int s, int c, line_t line);
    sf_set_image_t image;
    int slice = int'(slice_of(line));
    int set = int'(sf_set_of(line));
    if (!sf_image_read(s, slice, c, set, image)) return -1;
    for (int way = 0; way < `KMR_SF_WAYS; way++) begin
      bit [`KMR_SF_DATA_W-1:0] entry = image[way*`KMR_SF_DATA_W+:`KMR_SF_DATA_W];
      if (entry[`KMR_SF_E_STATE] == `KMR_SF_ST_BCAST) return int'(entry[7:0]);
    end
    return -1;
  endfunction

  task automatic expect_broadcast_snoop(int s, int c, line_t line, longint since, int requester,
                                        string what);
    int cores = snooped_cores(s, c, line, OP_SNP_INV, since);
    int needed = requester >= 0 ? CORES - 1 : CORES;
    if (cores < needed)
      fail($sformatf(
           "%s: %0d cores of cluster %0d.%0d were sent SnpInv for line %h, a broadcast snoop reaches %0d",
           what,
           cores,
           s,
           c,
           line,
           needed
           ));
  endtask

  // A single-bit error placed in a snoop filter entry and one in a directory entry are found by
  // the scrubber, logged once with their place and written back corrected, so that a second pass
  // finds nothing.
  task automatic ce_scrubbed();
    localparam int PASS = 2 * `KMR_DIR_SLICE_SETS + 1000;
    line_t sf_line = home_line(2, 1620);
    line_t dir_line = home_line(1, 1621);
    line_t used[$];
    bit [31:0] info;

    u_env.allowed_classes[ERR_SF_CE]  = 1'b1;
    u_env.allowed_classes[ERR_DIR_CE] = 1'b1;
    u_env.scrub = 0;
    u_env.start_system();
    u_env.ld(0, 2, 0, sf_line);
    u_env.ld(0, 0, 0, dir_line);
    u_env.wait_idle();
    arm_error(0, 1'b0, 1'b0, sf_line, 2);
    u_env.ld(0, 2, 1, sf_line);
    u_env.wait_idle();
    expect_injected(0, "the forward of the line");
    arm_error(1, 1'b1, 1'b0, dir_line, 0);
    u_env.ld(3, 0, 0, dir_line);
    u_env.wait_idle();
    expect_injected(1, "the second sharer's read");

    // one pass of the scrubber finds both, a second pass finds them corrected
    for (int s = 0; s < SOCKETS; s++) u_env.apb_write(s, REG_SCRUB, 1);
    u_env.step(PASS);
    expect_log_count(0, ERR_SF_CE, 1, "after one scrub pass");
    expect_log_count(1, ERR_DIR_CE, 1, "after one scrub pass");
    u_env.log_info(0, ERR_SF_CE, info);
    if (info[INFO_SLICE_LO+:2] != slice_of(sf_line) || info[INFO_CLUSTER_LO+:2] != 2'd2 ||
        info[14+:`KMR_SF_SET_W] != sf_set_of(sf_line))
      fail($sformatf(
           "SF_CE log info %h, expected slice %0d, cluster 2 and set %h",
           info,
           slice_of(
               sf_line
           ),
           sf_set_of(
               sf_line
           )
           ));
    u_env.log_info(1, ERR_DIR_CE, info);
    if (info[INFO_SLICE_LO+:2] != slice_of(dir_line) ||
        info[14+:`KMR_DIR_SET_W] != dir_set_of(dir_line))
      fail($sformatf(
           "DIR_CE log info %h, expected slice %0d and set %h",
           info,
           slice_of(
               dir_line
           ),
           dir_set_of(
               dir_line
           )
           ));
    u_env.step(PASS);
    for (int s = 0; s < SOCKETS; s++) begin
      expect_log_count(s, ERR_SF_CE, s == 0 ? 1 : 0, "after a second scrub pass");
      expect_log_count(s, ERR_DIR_CE, s == 1 ? 1 : 0, "after a second scrub pass");
    end
    u_env.check_inclusion("after the scrub passes");
    used.push_back(sf_line);
    used.push_back(dir_line);
    u_env.coherence_sweep(used, 2, 3, 7);
    u_env.finish_test();
  endtask

  // An uncorrectable snoop filter entry in socket 0 is found by a home snoop of clean copies, by a
  // home snoop of a dirty copy and by a request of its own cluster. Each time the cluster is
  // snooped whole, every copy goes, the error is logged once and the broadcast way is released.
  task automatic sf_ue_broadcast();
    line_t clean_line = home_line(1, 1600);
    line_t dirty_line = home_line(3, 1601);
    line_t local_line = home_line(2, 1602);
    line_t used[$];
    longint start;

    u_env.allowed_classes[ERR_SF_UE] = 1'b1;
    u_env.start_system();
    u_env.start_log();

    // clean copies in cluster 1, the error placed by the last forward's update
    for (int k = 0; k < 4; k++) u_env.ld(0, 1, k, clean_line);
    u_env.wait_idle();
    arm_double_error(0, 1'b0, clean_line, 1);
    u_env.ld(0, 1, 4, clean_line);
    u_env.wait_idle();
    expect_injected(0, "the forward of the clean line");
    start = u_env.cycle_now();
    u_env.st(2, 0, 0, clean_line);
    u_env.wait_idle();
    expect_broadcast_snoop(0, 1, clean_line, start, -1, "home snoop of the clean line");
    u_env.expect_only(2, 0, 0, clean_line, "store after the lost entry");
    expect_log_count(0, ERR_SF_UE, 1, "after the clean line");
    u_env.check_inclusion("after the clean line");
    if (sf_broadcast_count(0, 1, clean_line) >= 0)
      fail($sformatf("the broadcast way of the clean line still counts %0d lost lines",
                     sf_broadcast_count(0, 1, clean_line)));

    // a dirty copy in cluster 2, moved by a forward that places the error
    u_env.st(0, 2, 0, dirty_line);
    u_env.wait_idle();
    arm_double_error(0, 1'b0, dirty_line, 2);
    u_env.ld(0, 2, 5, dirty_line);
    u_env.wait_idle();
    expect_injected(0, "the forward of the dirty line");
    u_env.expect_state(0, 2, 5, dirty_line, CORE_M, "forward of the dirty line");
    start = u_env.cycle_now();
    u_env.ld(2, 2, 0, dirty_line);
    u_env.wait_idle();
    expect_broadcast_snoop(0, 2, dirty_line, start, -1, "home snoop of the dirty line");
    u_env.expect_state(0, 2, 5, dirty_line, CORE_I, "home read after the lost entry");
    expect_log_count(0, ERR_SF_UE, 2, "after the dirty line");
    u_env.check_inclusion("after the dirty line");
    if (sf_broadcast_count(0, 2, dirty_line) >= 0)
      fail($sformatf("the broadcast way of the dirty line still counts %0d lost lines",
                     sf_broadcast_count(0, 2, dirty_line)));

    // shared copies in cluster 3, found by a store of another core of the cluster
    for (int k = 0; k < 3; k++) u_env.ld(0, 3, k, local_line);
    u_env.wait_idle();
    arm_double_error(0, 1'b0, local_line, 3);
    u_env.ld(0, 3, 3, local_line);
    u_env.wait_idle();
    expect_injected(0, "the forward of the shared line");
    start = u_env.cycle_now();
    u_env.st(0, 3, 7, local_line);
    u_env.wait_idle();
    expect_broadcast_snoop(0, 3, local_line, start, 7, "store in the cluster of the lost entry");
    u_env.expect_only(0, 3, 7, local_line, "store after the lost entry");
    expect_log_count(0, ERR_SF_UE, 3, "after the shared line");
    for (int s = 1; s < SOCKETS; s++) expect_log_count(s, ERR_SF_UE, 0, "in other sockets");
    used.push_back(clean_line);
    used.push_back(dirty_line);
    used.push_back(local_line);
    u_env.coherence_sweep(used, 1, 0, 6);
    u_env.finish_test();
  endtask

  // An uncorrectable directory entry at home socket 1 is found by a request for its own line, and
  // through a neighbour line of the same set. The home sends SnpInv to all three other sockets
  // before it grants the line, the error is logged once each time and every read sees the latest
  // value.
  task automatic dir_ue_invalidate();
    localparam int HOME = 1;
    line_t shared_line = home_line(HOME, 1700);
    line_t owned_line = home_line(HOME, 1701);
    line_t lost_line = dir_alias_line(HOME, 2, 'h5d3, 0);
    line_t neighbour = dir_alias_line(HOME, 2, 'h5d3, 1);
    line_t used[$];
    longint start;

    u_env.allowed_classes[ERR_DIR_UE] = 1'b1;
    u_env.start_system();
    u_env.start_log();

    // shared by three sockets, the error placed by the third socket's read, found by a home store
    u_env.ld(0, 0, 0, shared_line);
    u_env.ld(2, 0, 0, shared_line);
    u_env.wait_idle();
    arm_double_error(HOME, 1'b1, shared_line, 0);
    u_env.ld(3, 0, 0, shared_line);
    u_env.wait_idle();
    expect_injected(HOME, "the third sharer's read");
    start = u_env.cycle_now();
    u_env.st(HOME, 2, 0, shared_line);
    u_env.wait_idle();
    expect_three_invalidations(shared_line, start, "store at the home");
    u_env.expect_only(HOME, 2, 0, shared_line, "home store after the lost entry");
    expect_log_count(HOME, ERR_DIR_UE, 1, "after the shared line");

    // owned by socket 2, the error placed by its own grant, found by a read of socket 3
    arm_double_error(HOME, 1'b1, owned_line, 0);
    u_env.st(2, 1, 0, owned_line);
    u_env.wait_idle();
    expect_injected(HOME, "the owner's grant");
    start = u_env.cycle_now();
    u_env.ld(3, 1, 0, owned_line);
    u_env.wait_idle();
    expect_three_invalidations(owned_line, start, "read of socket 3");
    u_env.expect_state(2, 1, 0, owned_line, CORE_I, "read after the lost entry");
    expect_log_count(HOME, ERR_DIR_UE, 2, "after the owned line");

    // a line lost through a read of a neighbour in its set, recovered at its next request
    u_env.ld(0, 0, 1, lost_line);
    u_env.ld(2, 0, 1, lost_line);
    u_env.wait_idle();
    arm_double_error(HOME, 1'b1, lost_line, 0);
    u_env.ld(3, 0, 1, lost_line);
    u_env.wait_idle();
    expect_injected(HOME, "the third sharer's read of the lost line");
    u_env.ld(0, 1, 1, neighbour);
    u_env.wait_idle();
    expect_log_count(HOME, ERR_DIR_UE, 3, "after the neighbour's read");
    u_env.check_inclusion("with the lost line covered by the broadcast way");
    start = u_env.cycle_now();
    u_env.st(HOME, 1, 1, lost_line);
    u_env.wait_idle();
    expect_three_invalidations(lost_line, start, "store at the home");
    u_env.expect_only(HOME, 1, 1, lost_line, "home store of the lost line");
    expect_log_count(HOME, ERR_DIR_UE, 3, "at the end");
    for (int s = 0; s < SOCKETS; s++)
      if (s != HOME) expect_log_count(s, ERR_DIR_UE, 0, "in other sockets");
    used.push_back(shared_line);
    used.push_back(owned_line);
    used.push_back(lost_line);
    used.push_back(neighbour);
    u_env.coherence_sweep(used, 0, 3, 7);
    u_env.finish_test();
  endtask

  function automatic void expect_three_invalidations(line_t line, longint since, string what);
    for (int s = 0; s < SOCKETS; s++) begin
      if (s == home_of(line)) continue;
      if (link_messages_since(home_of(line), s, LOP_SNP_INV, line, since) == 0)
        fail($sformatf(
             "%s: home %0d sent no SnpInv for line %h with a lost directory entry to socket %0d",
             what,
             home_of(
                 line
             ),
             line,
             s
             ));
    end
  endfunction

  // Core 0.0.3 holds dirty lines of every home, a clean line in O and a line shared with socket 1,
  // and stops answering snoops. Socket 0 alone contains it; readers in other sockets receive
  // poisoned data for what it held dirty or in O, the reader in its own socket an error fill, and no
  // link times out.
  task automatic stalled_core_three_homes();
    localparam int STALLED = 3;
    line_t dirty[SOCKETS];
    line_t clean = home_line(2, 1510);
    line_t shared = home_line(3, 1511);
    line_t late = home_line(1, 1512);
    longint phase_two;
    int beats;
    int errors;
    int poisoned;
    int count;
    bit [31:0] info;

    u_env.to_core = `KMR_TIMEOUT_GAP;
    u_env.to_snoop = 2 * `KMR_TIMEOUT_GAP;
    u_env.to_req = 3 * `KMR_TIMEOUT_GAP;
    u_env.allowed_classes[ERR_TIMEOUT] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.contain_core_allowed[0] = 32'd1 << STALLED;
    u_env.hang_limit = 30000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();
    u_env.start_log();

    for (int h = 0; h < SOCKETS; h++) begin
      dirty[h] = home_line(h, 1500 + h);
      u_env.st(0, 0, STALLED, dirty[h]);
    end
    u_env.ld(0, 0, STALLED, clean);
    u_env.ld(0, 0, STALLED, late);
    u_env.ld(1, 1, 1, shared);
    u_env.ld(0, 0, STALLED, shared);
    u_env.wait_idle();
    u_env.expect_state(0, 0, STALLED, clean, CORE_E, "setup");
    u_env.expect_state(0, 0, STALLED, shared, CORE_S, "setup");

    // every home, and the core's own socket, needs the stalled core at once
    u_env.stall(0, 0, STALLED, 1'b1, 1'b0, 1'b0);
    for (int h = 1; h < SOCKETS; h++) u_env.ld(h, 0, 0, dirty[h]);
    u_env.ld(0, 2, 0, dirty[0]);
    u_env.st(3, 1, 0, clean);
    u_env.st(2, 2, 0, shared);
    u_env.wait_idle(60000);

    for (int h = 1; h < SOCKETS; h++) begin
      u_env.fills_of(h, 0, 0, dirty[h], beats, errors, poisoned);
      if (beats != 2 || errors != 0 || poisoned != 2)
        fail($sformatf(
             "socket %0d read of its line held dirty by the contained core got %0d beats, %0d with ERR, %0d poisoned, expected a poisoned fill",
             h,
             beats,
             errors,
             poisoned
             ));
    end
    u_env.fills_of(0, 2, 0, dirty[0], beats, errors, poisoned);
    if (beats != 2 || errors != 2 || poisoned != 2)
      fail($sformatf(
           "read in the contained core's socket got %0d beats, %0d with ERR, %0d poisoned, expected an error fill",
           beats,
           errors,
           poisoned
           ));
    u_env.fills_of(3, 1, 0, clean, beats, errors, poisoned);
    if (beats != 2 || errors != 0 || poisoned != 2)
      fail($sformatf(
           "store to the line the contained core held alone in O got %0d beats, %0d with ERR, %0d poisoned, expected a poisoned fill",
           beats,
           errors,
           poisoned
           ));
    u_env.fills_of(2, 2, 0, shared, beats, errors, poisoned);
    if (beats != 2 || errors != 0 || poisoned != 0)
      fail($sformatf(
           "store to the line the contained core shared got %0d beats, %0d with ERR, %0d poisoned, expected clean data",
           beats,
           errors,
           poisoned
           ));

    // a contained core is no longer snooped, and what it held alone in O comes back poisoned
    phase_two = u_env.cycle_now();
    u_env.st(3, 2, 0, late);
    u_env.wait_idle();
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == 0 && entry.cluster == 0 && entry.core == STALLED &&
          entry.channel == CH_SNP && entry.cycle >= phase_two)
        fail($sformatf(
             "the contained core was sent snoop %0d for line %h at cycle %0d", entry.op, entry.line,
             entry.cycle));
    end
    u_env.fills_of(3, 2, 0, late, beats, errors, poisoned);
    if (beats != 2 || errors != 0 || poisoned != 2)
      fail($sformatf(
           "store after the containment to a line the contained core held in O got %0d beats, %0d with ERR, %0d poisoned",
           beats,
           errors,
           poisoned
           ));

    // the core is contained once, by its own socket, and no link is
    u_env.expect_register(0, REG_CONTAIN_CORE, 32'd1 << STALLED, '1, "CONTAIN_CORE");
    for (int s = 0; s < SOCKETS; s++) begin
      if (s != 0) u_env.expect_register(s, REG_CONTAIN_CORE, 0, '1, "CONTAIN_CORE");
      u_env.expect_register(s, REG_CONTAIN_LINK, 0, 32'h77, "CONTAIN_LINK");
    end
    u_env.log_count(0, ERR_TIMEOUT, count);
    if (count < 1) fail("socket 0 logged no timeout");
    u_env.log_info(0, ERR_TIMEOUT, info);
    if (info[INFO_DETAIL_LO+:2] != 0 || info[INFO_CLUSTER_LO+:2] != 0 ||
        info[INFO_CORE_LO+:3] != 3'(STALLED))
      fail($sformatf("socket 0 first TIMEOUT log info %h, expected level 0 for core 0.0.%0d", info,
                     STALLED));
    expect_log_count(0, ERR_CONTAIN, 1, "for one stalled core");
    for (int s = 1; s < SOCKETS; s++) begin
      expect_log_count(s, ERR_TIMEOUT, 0, "while a core of socket 0 stalled");
      expect_log_count(s, ERR_CONTAIN, 0, "while a core of socket 0 stalled");
    end
    u_env.finish_test();
  endtask

  // one bridge reset alone in mid-traffic, with accesses queued for its first cycle out of reset
  task automatic lone_reset_socket(int reset, int count);
    line_t lines[$];
    line_t own_line = home_line(reset, 1800);
    line_t own_store = home_line(reset, 1801);
    line_t other_line = home_line((reset + 1) % SOCKETS, 1802);
    line_t other_store = home_line((reset + 2) % SOCKETS, 1803);
    bit [2:0] partner_links;
    bit [31:0] data;

    u_env.hold_units = 8;
    u_env.allowed_classes[ERR_LINK_DOWN] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.allowed_classes[ERR_TIMEOUT] = 1'b1;
    for (int s = 0; s < SOCKETS; s++)
      u_env.contain_link_allowed[s] = s == reset ? 3'b111 : 3'(1 << u_env.link_toward(s, reset));
    u_env.hang_limit  = 120000;
    u_env.drain_limit = 400000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();
    u_env.hot_pool(lines);
    u_env.start_random_all(lines, count);
    u_env.step(3000);

    u_env.note($sformatf("resetting socket %0d alone", reset));
    for (int p = 0; p < PAIRS; p++)
      if (u_env.pair_a_socket(p) == reset || u_env.pair_b_socket(p) == reset) link_lost[p] = 1'b1;
    u_env.reset_socket_alone(reset, 16);
    u_env.start_log();

    // accesses waiting for the first credit, and a register read in the first cycle
    u_env.expect_register(reset, REG_ID, ID_VALUE, '1, "ID in the first cycle after reset");
    u_env.ld(reset, 0, 0, own_line);
    u_env.st(reset, 2, 0, own_store);
    u_env.ld(reset, 1, 0, other_line);
    u_env.st(reset, 3, 1, other_store);
    u_env.configure_socket(reset);
    u_env.wait_register(reset, REG_STATUS, 32'h1, 32'h1, 5000, "sweep after the lone reset");
    expect_first_requests(reset);

    for (int s = 0; s < SOCKETS; s++) begin
      if (s == reset) continue;
      partner_links = 3'(1 << u_env.link_toward(s, reset));
      u_env.wait_register(s, REG_CONTAIN_LINK, 32'(partner_links), 32'(partner_links), 20000,
                          "containment of the reset socket");
      u_env.wait_register(s, REG_STATUS, 32'(partner_links) << STATUS_CLEANUP_DONE,
                          32'(partner_links) << STATUS_CLEANUP_DONE, 60000,
                          "directory cleanup of the reset socket");
    end
    u_env.wait_lone_reset_links(reset, 80000);
    u_env.wait_register(reset, REG_STATUS, 32'h2, 32'h2, 40000, "home open after the lone reset");
    u_env.wait_idle(u_env.drain_limit);
    u_env.check_lone_reset_end(reset);

    // the reset socket serves its own lines again and fails lines of the others
    u_env.start_log();
    u_env.ld(reset, 0, 5, home_line(reset, 1804));
    u_env.ld(reset, 1, 5, home_line((reset + 3) % SOCKETS, 1805));
    u_env.wait_idle();
    expect_good_fill(reset, 0, 5, home_line(reset, 1804), "own line after the home opened");
    expect_error_fill(reset, 1, 5, home_line((reset + 3) % SOCKETS, 1805),
                      "line of a lost home after the lone reset");
    u_env.apb_read(reset, REG_STATUS, data);
    u_env.note($sformatf("socket %0d STATUS %h after the lone reset", reset, data));
    u_env.finish_test();
  endtask

  // a cluster that holds a credit sends its queued request within two cycles of the first credit
  task automatic expect_first_requests(int s);
    for (int c = 0; c < CLUSTERS; c++) begin
      longint start = u_env.cycle_now();
      while (socket_status[s].first_request[c] < 0) begin
        if (u_env.cycle_now() - start > 2000)
          fail($sformatf("cluster %0d.%0d sent no request within 2000 cycles of the sweep", s, c));
        u_env.step(1);
      end
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      longint credit = socket_status[s].first_credit[c];
      longint request = socket_status[s].first_request[c];
      if (credit < 0 || request > credit + 2)
        fail($sformatf(
             "cluster %0d.%0d sent its first request at cycle %0d, its first REQ credit came at %0d",
             s,
             c,
             request,
             credit
             ));
    end
  endtask

  function automatic void expect_good_fill(int s, int c, int k, line_t line, string what);
    int beats;
    int errors;
    int poisoned;
    u_env.fills_of(s, c, k, line, beats, errors, poisoned);
    if (beats != 2 || errors != 0 || poisoned != 0)
      fail($sformatf(
           "%s: core %0d.%0d.%0d got %0d beats for line %h, %0d with ERR and %0d poisoned, expected a clean fill",
           what,
           s,
           c,
           k,
           beats,
           line,
           errors,
           poisoned
           ));
  endfunction

  // Every bridge is reset together in mid-traffic. Requests and a register read wait for the first
  // cycle after the reset, and traffic on fresh lines then runs as after the first reset.
  task automatic system_reset_mid_traffic(int count);
    line_t lines[$];
    line_t fresh[$];
    bit [31:0] data;

    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 4000);
    u_env.start_system();
    u_env.hot_pool(lines);
    u_env.start_random_all(lines, count);
    u_env.step(2500);

    // The reference model, the link counts and the ledger restart with the system, because every
    // copy, every flit in flight and every open transaction is gone.
    u_env.note("resetting every socket in mid-traffic");
    u_env.running = 1'b0;
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++) cluster_commands[s][c].delete();
    @(negedge u_env.clk);
    u_env.system_rst = 1'b1;
    u_env.step(16);
    u_env.check_ref(kmr_ref_init(), "restart of the reference model");
    for (int p = 0; p < PAIRS; p++)
      for (int d = 0; d < 2; d++) link_stats[p][d].new_flits = link_stats[p][d].accepted;
    u_ledger.restart();
    @(negedge u_env.clk);
    u_env.system_rst = 1'b0;

    // a register read and requests of every cluster in the first cycle
    for (int s = 0; s < SOCKETS; s++) begin
      fork
        automatic int socket = s;
        u_env.expect_register(socket, REG_ID, ID_VALUE, '1, "ID in the first cycle after reset");
      join_none
    end
    u_env.hot_pool(fresh, 64, 512);
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < CLUSTERS; c++) u_env.ld(s, c, 0, fresh[(4 * s + c) % fresh.size()]);
    wait fork;
    for (int s = 0; s < SOCKETS; s++) u_env.configure_socket(s);
    for (int s = 0; s < SOCKETS; s++) u_env.wait_socket_ready(s, 20000);
    for (int s = 0; s < SOCKETS; s++) expect_first_requests(s);
    u_env.last_progress = u_env.cycle_now();
    u_env.last_completions = u_env.total_completions();
    u_env.running = 1'b1;
    u_env.wait_idle();
    for (int s = 0; s < SOCKETS; s++) begin
      u_env.apb_read(s, REG_STATUS, data);
      if (data[STATUS_LINK_DOWN+:3] != 0)
        fail($sformatf("socket %0d shows links down after the system reset: STATUS %h", s, data));
    end

    u_env.start_random_all(fresh, count);
    u_env.wait_idle();
    u_env.check_inclusion("after the system reset");
    u_env.coherence_sweep(fresh, 0, 3, 7);
    u_env.finish_test();
  endtask

  // idle forwards inside a cluster on every socket, request on the REQ wire to snoop on the SNP wire
  task automatic intra_cluster_forward();
    longint worst = 0;

    u_env.start_system();
    for (int s = 0; s < SOCKETS; s++) begin
      line_t line = u_env.home_line((s + s / 2) % SOCKETS, 500 + s);
      int cluster = s;
      int holder = s;
      int requester = (s + 3) % CORES;
      bit unique_op = s[0];
      longint latency;

      u_env.ld(s, cluster, holder, line);
      u_env.wait_idle();
      u_env.expect_state(s, cluster, holder, line, CORE_E, "forward setup");
      u_env.step(200);
      u_env.start_log();
      if (unique_op) u_env.st(s, cluster, requester, line);
      else u_env.ld(s, cluster, requester, line);
      u_env.wait_idle();
      if (forward_samples.size() != 1 ||
          forward_samples[0].op != (unique_op ? OP_SNP_FWD_UNIQUE : OP_SNP_FWD_SHARED) ||
          forward_samples[0].line != line)
        fail($sformatf(
             "%s of line %h by core %0d.%0d.%0d produced %0d forwarding snoops",
             unique_op ? "ReadUnique" : "ReadShared",
             line,
             s,
             cluster,
             requester,
             forward_samples.size()
             ));
      latency = forward_samples[0].snoop_cycle - forward_samples[0].request_cycle;
      $display("forward on socket %0d (%s, line %h, home %0d): %0d cycles", s,
               unique_op ? "SnpFwdUnique" : "SnpFwdShared", line, home_of(line), latency);
      if (latency > worst) worst = latency;
      if (unique_op) begin
        u_env.expect_state(s, cluster, requester, line, CORE_M, "forwarded ReadUnique");
        u_env.expect_only(s, cluster, requester, line, "forwarded ReadUnique");
      end else begin
        u_env.expect_state(s, cluster, requester, line, CORE_S, "forwarded ReadShared");
        u_env.expect_state(s, cluster, holder, line, CORE_S, "forwarded ReadShared");
      end
    end
    $display("MEASURED forward_latency %0d", worst);
    if (worst > FORWARD_LIMIT)
      fail($sformatf(
           "idle intra-cluster forward took %0d cycles, the specification's limit is %0d",
           worst,
           FORWARD_LIMIT
           ));
    u_env.finish_test();
  endtask

  // cycle of the first logged message of one kind for one line at one port, or -1
  function automatic longint port_cycle(int s, int c, int channel, int op, line_t line);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == channel && entry.op == op &&
          entry.line == line)
        return entry.cycle;
    end
    return -1;
  endfunction

  // Idle reads on every socket, timed from the REQ wire: a ReadShared served by a core of another
  // cluster, to its SnpShared and to the first fill beat, and a ReadShared of an uncached line of
  // each other home, to the first fill beat. Memory reads take a fixed 20 cycles.
  task automatic idle_latency();
    longint cross_snoop = 0;
    longint cross_fill = 0;
    longint remote_low = 0;
    longint remote_high = 0;

    u_env.all_memory_knob(MEM_READ_LATENCY, 20);
    u_env.all_memory_knob(MEM_READ_JITTER, 0);
    u_env.start_system();
    for (int s = 0; s < SOCKETS; s++) begin
      line_t line = home_line((s + 1) % SOCKETS, 600 + s);
      int holder = s;
      int cluster = (s + 1) % CLUSTERS;
      longint sent;
      longint snooped;
      longint filled;

      // cross-cluster read
      u_env.ld(s, holder, 0, line);
      u_env.wait_idle();
      u_env.expect_state(s, holder, 0, line, CORE_E, "cross-cluster setup");
      u_env.step(200);
      u_env.start_log();
      u_env.ld(s, cluster, 1, line);
      u_env.wait_idle();
      sent = port_cycle(s, cluster, CH_REQ, OP_READ_SHARED, line);
      snooped = port_cycle(s, holder, CH_SNP, OP_SNP_SHARED, line);
      filled = u_env.first_fill_cycle(s, cluster, 1, line);
      if (sent < 0 || snooped < 0 || filled < 0)
        fail($sformatf(
             "cross-cluster read of line %h on socket %0d: request %0d, SnpShared %0d, fill %0d",
             line,
             s,
             sent,
             snooped,
             filled
             ));
      u_env.expect_state(s, cluster, 1, line, CORE_S, "cross-cluster read");
      $display(
          "cross-cluster read on socket %0d (line %h, home %0d): SnpShared %0d, fill %0d cycles",
          s, line, home_of(line), snooped - sent, filled - sent);
      if (snooped - sent > cross_snoop) cross_snoop = snooped - sent;
      if (filled - sent > cross_fill) cross_fill = filled - sent;

      // remote misses
      for (int offset = 1; offset < SOCKETS; offset++) begin
        line_t remote = home_line((s + offset) % SOCKETS, 700 + SOCKETS * s + offset);
        u_env.step(200);
        u_env.start_log();
        u_env.ld(s, cluster, 2, remote);
        u_env.wait_idle();
        sent   = port_cycle(s, cluster, CH_REQ, OP_READ_SHARED, remote);
        filled = u_env.first_fill_cycle(s, cluster, 2, remote);
        if (sent < 0 || filled < 0)
          fail(
              $sformatf(
              "remote miss of line %h on socket %0d: request %0d, fill %0d", remote, s, sent, filled
              ));
        $display("remote miss on socket %0d (line %h, home %0d): fill %0d cycles", s, remote,
                 home_of(remote), filled - sent);
        if (remote_low == 0 || filled - sent < remote_low) remote_low = filled - sent;
        if (filled - sent > remote_high) remote_high = filled - sent;
      end
    end
    $display("MEASURED cross_cluster_snoop %0d", cross_snoop);
    $display("MEASURED cross_cluster_fill %0d", cross_fill);
    $display("MEASURED remote_miss %0d to %0d", remote_low, remote_high);
    u_env.finish_test();
  endtask

  // Random traffic over lines of one snoop filter set. Where the set hashes leave room, the lines
  // also share one directory set, and then the reduced sizes must evict directory ways as well.
  task automatic random_alias(int count);
    line_t lines[$];
    bit one_directory_set = 1'b1;
    kmr_case_reader::alias_pool(lines, ALIAS_LINES);
    foreach (lines[i]) if (dir_set_of(lines[i]) != dir_set_of(lines[0])) one_directory_set = 1'b0;
    u_env.run_random(lines, count, 4000);
    $display("MEASURED alias_evictions snoop filter %0d, directory %0d (%0d lines, %0d ways)",
             u_races.evictions_of(1'b0), u_races.evictions_of(1'b1), ALIAS_LINES, `KMR_SF_WAYS);
    if (u_races.evictions_of(1'b0) == 0)
      fail($sformatf("%0d lines of one snoop filter set caused no snoop filter eviction", ALIAS_LINES));
    if (one_directory_set && ALIAS_LINES > `KMR_DIR_WAYS && u_races.evictions_of(1'b1) == 0)
      fail($sformatf("%0d lines of one directory set caused no directory eviction", ALIAS_LINES));
    u_env.finish_test();
  endtask

  // The hot and aliasing lines under backpressure: cluster credits of one or two per down channel
  // returned at half rate, slow snoop answers and forwards, and memory that stalls its channels. The
  // completion bound assumes a faster environment, so only the hang limit applies.
  task automatic random_backpressure(int count);
    line_t lines[$];
    line_t aliases[$];
    u_env.hang_limit = 60000;
    u_env.all_clusters_knob(KNOB_SNP_CREDITS, 1);
    u_env.all_clusters_knob(KNOB_RSP_CREDITS, 2);
    u_env.all_clusters_knob(KNOB_DAT_CREDITS, 2);
    u_env.all_clusters_knob(KNOB_CREDIT_SKIP, 50);
    u_env.all_clusters_knob(KNOB_SNOOP_DELAY_MAX, 12);
    u_env.all_clusters_knob(KNOB_FORWARD_DELAY, 8);
    u_env.all_memory_knob(MEM_READY_PERCENT, 40);
    u_env.all_memory_knob(MEM_READ_LATENCY, 80);
    u_env.all_memory_knob(MEM_READ_JITTER, 60);
    u_env.all_memory_knob(MEM_WRITE_LATENCY, 80);
    u_env.all_memory_knob(MEM_WRITE_JITTER, 60);
    u_env.hot_pool(lines);
    kmr_case_reader::alias_pool(aliases, ALIAS_LINES);
    foreach (aliases[i]) lines.push_back(aliases[i]);
    u_env.run_random(lines, count, 0);
    u_env.coherence_sweep(lines, 0, 3, 7);
    u_env.finish_test();
  endtask

  `include "dv/sys/four_socket/kmr_sys4_ras_tests.svh"
  `include "dv/sys/four_socket/kmr_sys4_recovery_tests.svh"
  `include "dv/sys/four_socket/kmr_sys4_bound_tests.svh"
  `include "dv/sys/four_socket/kmr_sys4_timeout_tests.svh"
  `include "dv/sys/four_socket/kmr_sys4_evict_tests.svh"
  `include "dv/sys/four_socket/kmr_sys4_poison_tests.svh"
  `include "dv/sys/four_socket/kmr_sys4_contain_tests.svh"
  `include "dv/sys/four_socket/kmr_sys4_upgrade_tests.svh"
  `include "dv/sys/four_socket/kmr_sys4_set_error_tests.svh"

  initial begin
    line_t lines[$];
    string path;
    int count;

    @(posedge u_env.clk);
    if (!$value$plusargs("ops=%d", count)) count = 200;
    $display("test %s on four sockets", u_env.test_name);
    case (u_env.test_name)
      "random_hot64": begin
        u_env.hot_pool(lines);
        u_env.test_random(lines, count, 4000);
      end
      "random_alias": random_alias(count);
      "random_backpressure": random_backpressure(count);
      "intra_cluster_forward": intra_cluster_forward();
      "idle_latency": idle_latency();
      "all_cores_one_line": all_cores_one_line();
      "one_line_mixed": one_line_mixed();
      "store_loop_one_line": store_loop_one_line();
      "writeback_loop_one_line": writeback_loop_one_line();
      "home_store_loop": home_store_loop();
      "handoff_event_load": handoff_event_load();
      "link_errors": link_errors(count);
      "array_errors": array_errors(count);
      "lookup_rate": lookup_rate(count);
      "remote_line_rate": remote_line_rate(count);
      "parked_alias_crossed": parked_alias_crossed();
      "stalled_core_contained": u_env.test_stalled_core_contained();
      "lone_reset_mid_traffic": u_env.test_lone_reset_mid_traffic(count);
      "lone_reset_home_lines": lone_reset_home_lines();
      "retrain_fail_shared_owned": u_env.test_retrain_fail_shared_owned(count);
      "link_retrain_resume": link_retrain_resume(count);
      "link_error_links": link_error_links(count);
      "retrain_fail_errors": retrain_fail_errors(count);
      "race_sf_evict_vs_forward": race_sf_evict_vs_forward();
      "race_home_snoop_vs_sf_evict": race_home_snoop_vs_sf_evict();
      "race_dir_evict_vs_request": race_dir_evict_vs_request();
      "ce_scrubbed": ce_scrubbed();
      "sf_ue_broadcast": sf_ue_broadcast();
      "dir_ue_invalidate": dir_ue_invalidate();
      "stalled_core_three_homes": stalled_core_three_homes();
      "lone_reset_socket": begin
        int reset;
        if (!$value$plusargs("reset_socket=%d", reset)) reset = 0;
        lone_reset_socket(reset, count);
      end
      "system_reset_mid_traffic": system_reset_mid_traffic(count);
      "ras_logs_traffic": ras_logs_traffic();
      "timeout_order": timeout_order();
      "contained_snoop_other_holder", "lost_home_cached_reads", "sf_count_two_holders",
          "dir_count_two_holders", "dir_count_home_clusters", "dir_ue_log_line", "poison_log_line",
          "dir_errors_logged_once", "wb_full_home_snoops":
      recovery_test(u_env.test_name);
      "home_line_evict_chain": home_line_evict_chain();
      "escalation_upgrade": escalation_upgrade();
      "timeout_snoop_bounds", "timeout_read_bounds", "timeout_writeback_bounds":
      timeout_test(u_env.test_name);
      "evict_retrain": evict_retrain();
      "escalation_queue_edge": escalation_queue_edge();
      "poison_remote_home": poison_remote_home();
      "error_storm": error_storm();
      "contained_queued_snoop": contained_queued_snoop();
      "contained_decided_read": contained_decided_read();
      "contained_request_waits": contained_request_waits();
      "contained_late_beats": contained_late_beats();
      "lost_home_walk": lost_home_walk();
      "mem_error_count": mem_error_count();
      "lost_home_upgrade_walk", "escalated_upgrade_walk", "upgrade_timeout_walk",
          "lost_home_upgrade_random", "upgrade_error_lost_sharer", "poison_upgrade_cover":
      upgrade_test(u_env.test_name, count);
      "dir_ce_two_in_set", "dir_ue_two_in_set", "sf_ce_two_clusters", "sf_ue_two_clusters":
      set_error_test(u_env.test_name);
      "case": begin
        if (!$value$plusargs("case=%s", path)) fail("+test=case without +case=<file>");
        u_env.test_case(path);
      end
      default:
      if (u_env.test_name.len() > 5 && u_env.test_name.substr(0, 4) == "race_")
        races(u_env.test_name);
      else fail($sformatf("unknown test '%s'", u_env.test_name));
    endcase
  end

endmodule
