  // windows of core containment, and the link-down walk of the snoop filters
  localparam int CONTAIN_SLOW_READ = 6000;
  localparam int CONTAIN_HELD_READ = 300;
  localparam int CONTAIN_ANSWER_DELAY = 3000;
  localparam longint CONTAIN_WAIT_LIMIT = 12000;
  localparam int SF_WAYS = `KMR_SF_WAYS;

  task automatic contain_limits(int c, int k);
    u_env.to_core = `KMR_TIMEOUT_GAP;
    u_env.to_snoop = 2 * `KMR_TIMEOUT_GAP;
    u_env.to_req = 3 * `KMR_TIMEOUT_GAP;
    u_env.allowed_classes[ERR_TIMEOUT] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.contain_core_allowed[0] = 32'd1 << (CORES * c + k);
    u_env.hang_limit = 30000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
  endtask

  // Polls CONTAIN_CORE and returns the cycle of the first read that shows the core contained, which
  // is no earlier than the containment.
  task automatic wait_core_contained(int s, int c, int k, output longint seen);
    bit [31:0] data;
    longint start = u_env.cycle_now();
    forever begin
      u_env.apb_read(s, REG_CONTAIN_CORE, data);
      if (data[CORES*c+k]) begin
        seen = u_env.cycle_now();
        u_env.note($sformatf("core %0d.%0d.%0d seen contained", s, c, k));
        return;
      end
      if (u_env.cycle_now() - start > CONTAIN_WAIT_LIMIT)
        fail(
            $sformatf(
            "core %0d.%0d.%0d not contained %0d cycles after its stall", s, c, k, CONTAIN_WAIT_LIMIT
            ));
    end
  endtask

  function automatic void expect_fill(int s, int c, int k, line_t line, int errors_expected,
                                      int poisoned_expected, string what);
    int beats;
    int errors;
    int poisoned;
    u_env.fills_of(s, c, k, line, beats, errors, poisoned);
    if (beats != 2 || errors != errors_expected || poisoned != poisoned_expected)
      fail($sformatf(
           "%s: core %0d.%0d.%0d got %0d beats for line %h, %0d with ERR and %0d poisoned, expected 2 beats, %0d with ERR and %0d poisoned",
           what,
           s,
           c,
           k,
           beats,
           line,
           errors,
           poisoned,
           errors_expected,
           poisoned_expected
           ));
  endfunction

  // the contained core's own socket logs the lines that containment poisoned, and no other core
  task automatic expect_lost_lines(int c, int k, line_t lines[$], string what);
    line_t logged;
    bit [31:0] info;
    bit known = 1'b0;
    string names = "";
    u_env.expect_register(0, REG_CONTAIN_CORE, 32'd1 << (CORES * c + k), '1, "CONTAIN_CORE");
    expect_log_count(0, ERR_CONTAIN, 1, what);
    expect_log_count(0, ERR_POISON, lines.size(), what);
    log_first(0, ERR_POISON, logged, info);
    foreach (lines[index]) begin
      known |= logged == lines[index];
      names = {names, $sformatf(" %h", lines[index])};
    end
    if (!known || info[INFO_DETAIL_LO+:2] != 3)
      fail($sformatf(
           "%s: socket 0 POISON records line %h with info %h, expected data lost (DETAIL 3) of line%s",
           what,
           logged,
           info,
           names
           ));
    for (int s = 1; s < SOCKETS; s++)
      u_env.expect_register(s, REG_CONTAIN_CORE, 0, '1, "CONTAIN_CORE");
  endtask

  function automatic void expect_no_snoop_after(int s, int c, int k, longint since, string what);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.core == k && entry.channel == CH_SNP &&
          entry.cycle >= since)
        fail($sformatf(
             "%s: core %0d.%0d.%0d was sent snoop %0d of line %h at cycle %0d, contained by %0d",
             what,
             s,
             c,
             k,
             entry.op,
             entry.line,
             entry.cycle,
             since
             ));
    end
  endfunction

  // Cluster 0.1 takes one snoop at a time, and its live core answers after 3,000 cycles. A snoop
  // for the stalled core waits at the port behind the live core's snoop when the stalled core is
  // contained. It is withdrawn and answered for the core with two poisoned beats.
  task automatic contained_queued_snoop();
    localparam int CLUSTER = 1;
    localparam int STALLED = 3;
    localparam int LIVE = 5;
    line_t first = home_line(1, 2600);
    line_t busy = home_line(1, 2601);
    line_t queued = home_line(1, 2602);
    line_t lost[$];
    longint contained;
    longint busy_snoop = -1;

    contain_limits(CLUSTER, STALLED);
    u_env.cluster_knob(0, CLUSTER, KNOB_SNP_CREDITS, 1);
    u_env.start_system();
    u_env.start_log();
    u_env.st(0, CLUSTER, STALLED, first);
    u_env.st(0, CLUSTER, STALLED, queued);
    u_env.st(0, CLUSTER, LIVE, busy);
    u_env.wait_idle();
    u_env.cluster_knob(0, CLUSTER, KNOB_SNOOP_DELAY_MIN, CONTAIN_ANSWER_DELAY);
    u_env.cluster_knob(0, CLUSTER, KNOB_SNOOP_DELAY_MAX, CONTAIN_ANSWER_DELAY);
    u_env.stall(0, CLUSTER, STALLED, 1'b1, 1'b0, 1'b0);
    u_env.step(8);

    u_env.ld(2, 0, 0, first);
    u_env.step(2000);
    u_env.ld(3, 0, 0, busy);
    u_env.step(200);
    u_env.ld(2, 1, 0, queued);
    wait_core_contained(0, CLUSTER, STALLED, contained);
    u_env.wait_idle(60000);

    // the port's only SNP credit was out with the live core's snoop at the containment
    foreach (port_log[index])
      if (port_log[index].socket == 0 && port_log[index].cluster == CLUSTER &&
          port_log[index].channel == CH_SNP && port_log[index].core == LIVE &&
          port_log[index].line == busy && busy_snoop < 0)
        busy_snoop = port_log[index].cycle;
    $display("snoop of the live core at cycle %0d, stalled core seen contained at %0d", busy_snoop,
             contained);
    if (busy_snoop < 0 || contained >= busy_snoop + CONTAIN_ANSWER_DELAY)
      fail($sformatf(
           "the stalled core was seen contained at cycle %0d, after the SNP credit came back from the live core's snoop at %0d",
           contained,
           busy_snoop
           ));
    if (u_env.port_count(
            0, CLUSTER, CH_SNP, OP_SNP_SHARED, queued, STALLED
        ) + u_env.port_count(
            0, CLUSTER, CH_SNP, OP_SNP_UNIQUE, queued, STALLED
        ) + u_env.port_count(
            0, CLUSTER, CH_SNP, OP_SNP_INV, queued, STALLED
        ) != 0)
      fail($sformatf(
           "the snoop of line %h that waited at the port reached the contained core", queued));
    expect_no_snoop_after(0, CLUSTER, STALLED, contained, "queued snoop");

    expect_fill(2, 0, 0, first, 0, 2, "read of the line whose snoop timed out");
    expect_fill(2, 1, 0, queued, 0, 2, "read of the line whose snoop waited at the port");
    expect_fill(3, 0, 0, busy, 0, 0, "read of the live core's line");
    lost.push_back(first);
    lost.push_back(queued);
    expect_lost_lines(CLUSTER, STALLED, lost, "after a snoop queued at the port");
    u_env.finish_test();
  endtask

  // A read of core 0.1.4 is decided and escalated, then the core is contained by its missing
  // CompAck of another read before the slow home sends the data. The read completes with an error
  // fill, the home still receives a CompAck, and the core counts as the holder of the line in O,
  // so a later read of another socket receives it poisoned.
  task automatic contained_decided_read();
    localparam int CLUSTER = 1;
    localparam int STALLED = 4;
    line_t held = home_line(2, 2610);
    line_t decided = home_line(1, 2611);
    line_t lost[$];
    longint contained;
    longint filled;

    contain_limits(CLUSTER, STALLED);
    u_env.socket_memory_knob(2, MEM_READ_LATENCY, CONTAIN_HELD_READ);
    u_env.socket_memory_knob(1, MEM_READ_LATENCY, CONTAIN_SLOW_READ);
    u_env.start_system();
    u_env.start_log();
    u_env.ld(0, CLUSTER, STALLED, held);
    u_env.ld(0, CLUSTER, STALLED, decided);
    u_env.step(40);
    u_env.stall(0, CLUSTER, STALLED, 1'b0, 1'b1, 1'b0);
    wait_core_contained(0, CLUSTER, STALLED, contained);
    u_env.wait_idle(60000);

    filled = u_env.first_fill_cycle(0, CLUSTER, STALLED, decided);
    $display(
        "read of line %h sent at cycle %0d, core seen contained at %0d, first fill beat at %0d",
        decided, request_sent(0, CLUSTER, STALLED, decided), contained, filled);
    if (request_sent(0, CLUSTER, STALLED, decided) < 0 || filled <= contained)
      fail($sformatf(
           "the read of line %h was not decided before the containment (fill at %0d, seen contained at %0d)",
           decided,
           filled,
           contained
           ));
    expect_fill(0, CLUSTER, STALLED, decided, 2, 2,
                "read decided before its requester was contained");
    if (u_env.link_count(0, 1, LOP_COMP_ACK, decided) != 1)
      fail($sformatf(
           "socket 0 sent %0d CompAck for line %h to its home, expected 1",
           u_env.link_count(
               0, 1, LOP_COMP_ACK, decided
           ),
           decided
           ));

    // the grant stands for the contained core
    u_env.socket_memory_knob(1, MEM_READ_LATENCY, 20);
    u_env.ld(3, 0, 0, decided);
    u_env.wait_idle();
    if (u_env.link_count(
            1, 0, LOP_SNP_SHARED, decided
        ) + u_env.link_count(
            1, 0, LOP_SNP_UNIQUE, decided
        ) + u_env.link_count(
            1, 0, LOP_SNP_INV, decided
        ) == 0)
      fail($sformatf(
           "home 1 sent socket 0 no snoop for line %h, which it granted to socket 0", decided));
    expect_fill(3, 0, 0, decided, 0, 2, "read of the line granted to the contained core");
    lost.push_back(decided);
    expect_lost_lines(CLUSTER, STALLED, lost, "after a read decided before the containment");
    u_env.finish_test();
  endtask

  // Core 0.1.4 reads a line behind a slow read of cluster 2 and is contained while it waits. Its
  // read completes at once with an error fill and does not wait for the other read.
  task automatic contained_request_waits();
    localparam int CLUSTER = 1;
    localparam int STALLED = 4;
    line_t  held = home_line(2, 2620);
    line_t  slow = home_line(1, 2621);
    longint contained;
    longint waited;
    longint served;

    contain_limits(CLUSTER, STALLED);
    u_env.socket_memory_knob(2, MEM_READ_LATENCY, CONTAIN_HELD_READ);
    u_env.socket_memory_knob(1, MEM_READ_LATENCY, CONTAIN_SLOW_READ);
    u_env.start_system();
    u_env.start_log();
    u_env.ld(0, 2, 0, slow);
    u_env.step(20);
    u_env.ld(0, CLUSTER, STALLED, held);
    u_env.ld(0, CLUSTER, STALLED, slow);
    u_env.step(40);
    u_env.stall(0, CLUSTER, STALLED, 1'b0, 1'b1, 1'b0);
    wait_core_contained(0, CLUSTER, STALLED, contained);
    u_env.wait_idle(60000);

    waited = u_env.first_fill_cycle(0, CLUSTER, STALLED, slow);
    served = u_env.first_fill_cycle(0, 2, 0, slow);
    $display(
        "line %h: read of 0.2.0 filled at %0d, read of 0.1.4 sent at %0d and filled at %0d, core seen contained at %0d",
        slow, served, request_sent(0, CLUSTER, STALLED, slow), waited, contained);
    if (request_sent(0, CLUSTER, STALLED, slow) < 0 || served <= contained)
      fail($sformatf(
           "the read of 0.2.0 ended at cycle %0d, before the core was seen contained at %0d",
           served,
           contained
           ));
    expect_fill(0, CLUSTER, STALLED, slow, 2, 2, "read of the contained core behind another read");
    if (waited < 0 || waited >= served)
      fail($sformatf(
           "the contained core's read of line %h was filled at cycle %0d, after the read it waited behind at %0d",
           slow,
           waited,
           served
           ));
    expect_fill(0, 2, 0, slow, 0, 0, "read ahead of the contained core's read");
    expect_log_count(0, ERR_CONTAIN, 1, "for one stalled core");
    u_env.expect_register(0, REG_CONTAIN_CORE, 32'd1 << (CORES * CLUSTER + STALLED), '1,
                          "CONTAIN_CORE");
    u_env.finish_test();
  endtask

  // Core 0.1.2 sends the WbData header of a dirty line of home 1 and holds its beats. It is
  // contained by the wait for them, and the made-up poisoned beats go home. The held beats are sent
  // after the containment, and the bridge must take them.
  task automatic contained_late_beats();
    localparam int CLUSTER = 1;
    localparam int STALLED = 2;
    line_t written = home_line(1, 2630);
    line_t lost[$];
    longint contained;
    longint header = -1;
    int early_beats = 0;
    int late_beats = 0;
    bit [1:0] memory;

    contain_limits(CLUSTER, STALLED);

    // a beat that the core sends after its operation has ended is outside the specification
    u_env.allowed_classes[ERR_PROTOCOL] = 1'b1;
    u_env.start_system();
    u_env.start_log();
    u_env.st(0, CLUSTER, STALLED, written);
    u_env.wait_idle();
    model_call(0, CLUSTER, CALL_HOLD_DATA, STALLED, '0, 1);
    u_env.step(4);
    u_env.ev(0, CLUSTER, STALLED, written);
    wait_core_contained(0, CLUSTER, STALLED, contained);
    u_env.wait_idle(60000);

    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket != 0 || entry.cluster != CLUSTER) continue;
      if (entry.channel == CH_RSPU && entry.op == OP_WB_DATA && entry.core == STALLED)
        header = entry.cycle;
      if (entry.channel == CH_DATU && entry.op == 1) early_beats++;
    end
    $display("WbData header at cycle %0d, core seen contained at %0d, %0d beats sent", header,
             contained, early_beats);
    if (header < 0 || header >= contained || early_beats != 0)
      fail($sformatf(
           "the WbData header was not sent before the containment or beats went with it (header at %0d, contained by %0d, %0d beats)",
           header,
           contained,
           early_beats
           ));
    memory = u_env.g_socket[1].u_socket.memory_poison(written);
    if (memory != 2'b11)
      fail($sformatf(
           "home memory of line %h holds poison %b after the contained core's WriteBack, expected both beats poisoned",
           written,
           memory
           ));
    lost.push_back(written);
    expect_lost_lines(CLUSTER, STALLED, lost, "after a WbData without beats");
    u_env.ld(2, 0, 0, written);
    u_env.wait_idle();
    expect_fill(2, 0, 0, written, 0, 2, "read of the line written back without its beats");

    // the late beats
    model_call(0, CLUSTER, CALL_HOLD_DATA, STALLED, '0, 0);
    u_env.step(200);
    u_env.wait_idle();
    foreach (port_log[index])
      if (port_log[index].socket == 0 && port_log[index].cluster == CLUSTER &&
          port_log[index].channel == CH_DATU && port_log[index].op == 1)
        late_beats++;
    if (late_beats != 2)
      fail($sformatf("the contained core sent %0d late beats, expected 2", late_beats));
    u_env.finish_test();
  endtask

  // Socket 0 caches many lines of home 1, with one set index of slice 1 full in all four clusters,
  // one set of cluster 0 full of dirty lines, and one line of cluster 2 covered only by a broadcast
  // way. The link to home 1 is then disabled. The walk must invalidate every line that a way holds
  // within 4,096 + 2M + 32K cycles of the containment and leave the broadcast way as it was.
  task automatic lost_home_walk();
    localparam int LOST = 1;
    localparam int FULL_SLICE = 1;
    localparam int FULL_SET = 3;
    localparam int DIRTY_SLICE = 2;
    localparam int DIRTY_SET = 7;
    localparam int COUNTED_CLUSTER = 2;
    localparam int COUNTED_SLICE = 3;
    localparam int COUNTED_SET = 9;
    localparam int SPREAD = 24;
    int link = u_env.link_toward(0, LOST);
    int pair = u_env.pair_of(0, link);
    int partner_link = u_env.link_toward(LOST, 0);
    line_t lines[$];
    line_t counted = sf_alias_line(LOST, COUNTED_SLICE, COUNTED_SET, 0);
    line_t finder = sf_alias_line(LOST, COUNTED_SLICE, COUNTED_SET, 1);
    int ways[`KMR_SLICES];
    int copies[CLUSTERS];
    int set_ways[`KMR_SLICES][`KMR_SF_SLICE_SETS];
    int dirty = 0;
    int most_ways = 0;
    int most_copies = 0;
    int most_in_set = 0;
    int count_before;
    longint bound;
    longint disabled;
    longint last_snoop = -1;
    int walk_snoops = 0;
    int placed = 0;

    u_env.hold_units = 8;
    u_env.scrub = 0;
    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.allowed_classes[ERR_LINK_RETRAIN] = 1'b1;
    u_env.allowed_classes[ERR_LINK_DOWN] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.allowed_classes[ERR_SF_UE] = 1'b1;
    u_env.contain_link_allowed[0] |= 3'(1 << link);
    u_env.contain_link_allowed[LOST] |= 3'(1 << partner_link);
    u_env.hang_limit = 80000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();
    u_env.start_log();

    // a line of cluster 2 known only to the broadcast way's count
    u_env.ld(0, COUNTED_CLUSTER, 0, counted);
    u_env.wait_idle();
    arm_double_error(0, 1'b0, counted, COUNTED_CLUSTER);
    u_env.ld(0, COUNTED_CLUSTER, 1, counted);
    u_env.wait_idle();
    expect_injected(0, "the forward of the counted line");
    u_env.ld(0, 0, 7, finder);
    u_env.wait_idle();
    count_before = sf_broadcast_count(0, COUNTED_CLUSTER, counted);
    if (count_before < 1)
      fail($sformatf("cluster 0.%0d has no broadcast way for line %h", COUNTED_CLUSTER, counted));
    lines.push_back(finder);

    // one set index full in every cluster, and one set of cluster 0 full of dirty lines
    for (int i = 0; i < SF_WAYS; i++) begin
      line_t shared = sf_alias_line(LOST, FULL_SLICE, FULL_SET, i);
      line_t owned = sf_alias_line(LOST, DIRTY_SLICE, DIRTY_SET, i);
      for (int c = 0; c < CLUSTERS; c++) u_env.ld(0, c, i, shared);
      u_env.st(0, 0, 4 + i, owned);
      lines.push_back(shared);
      lines.push_back(owned);
    end
    u_env.wait_idle();

    // lines spread over the other sets, held by one to three cores of a cluster
    for (int i = 0; placed < SPREAD; i++) begin
      line_t line = spread_line(LOST, i % `KMR_SLICES, 2700 + i);
      int c = placed % CLUSTERS;
      if ((slice_of(
              line
          ) == FULL_SLICE && sf_set_of(
              line
          ) == FULL_SET) || (slice_of(
              line
          ) == DIRTY_SLICE && sf_set_of(
              line
          ) == DIRTY_SET) || (slice_of(
              line
          ) == COUNTED_SLICE && sf_set_of(
              line
          ) == COUNTED_SET))
        continue;
      if (placed % 5 == 0) u_env.st(0, c, 6, line);
      else for (int k = 0; k <= placed % 3; k++) u_env.ld(0, c, 5 + k, line);
      lines.push_back(line);
      placed++;
    end
    u_env.wait_idle();

    // M, W and K of the walk's bound, from the copies that the reference model holds
    foreach (ways[q]) ways[q] = 0;
    foreach (copies[c]) copies[c] = 0;
    foreach (set_ways[q, set]) set_ways[q][set] = 0;
    foreach (lines[index]) begin
      int q = int'(slice_of(lines[index]));
      int set = int'(sf_set_of(lines[index]));
      for (int c = 0; c < CLUSTERS; c++) begin
        int holders = 0;
        for (int k = 0; k < CORES; k++) begin
          int state = u_env.state_of(0, c, k, lines[index]);
          holders += int'(state != CORE_I);
          dirty += int'(state == CORE_M);
        end
        copies[c] += holders;
        if (holders == 0) continue;
        ways[q]++;
        set_ways[q][set]++;
      end
    end
    for (int c = 0; c < CLUSTERS; c++)
      for (int k = 0; k < CORES; k++) copies[c] += int'(u_env.state_of(0, c, k, counted) != CORE_I);
    foreach (ways[q]) if (ways[q] > most_ways) most_ways = ways[q];
    foreach (copies[c]) if (copies[c] > most_copies) most_copies = copies[c];
    foreach (set_ways[q, set]) if (set_ways[q][set] > most_in_set) most_in_set = set_ways[q][set];
    if (most_in_set != CLUSTERS * SF_WAYS)
      fail($sformatf(
           "the fullest set index holds %0d ways of the lost home, expected %0d",
           most_in_set,
           CLUSTERS * SF_WAYS
           ));
    bound = 4096 + 2 * longint'(most_ways > most_copies ? most_ways : most_copies) +
        32 * longint'(most_in_set);
    $display("walk of %0d lines: W %0d, P %0d, K %0d, %0d dirty, bound %0d cycles", lines.size(),
             most_ways, most_copies, most_in_set, dirty, bound);
    u_env.check_inclusion("before the link is disabled");

    // the home is lost
    u_env.check_ref(kmr_ref_lose_link(0, LOST), "loss of the link between sockets 0 and 1");
    link_lost[pair] = 1'b1;
    u_env.link_enable[0] &= ~(1 << link);
    disabled = u_env.cycle_now();
    u_env.apb_write(0, REG_LINK_ENABLE, 32'(u_env.link_enable[0]));
    u_env.step(int'(bound) + 200);
    u_env.wait_idle();

    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket != 0 || entry.channel != CH_SNP || entry.cycle < disabled || home_of(
              entry.line
          ) != LOST)
        continue;
      walk_snoops++;
      if (entry.cycle > last_snoop) last_snoop = entry.cycle;
    end
    $display(
        "MEASURED lost_home_walk_last_snoop %0d cycles after the link was disabled, %0d snoops, bound %0d",
        last_snoop - disabled, walk_snoops, bound);
    if (last_snoop - disabled > bound)
      fail($sformatf(
           "the walk sent its last snoop %0d cycles after the containment, the bound is %0d",
           last_snoop - disabled,
           bound
           ));
    foreach (lines[index]) u_env.expect_socket_clear(0, lines[index], "walk of socket 0");
    if (sf_broadcast_count(0, COUNTED_CLUSTER, counted) != count_before)
      fail($sformatf(
           "the walk changed the broadcast way of line %h from count %0d to %0d",
           counted,
           count_before,
           sf_broadcast_count(
               0, COUNTED_CLUSTER, counted
           )
           ));
    expect_log_count(0, ERR_POISON, dirty, "for the dirty lines the walk dropped");

    // the home no longer lists socket 0, so the kept copies go before the inclusion check
    for (int k = 0; k < CORES; k++)
      if (u_env.state_of(0, COUNTED_CLUSTER, k, counted) != CORE_I)
        u_env.ev(0, COUNTED_CLUSTER, k, counted);
    u_env.wait_idle();
    u_env.expect_socket_clear(0, counted, "Evict of the line that the broadcast way covered");

    u_env.wait_register(LOST, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + partner_link),
                        32'h1 << (STATUS_CLEANUP_DONE + partner_link), 120000,
                        "home cleanup at socket 1");
    u_env.wait_register(0, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + link),
                        32'h1 << (STATUS_CLEANUP_DONE + link), 120000, "home cleanup at socket 0");
    u_env.wait_idle();
    u_env.finish_test();
  endtask
