  // completion bound with evicting holders, and the op of a waiting escalation
  localparam int EVICT_CHAIN_ROUNDS = 24;
  localparam int UPGRADE_READ_LATENCY = 600;

  function automatic longint socket_worst_completion(int s);
    longint worst = 0;
    for (int c = 0; c < CLUSTERS; c++)
    if (cluster_status[s][c].latency_max > worst) worst = cluster_status[s][c].latency_max;
    return worst;
  endfunction

  // Cores 0 to 3 of every port of the home socket read a line of their own home and send Evict as
  // soon as their CompAck is out, while one core of each other socket keeps a request for the line
  // at the home. Each local read must still be served by a hand-off inside the socket.
  task automatic home_line_evict_chain();
    line_t line = home_line(0, 820);
    longint local_worst;

    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.start_system();
    u_env.start_log();
    for (int s = 1; s < SOCKETS; s++)
    for (int round = 0; round < EVICT_CHAIN_ROUNDS; round++) begin
      if (s == 3) u_env.ld(s, 0, 0, line);
      else u_env.st(s, 0, 0, line);
      u_env.ev(s, 0, 0, line);
    end
    u_env.step(40);
    for (int c = 0; c < CLUSTERS; c++)
    for (int k = 0; k < 4; k++) begin
      u_env.ld(0, c, k, line);
      u_env.ev(0, c, k, line);
    end
    u_env.wait_idle();
    local_worst = socket_worst_completion(0);
    $display("MEASURED home_socket_worst_completion %0d", local_worst);
    check_completion_bound();
    u_env.finish_test();
  endtask

  // An escalated ReadShared waits for a remote tracker entry, which every entry of its slice holds
  // for a slow home read, while other reads of its line are queued behind it. It must leave as
  // RdUnique. The reads that hold the entries use their own snoop filter sets, so that none parks,
  // and one more than the entries, so that every entry is taken before the read arrives.
  task automatic escalation_upgrade();
    int gaps[3] = '{0, 16, 64};

    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.socket_memory_knob(1, MEM_READ_LATENCY, UPGRADE_READ_LATENCY);
    u_env.start_system();
    u_env.start_log();
    foreach (gaps[round]) begin
      line_t line = sf_alias_line(1, round, `KMR_RT_ENTRIES + 1, 0);
      int shared_count;
      int unique_count;

      for (int index = 0; index <= `KMR_RT_ENTRIES; index++)
        u_env.ld(0, index / CORES, index % CORES, sf_alias_line(1, round, index, 0));
      u_env.step(40);
      u_env.ld(0, 2, 0, line);
      u_env.step(gaps[round]);
      u_env.ld(0, 3, 0, line);
      u_env.ld(0, 3, 1, line);
      u_env.wait_idle();
      shared_count = u_env.link_count(0, 1, LOP_RD_SHARED, line);
      unique_count = u_env.link_count(0, 1, LOP_RD_UNIQUE, line);
      $display("MEASURED escalation gap %0d: RdShared %0d RdUnique %0d", gaps[round], shared_count,
               unique_count);
      if (shared_count != 0 || unique_count != 1) begin
        foreach (port_log[index])
          if (port_log[index].line == line && port_log[index].socket == 0)
            $display("port %0d %0d.%0d ch %0d op %0d core %0d", port_log[index].cycle,
                     port_log[index].socket, port_log[index].cluster, port_log[index].channel,
                     port_log[index].op, port_log[index].core);
        foreach (link_log[index])
          if (link_log[index].from_socket == 0 && !link_log[index].data)
            $display("link %0d 0>%0d op %0d line %h", link_log[index].cycle,
                     link_log[index].to_socket, link_log[index].op, link_log[index].line);
      end
      if (shared_count != 0 || unique_count != 1)
        fail($sformatf(
             "gap %0d: socket 0 sent %0d RdShared and %0d RdUnique for line %h, whose ReadShared waited for a tracker entry with two reads queued behind it, expected one RdUnique",
             gaps[round],
             shared_count,
             unique_count,
             line
             ));
    end
    u_env.finish_test();
  endtask

  // one read of line L escalated while every remote tracker entry of its slice waits on a slow
  // home, and another read of L offered a given number of cycles after it (or none)
  localparam int QUEUE_CYCLES = 10;

  typedef struct {
    longint first;
    longint second;
    longint sent;
    longint data;
    int shared_count;
    int unique_count;
  } edge_round_t;

  task automatic escalation_round(int round, int offset, output edge_round_t result);
    int slice = round % `KMR_SLICES;
    line_t line = sf_alias_line(1, slice, `KMR_RT_ENTRIES + 1, round);
    line_t holders[$];
    longint pushed;

    u_env.start_log();
    for (int index = 0; index <= `KMR_RT_ENTRIES; index++) begin
      holders.push_back(sf_alias_line(1, slice, index, round));
      u_env.ld(0, index / CORES, index % CORES, holders[index]);
    end
    u_env.step(40);
    u_env.ld(0, 2, 0, line);
    pushed = u_env.cycle_now();
    if (offset >= 0) begin
      while (u_env.cycle_now() < pushed + longint'(offset)) u_env.step(1);
      u_env.ld(0, 3, 0, line);
    end
    u_env.wait_idle();

    result.first = request_sent(0, 2, 0, line);
    result.second = offset >= 0 ? request_sent(0, 3, 0, line) : -1;
    result.shared_count = u_env.link_count(0, 1, LOP_RD_SHARED, line);
    result.unique_count = u_env.link_count(0, 1, LOP_RD_UNIQUE, line);
    result.sent = first_link_message(0, 1, LOP_RD_SHARED, line, 0);
    if (result.sent < 0) result.sent = first_link_message(0, 1, LOP_RD_UNIQUE, line, 0);
    result.data = -1;
    foreach (link_log[index])
      if (link_log[index].data && link_log[index].from_socket == 1 &&
          link_log[index].to_socket == 0 && link_log[index].op == LOP_DATA &&
          link_log[index].cycle > result.first) begin
        result.data = link_log[index].cycle;
        break;
      end

    // every line goes again, so that the next round finds its sets empty
    foreach (holders[index]) u_env.ev(0, index / CORES, index % CORES, holders[index]);
    u_env.ev(0, 2, 0, line);
    if (offset >= 0) u_env.ev(0, 3, 0, line);
    u_env.wait_idle();
  endtask

  // A request is queued 10 cycles after its REQ on an otherwise idle slice, and an escalated
  // ReadShared leaves as RdUnique exactly when another read of its line is queued as its message is
  // sent. The message waits for a remote tracker entry, so the second read is swept across its
  // send. The send itself does not show at the ports, and the fills that free the entry keep the
  // slice busy before it. The ports bound it between the first Data that can free an entry and the
  // flit on the link: a second read offered 10 cycles before that Data must make the message
  // RdUnique, and one offered fewer than 10 cycles before the flit must leave it RdShared.
  task automatic escalation_queue_edge();
    edge_round_t calibration;
    edge_round_t result;
    int offsets[$];
    int round = 0;
    longint closest_unique = -1;
    longint to_flit;
    longint to_data;
    string problem = "";

    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.socket_memory_knob(1, MEM_READ_LATENCY, UPGRADE_READ_LATENCY);
    u_env.start_system();

    escalation_round(round++, -1, calibration);
    if (calibration.sent < 0 || calibration.data < 0 || calibration.unique_count != 0)
      fail($sformatf(
           "the calibration read was not escalated as one RdShared after a Data (RdShared at %0d, first Data at %0d, %0d RdUnique)",
           calibration.sent,
           calibration.data,
           calibration.unique_count
           ));
    to_flit = calibration.sent - calibration.first;
    to_data = calibration.data - calibration.first;
    $display(
        "MEASURED escalation_edge_calibration RdShared %0d and first Data %0d cycles after the REQ",
        to_flit, to_data);
    for (longint at = to_data - QUEUE_CYCLES - 6; at <= to_data - QUEUE_CYCLES; at += 3)
      offsets.push_back(int'(at));
    for (longint at = to_flit - 4 * QUEUE_CYCLES; at <= to_flit + 2; at++)
      if (at > to_data - QUEUE_CYCLES && (at >= to_flit - 2 * QUEUE_CYCLES || at % 2 == 0))
        offsets.push_back(int'(at));

    foreach (offsets[index]) begin
      longint gap;
      escalation_round(round++, offsets[index], result);
      gap = result.sent - result.second;
      $display(
          "MEASURED escalation_edge offset %0d: second REQ %0d cycles before the flit, %0d before the first Data, RdShared %0d RdUnique %0d",
          result.second - result.first, gap, result.data - result.second, result.shared_count,
          result.unique_count);
      if (result.second < 0 || result.sent < 0 || result.shared_count + result.unique_count != 1) begin
        if (problem == "")
          problem = $sformatf(
              "offset %0d: socket 0 sent %0d RdShared and %0d RdUnique for one escalated read, second REQ at %0d",
              offsets[index],
              result.shared_count,
              result.unique_count,
              result.second
          );
        continue;
      end
      if (result.unique_count == 1 && (closest_unique < 0 || gap < closest_unique))
        closest_unique = gap;
      if (result.data >= 0 && result.second + QUEUE_CYCLES <= result.data &&
          result.unique_count != 1 && problem == "")
        problem = $sformatf(
            "a read offered %0d cycles before the first Data on an idle slice was queued by then, but the escalation left as RdShared at cycle %0d",
            result.data - result.second,
            result.sent
        );
      if (result.second + QUEUE_CYCLES > result.sent && result.unique_count != 0 && problem == "")
        problem = $sformatf(
            "a read offered %0d cycles before the RdShared flit cannot have been queued when the message was sent, but it left as RdUnique at cycle %0d",
            gap,
            result.sent
        );
    end
    $display("MEASURED escalation_edge_closest_unique %0d cycles before the flit", closest_unique);
    if (problem != "") fail(problem);
    u_env.finish_test();
  endtask

  // store loop on one line
  localparam int LOOP_STORES = 4;
  localparam int LOOP_LINE_INDEX = 840;
  localparam longint FAST_HANDOFF = 22;
  localparam longint SLOW_HANDOFF = 31;

  function automatic longint stores_made();
    longint total = 0;
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++) total += cluster_status[s][c].stores;
    return total;
  endfunction

  // A local hand-off runs from one CompAck to the next at the ports of one socket, with no CompAck
  // of another socket between them. Only the loop's line is in flight, so every CompAck is its own.
  function automatic void handoff_figures(int home);
    longint acks[$];
    int owners[$];
    int histogram[longint];
    int visits = 1;
    int handoffs = 0;
    int fast = 0;
    int slow = 0;
    int late = 0;
    int late_in_visit = 0;
    int worst_visit = 0;
    longint shortest = -1;
    longint longest = 0;
    longint total = 0;
    string spread = "";

    foreach (port_log[index])
      if (port_log[index].channel == CH_RSPU && port_log[index].op == OP_COMP_ACK) begin
        acks.push_back(port_log[index].cycle);
        owners.push_back(port_log[index].socket);
      end
    for (int i = 1; i < acks.size(); i++) begin
      longint gap = acks[i] - acks[i-1];
      if (owners[i] != owners[i-1]) begin
        visits++;
        late_in_visit = 0;
        continue;
      end
      handoffs++;
      total += gap;
      if (shortest < 0 || gap < shortest) shortest = gap;
      if (gap > longest) longest = gap;
      if (gap <= FAST_HANDOFF) fast++;
      else if (gap <= SLOW_HANDOFF) slow++;
      else late++;
      if (gap > FAST_HANDOFF) late_in_visit++;
      if (late_in_visit > worst_visit) worst_visit = late_in_visit;
      if (histogram.exists(gap)) histogram[gap]++;
      else histogram[gap] = 1;
    end
    foreach (histogram[gap]) spread = {spread, $sformatf(" %0d:%0d", gap, histogram[gap])};

    $display(
        "MEASURED store_loop home %0d: %0d CompAcks, %0d socket visits, %0d local hand-offs of %0d to %0d cycles (mean %0.1f), %0d within %0d, %0d within %0d, %0d longer, at most %0d over %0d in one visit",
        home, acks.size(), visits, handoffs, shortest, longest,
        handoffs > 0 ? real'(total) / real'(handoffs) : 0.0, fast, FAST_HANDOFF, slow, SLOW_HANDOFF,
        late, worst_visit, FAST_HANDOFF);
    $display("MEASURED store_loop home %0d hand-offs (cycles:count):%s", home, spread);
  endfunction

  // Cycles from the snoop that takes a core's copy to the core's next request, as the ports see
  // them. The request can leave before the answer, so it is timed from the snoop.
  function automatic void snoop_to_request(output int count, output longint worst,
                                           output real mean);
    longint snooped_at[SOCKETS][CLUSTERS][CORES];
    longint total = 0;
    count = 0;
    worst = 0;
    foreach (snooped_at[s, c, k]) snooped_at[s][c][k] = -1;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.channel == CH_SNP) snooped_at[entry.socket][entry.cluster][entry.core] = entry.cycle;
      if (entry.channel == CH_REQ && snooped_at[entry.socket][entry.cluster][entry.core] >= 0) begin
        longint gap = entry.cycle - snooped_at[entry.socket][entry.cluster][entry.core];
        count++;
        total += gap;
        if (gap > worst) worst = gap;
        snooped_at[entry.socket][entry.cluster][entry.core] = -1;
      end
    end
    mean = count > 0 ? real'(total) / real'(count) : 0.0;
  endfunction

  // Every core stores LOOP_STORES times to one line of the home and asks for it again as soon as
  // it has answered the snoop that took its copy. The stores left to the last holder hit.
  task automatic store_loop_phase(int home);
    line_t line = home_line(home, LOOP_LINE_INDEX);
    longint stores_before = stores_made();
    longint start;
    port_event_t slowest;
    longint worst;
    longint finished;
    int requests = 0;
    int again;
    longint gap_worst;
    real gap_mean;

    u_env.start_log();
    start = u_env.cycle_now();
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++)
    for (int k = 0; k < CORES; k++) model_call(s, c, CALL_LOOP, k, line, LOOP_STORES);
    u_env.wait_idle();
    foreach (port_log[index]) requests += int'(port_log[index].channel == CH_REQ);
    handoff_figures(home);
    find_slowest(slowest, worst, finished);
    $display("MEASURED store_loop home %0d: line %h, %0d ReadUnique in %0d cycles, worst completion %0d (core %0d.%0d.%0d)",
             home, line, requests, u_env.cycle_now() - start, worst, slowest.socket,
             slowest.cluster, slowest.core);
    snoop_to_request(again, gap_worst, gap_mean);
    $display("MEASURED store_loop home %0d: %0d requests after a snoop took the copy, %0.1f cycles after the snoop on average and at most %0d",
             home, again, gap_mean, gap_worst);
    check_completion_bound();

    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++) model_call(s, c, CALL_END_LOOPS, 0, line, 0);
    u_env.wait_idle();
    if (stores_made() - stores_before != longint'(SOCKETS * CLUSTERS * CORES * LOOP_STORES))
      fail($sformatf("home %0d: %0d stores made, expected %0d", home, stores_made() - stores_before,
                     SOCKETS * CLUSTERS * CORES * LOOP_STORES));
  endtask

  task automatic store_loop_one_line();
    int home;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.start_system();
    if ($value$plusargs("home=%d", home)) store_loop_phase(home);
    else for (home = 0; home < SOCKETS; home++) store_loop_phase(home);
    u_env.finish_test();
  endtask

  // Every core stores to one line of the home and writes it back or evicts it as soon as the store
  // is done, LOOP_STORES times. The WriteBacks of the cores that a visit has served then wait in
  // the line's chain, and the home snoop that ends the visit may queue behind them.
  task automatic writeback_loop_phase(int home);
    line_t line = home_line(home, LOOP_LINE_INDEX + 1);
    longint start;
    port_event_t slowest;
    longint worst;
    longint finished;
    int requests = 0;
    int writebacks = 0;

    u_env.start_log();
    start = u_env.cycle_now();
    for (int round = 0; round < LOOP_STORES; round++)
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++)
    for (int k = 0; k < CORES; k++) begin
      u_env.st(s, c, k, line);
      u_env.ev(s, c, k, line);
    end
    u_env.wait_idle();
    foreach (port_log[index])
      if (port_log[index].channel == CH_REQ) begin
        requests++;
        writebacks += int'(port_log[index].op == OP_WRITE_BACK);
      end
    handoff_figures(home);
    find_slowest(slowest, worst, finished);
    $display("MEASURED writeback_loop home %0d: line %h, %0d requests of which %0d WriteBacks in %0d cycles, worst completion %0d (core %0d.%0d.%0d)",
             home, line, requests, writebacks, u_env.cycle_now() - start, worst, slowest.socket,
             slowest.cluster, slowest.core);
    check_completion_bound();
  endtask

  task automatic writeback_loop_one_line();
    int home;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.start_system();
    if ($value$plusargs("home=%d", home)) writeback_loop_phase(home);
    else for (home = 0; home < SOCKETS; home++) writeback_loop_phase(home);
    u_env.finish_test();
  endtask

  // cores of the cluster model as seen by the section Performance environment
  task automatic performance_environment();
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_SNOOP_DELAY_MIN, 0);
    u_env.all_clusters_knob(KNOB_SNOOP_DELAY_MAX, 3);
    u_env.all_clusters_knob(KNOB_FORWARD_DELAY, 1);
    u_env.all_clusters_knob(KNOB_FORWARD_JITTER, 2);
    u_env.all_clusters_knob(KNOB_ACK_JITTER, 1);
    u_env.all_memory_knob(MEM_READ_LATENCY, 10);
    u_env.all_memory_knob(MEM_READ_JITTER, 50);
    u_env.all_memory_knob(MEM_WRITE_LATENCY, 10);
    u_env.all_memory_knob(MEM_WRITE_JITTER, 50);
  endtask

  // home store loop
  localparam int HOME_LOOP_CYCLES = 10000;
  localparam int HOME_LOOP_LINE_INDEX = 850;
  localparam bit [7:0] HOME_LOOP_STORES = 8'haa;

  typedef struct {
    int socket;
    int cluster;
    int core;
    longint sent;
    longint done;
    int open_at_send;
  } unique_wait_t;

  // Each ReadUnique of the port log ends with its last fill beat, its Comp or, when it was
  // forwarded, its CompAck.
  function automatic void unique_waits(ref unique_wait_t waits[$]);
    int open_index[int];
    int open_count[SOCKETS];
    waits.delete();
    foreach (open_count[s]) open_count[s] = 0;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      int key = (entry.socket * CLUSTERS + entry.cluster) * 1024 + entry.id;
      bit ends = entry.channel == CH_RSPD || (entry.channel == CH_DATD && entry.beat) ||
          (entry.channel == CH_RSPU && entry.op == OP_COMP_ACK);
      if (entry.channel == CH_REQ && entry.op == OP_READ_UNIQUE) begin
        unique_wait_t wait_entry;
        wait_entry.socket = entry.socket;
        wait_entry.cluster = entry.cluster;
        wait_entry.core = entry.core;
        wait_entry.sent = entry.cycle;
        wait_entry.done = -1;
        open_count[entry.socket]++;
        wait_entry.open_at_send = open_count[entry.socket];
        open_index[key] = waits.size();
        waits.push_back(wait_entry);
      end else if (ends && open_index.exists(key)) begin
        int position = open_index[key];
        if (entry.channel == CH_RSPU && entry.core != waits[position].core) continue;
        waits[position].done = entry.cycle;
        open_index.delete(key);
        open_count[entry.socket]--;
      end
    end
  endfunction

  // fills and grants of the home on the links, by the header of the first beat
  function automatic int home_grants(int home, int to_socket, longint from_cycle, longint to_cycle);
    int count = 0;
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      if (!entry.data || entry.beat || entry.op != LOP_DATA || entry.from_socket != home) continue;
      if (to_socket >= 0 ? entry.to_socket != to_socket : entry.to_socket == home) continue;
      if (entry.cycle > from_cycle && entry.cycle <= to_cycle) count++;
    end
    return count;
  endfunction

  // Every core of the home socket takes a line of its own home with ReadUnique and gives it up at
  // once, by Evict or, for the odd cores that store, by WriteBack, then asks for it again. The odd
  // cores store so that both kinds of release sit between the reads of the line. One core at a time
  // of each other socket stores to the line, so that each of those sockets keeps a request for it.
  task automatic home_store_loop();
    int home;
    line_t line;
    unique_wait_t waits[$];
    unique_wait_t slowest;
    longint start;
    longint stop;
    longint worst = -1;
    int home_fills = 0;
    int fills_during = 0;
    int remote_requests = 0;
    int grants[SOCKETS];
    bit [7:0] stores;

    if (!$value$plusargs("home=%d", home)) home = 0;
    if (!$value$plusargs("home_stores=%h", stores)) stores = HOME_LOOP_STORES;
    line = home_line(home, HOME_LOOP_LINE_INDEX);
    performance_environment();
    u_env.start_system();
    u_env.start_log();
    start = u_env.cycle_now();
    for (int s = 0; s < SOCKETS; s++)
    if (s != home) model_call(s, 0, CALL_CHAIN, 0, line, int'(!$test$plusargs("chain_keep")));
    for (int c = 0; c < CLUSTERS; c++)
    for (int k = 0; k < CORES; k++) model_call(home, c, CALL_RELEASE, k, line, stores[k]);
    u_env.step(HOME_LOOP_CYCLES);
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++) model_call(s, c, CALL_STOP_LOOPS, 0, line, 0);
    stop = u_env.cycle_now();
    u_env.wait_idle();

    // figures
    unique_waits(waits);
    foreach (waits[index]) begin
      if (waits[index].done < 0)
        fail($sformatf(
             "ReadUnique of core %0d.%0d.%0d sent at cycle %0d has no fill at the ports",
             waits[index].socket,
             waits[index].cluster,
             waits[index].core,
             waits[index].sent - start
             ));
      if (waits[index].socket == home) home_fills++;
      else remote_requests++;
      if (waits[index].done - waits[index].sent > worst) begin
        worst   = waits[index].done - waits[index].sent;
        slowest = waits[index];
      end
    end
    foreach (waits[index])
    if (waits[index].socket == home && waits[index].done > slowest.sent &&
        waits[index].done <= slowest.done && waits[index].sent != slowest.sent)
      fills_during++;
    foreach (grants[s]) grants[s] = s == home ? 0 : home_grants(home, s, start, u_env.cycle_now());
    $display(
        "MEASURED home_store_loop home %0d line %h: %0d cycles of loops, %0d fills of the home socket's cores, %0d ReadUniques of the other sockets' cores, %0d grants of the home to the other sockets (%0d, %0d, %0d, %0d by socket)",
        home, line, stop - start, home_fills, remote_requests,
        grants[0] + grants[1] + grants[2] + grants[3], grants[0], grants[1], grants[2], grants[3]);
    $display(
        "MEASURED home_store_loop slowest ReadUnique %0d cycles: core %0d.%0d.%0d, sent at cycle %0d and filled at %0d of the loop, with %0d ReadUniques of its socket outstanding, while %0d other cores of the home socket were filled and the home granted the line %0d times to the other sockets",
        worst, slowest.socket, slowest.cluster, slowest.core, slowest.sent - start,
        slowest.done - start, slowest.open_at_send, fills_during,
        home_grants(home, -1, slowest.sent, slowest.done));
    check_completion_bound();
    u_env.finish_test();
  endtask

  // hand-offs of a line whose holders evict at once, under a full load of event writes
  localparam int LOAD_CYCLES = 6000;
  localparam int LOAD_WARMUP = 200;
  localparam int LOAD_LINES = 12;
  localparam int LOAD_STORES = 1000000;
  localparam int LOAD_LINE_INDEX = 860;
  localparam int HOT_CORES = 2;
  localparam longint EVICTED_HANDOFF_ALLOWANCE = 37;

  typedef struct {
    int count;
    longint longest;
    longint total;
    int over;
  } handoff_tally_t;

  function automatic void tally_handoff(ref handoff_tally_t tally, input longint gap);
    tally.count++;
    tally.total += gap;
    if (gap > tally.longest) tally.longest = gap;
    if (gap > FAST_HANDOFF + EVICTED_HANDOFF_ALLOWANCE) tally.over++;
  endfunction

  function automatic string tally_text(handoff_tally_t tally);
    return $sformatf(
        "%0d of mean %0.1f and at most %0d cycles, %0d longer than %0d", tally.count,
        tally.count > 0 ? real'(tally.total) / real'(tally.count) : 0.0, tally.longest, tally.over,
        FAST_HANDOFF + EVICTED_HANDOFF_ALLOWANCE);
  endfunction

  // Local hand-offs of the line in socket s, from CompAck to CompAck at its ports with no CompAck
  // of the line in another socket between them. A hand-off goes to an evicted target when the snoop
  // sent for it was answered with SnpResp, because its target had sent Evict, and to a holder when
  // it was answered with data or a forward. One without such a snoop went to the home.
  function automatic void evicted_handoffs(int s, line_t line, output handoff_tally_t evicted,
                                           output handoff_tally_t forwarded,
                                           output handoff_tally_t unsnooped,
                                           output longint worst_at);
    line_t request_line[int];
    line_t snoop_line[int];
    int snoop_op[int];
    longint last_ack = -1;
    int last_socket = -1;
    bit target_evicted = 1'b0;
    bit target_held = 1'b0;
    longint worst = 0;
    evicted = '{default: 0};
    forwarded = '{default: 0};
    unsnooped = '{default: 0};
    worst_at = -1;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      int key = (entry.socket * CLUSTERS + entry.cluster) * 1024 + entry.id;
      bit data_snoop = snoop_line.exists(key) && snoop_line[key] == line &&
          (snoop_op[key] == OP_SNP_FWD_UNIQUE || snoop_op[key] == OP_SNP_UNIQUE);
      case (entry.channel)
        CH_REQ: request_line[key] = entry.line;
        CH_SNP: begin
          snoop_line[key] = entry.line;
          snoop_op[key] = entry.op;
        end
        CH_RSPU:
        if (entry.socket == s && data_snoop && entry.op == OP_SNP_RESP) target_evicted = 1'b1;
        else if (entry.socket == s && data_snoop && entry.op != OP_COMP_ACK) target_held = 1'b1;
        else if (entry.op == OP_COMP_ACK && request_line.exists(key) && request_line[key] == line)
        begin
          longint gap = entry.cycle - last_ack;
          if (last_ack >= 0 && last_socket == s && entry.socket == s) begin
            if (target_evicted) tally_handoff(evicted, gap);
            else if (target_held) tally_handoff(forwarded, gap);
            else tally_handoff(unsnooped, gap);
            if (target_evicted && gap > worst) begin
              worst = gap;
              worst_at = entry.cycle;
            end
          end
          last_ack = entry.cycle;
          last_socket = entry.socket;
          target_evicted = 1'b0;
          target_held = 1'b0;
        end
        default: ;
      endcase
    end
  endfunction

  // Two cores of every cluster of socket 0 take a line with ReadUnique and send Evict at once,
  // while the other 24 store in pairs to 12 lines of the same slice, so that CompAcks and snoop
  // answers keep that slice at the most it takes. The pairs share a cluster, or with +cross sit in
  // two clusters. With +remote the other three sockets keep requests for the hot line at its home.
  task automatic handoff_event_load();
    line_t hot = home_line(1, LOAD_LINE_INDEX);
    int slice = int'(slice_of(hot));
    line_t lines[LOAD_LINES];
    handoff_tally_t evicted;
    handoff_tally_t forwarded;
    handoff_tally_t unsnooped;
    longint worst_at;
    int line_count;
    bit across = $test$plusargs("cross");
    string variant;
    longint start;
    longint stop;
    longint messages = 0;
    longint beats = 0;
    port_event_t slowest;
    longint worst;
    longint finished;

    if (!$value$plusargs("load_lines=%d", line_count)) line_count = LOAD_LINES;
    variant = $test$plusargs("remote") ? " with remote requests" : "";
    if (across) variant = {variant, ", loaded lines shared across clusters"};
    foreach (lines[index]) lines[index] = spread_line(1, slice, index);
    performance_environment();
    u_env.start_system();
    u_env.start_log();

    // steady load, then the hot line
    for (int c = 0; c < CLUSTERS; c++)
    for (int k = HOT_CORES; k < CORES; k++) begin
      int pair = (c * (CORES - HOT_CORES) + k - HOT_CORES) / 2;
      if (across) pair = (c / 2) * (CORES - HOT_CORES) + k - HOT_CORES;
      if (pair < line_count) model_call(0, c, CALL_LOOP, k, lines[pair], LOAD_STORES);
    end
    u_env.step(LOAD_WARMUP);
    start = u_env.cycle_now();
    if ($test$plusargs("remote"))
      for (int s = 1; s < SOCKETS; s++) model_call(s, 0, CALL_CHAIN, 0, hot, 1);
    for (int c = 0; c < CLUSTERS; c++)
    for (int k = 0; k < HOT_CORES; k++) model_call(0, c, CALL_RELEASE, k, hot, 0);
    u_env.step(LOAD_CYCLES);
    for (int s = 0; s < SOCKETS; s++)
    for (int c = 0; c < CLUSTERS; c++) model_call(s, c, CALL_STOP_LOOPS, 0, hot, 0);
    stop = u_env.cycle_now();
    u_env.wait_idle();

    // figures
    foreach (port_log[index])
    if (port_log[index].socket == 0 && port_log[index].cycle >= start &&
        port_log[index].cycle < stop) begin
      messages += longint'(port_log[index].channel == CH_RSPU);
      beats += longint'(port_log[index].channel == CH_DATU);
    end
    evicted_handoffs(0, hot, evicted, forwarded, unsnooped, worst_at);
    find_slowest(slowest, worst, finished);
    $display(
        "MEASURED handoff_event_load line %h slice %0d%s, %0d loaded lines: %0.2f RSP up messages and %0.2f DAT up beats per cycle at socket 0 over %0d cycles, %0d RdUnique of the line to its home",
        hot, slice, variant, line_count, real'(messages) / real'(stop - start),
        real'(beats) / real'(stop - start), stop - start, u_env.link_count(0, 1, LOP_RD_UNIQUE, hot));
    $display("MEASURED handoff_event_load hand-offs to an evicted target: %s, the longest ending at cycle %0d of the loop",
             tally_text(evicted), worst_at - start);
    $display("MEASURED handoff_event_load hand-offs to a holder: %s", tally_text(forwarded));
    $display("MEASURED handoff_event_load fills through the home between CompAcks of the socket: %s",
             tally_text(unsnooped));
    $display("MEASURED handoff_event_load slowest request %0d cycles (core %0d.%0d.%0d, line %h)",
             worst, slowest.socket, slowest.cluster, slowest.core, slowest.line);
    if (evicted.count == 0) fail("no hand-off of the hot line went to a target that had evicted");
    check_completion_bound();
    u_env.finish_test();
  endtask
