  // Evicts while a link retrains
  localparam int EVICT_RETRAIN_CYCLES = 3000;
  localparam int EVICT_RETRAIN_HELD = 4;
  localparam int EVICT_RETRAIN_CORES = 7;

  // Socket 0's link toward socket 1 retrains for EVICT_RETRAIN_CYCLES while socket 0 gives up lines of
  // all three other homes. Its Evicts for socket 1 wait in the slices' queues of that home or are
  // dropped, and every Evict for sockets 2 and 3 must reach its home while the retrain lasts. Core 7
  // of each port keeps a read of a socket 1 line open, which carries the corrupted flits.
  task automatic evict_retrain();
    localparam int PAIR = 0;
    line_t held[$];
    line_t other[$];
    longint start;
    longint requested = -1;
    longint check_at;
    int delivered = 0;
    int held_delivered;

    u_env.allowed_classes[ERR_LINK_REPLAY]  = 1'b1;
    u_env.allowed_classes[ERR_LINK_RETRAIN] = 1'b1;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.hang_limit = 40000;
    u_env.start_system();
    u_env.start_log();

    // every line in exactly one core of socket 0, so each Evict of a core is also the socket's
    for (int c = 0; c < CLUSTERS; c++)
    for (int k = 0; k < EVICT_RETRAIN_CORES; k++) begin
      int index = c * EVICT_RETRAIN_CORES + k;
      for (int n = 0; n < EVICT_RETRAIN_HELD; n++) begin
        held.push_back(home_line(1, 3000 + index * EVICT_RETRAIN_HELD + n));
        u_env.ld(0, c, k, held[$]);
      end
      other.push_back(home_line(2 + index % 2, 3000 + index));
      u_env.ld(0, c, k, other[$]);
    end
    u_env.wait_idle();

    u_env.u_phy.set_retrain(PAIR, EVICT_RETRAIN_CYCLES, PHY_OK, PHY_OK);
    start = u_env.cycle_now();
    u_env.u_phy.set_corrupt_all(PAIR, 0, 1'b1, 1'b1);
    for (int c = 0; c < CLUSTERS; c++) u_env.ld(0, c, 7, home_line(1, 1300 + c));
    while (requested < 0) begin
      u_env.step(1);
      if (u_env.phy_a_retrain_req[PAIR] === 1'b1) requested = u_env.cycle_now();
      else if (u_env.cycle_now() - start > 40000)
        fail("no retrain within 40000 cycles of a lane that corrupts every flit");
    end

    // the Evicts for socket 1 go first in each core, then the one for socket 2 or 3
    for (int c = 0; c < CLUSTERS; c++)
    for (int k = 0; k < EVICT_RETRAIN_CORES; k++) begin
      int index = c * EVICT_RETRAIN_CORES + k;
      for (int n = 0; n < EVICT_RETRAIN_HELD; n++)
      u_env.ev(0, c, k, held[index * EVICT_RETRAIN_HELD + n]);
      u_env.ev(0, c, k, other[index]);
    end
    check_at = requested + EVICT_RETRAIN_CYCLES - 500;
    while (u_env.cycle_now() < check_at) u_env.step(1);
    if (u_env.phy_a_retrain_req[PAIR] !== 1'b1) fail("the retrain ended before the Evicts were counted");

    foreach (other[i]) begin
      int home = 2 + i % 2;
      if (u_env.link_count(0, home, LOP_EVICT, other[i]) != 0) delivered++;
      else $display("Evict of line %h for socket %0d not delivered during the retrain", other[i], home);
    end
    $display("MEASURED evicts_delivered_during_retrain %0d of %0d", delivered, other.size());
    if (delivered != other.size())
      fail($sformatf(
           "%0d of %0d Evicts for sockets 2 and 3 reached their homes while the link to socket 1 retrained",
           delivered,
           other.size()
           ));

    u_env.wait_idle();
    held_delivered = 0;
    foreach (held[i]) if (u_env.link_count(0, 1, LOP_EVICT, held[i]) != 0) held_delivered++;
    $display("MEASURED evicts_for_retrained_home %0d delivered of %0d", held_delivered, held.size());
    if (held_delivered == held.size())
      fail("every Evict for socket 1 was delivered, so no slice's Evict queue for it filled");
    u_env.finish_test();
  endtask
