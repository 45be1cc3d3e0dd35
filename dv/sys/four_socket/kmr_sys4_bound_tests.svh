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
