  // upgrades from S that fail, and the snoop filter coverage of the copy that the core keeps
  localparam int UPGRADE_LINES = 32;
  localparam int UPGRADE_SLOW_READ = 3000;
  localparam int UPGRADE_STALLED_READ = 20000;

  typedef enum int {
    LOSS_AFTER_REQUEST,
    LOSS_WHILE_ESCALATED,
    LOSS_BY_TIMEOUT
  } upgrade_loss_e;

  function automatic int lost_home_argument(int fallback);
    int value;
    if (!$value$plusargs("lost=%d", value)) value = fallback;
    if (value < 1 || value >= SOCKETS) fail($sformatf("+lost=%0d names no other socket", value));
    return value;
  endfunction

  // Lines of one home spread so that no snoop filter set or directory set gets more than two, which
  // keeps every holder in its way with no eviction.
  function automatic void upgrade_lines(int home, int first_index, int count,
                                        output line_t lines[$]);
    int sf_sets [int];
    int dir_sets[int];
    lines.delete();
    for (int index = first_index; lines.size() < count; index++) begin
      line_t line = spread_line(home, index % `KMR_SLICES, index);
      int sf_key = int'(slice_of(line)) * `KMR_SF_SLICE_SETS + int'(sf_set_of(line));
      int dir_key = int'(slice_of(line)) * (1 << `KMR_DIR_SET_W) + int'(dir_set_of(line));
      if (sf_sets.exists(sf_key) && sf_sets[sf_key] >= 2) continue;
      if (dir_sets.exists(dir_key) && dir_sets[dir_key] >= 2) continue;
      sf_sets[sf_key]   = sf_sets.exists(sf_key) ? sf_sets[sf_key] + 1 : 1;
      dir_sets[dir_key] = dir_sets.exists(dir_key) ? dir_sets[dir_key] + 1 : 1;
      lines.push_back(line);
    end
  endfunction

  // 4,096 + 2M + 32K for the copies that socket 0 holds now, after Kenmare-SCB Interface, section
  // Link down
  function automatic longint walk_bound_now(line_t lines[$]);
    int ways[`KMR_SLICES];
    int copies[CLUSTERS];
    int set_ways[`KMR_SLICES][`KMR_SF_SLICE_SETS];
    int most_ways = 0;
    int most_copies = 0;
    int most_in_set = 0;
    foreach (ways[q]) ways[q] = 0;
    foreach (copies[c]) copies[c] = 0;
    foreach (set_ways[q, set]) set_ways[q][set] = 0;
    foreach (lines[index]) begin
      int q = int'(slice_of(lines[index]));
      int set = int'(sf_set_of(lines[index]));
      for (int c = 0; c < CLUSTERS; c++) begin
        int holders = 0;
        for (int k = 0; k < CORES; k++)
        holders += int'(u_env.state_of(0, c, k, lines[index]) != CORE_I);
        copies[c] += holders;
        if (holders == 0) continue;
        ways[q]++;
        set_ways[q][set]++;
      end
    end
    foreach (ways[q]) if (ways[q] > most_ways) most_ways = ways[q];
    foreach (copies[c]) if (copies[c] > most_copies) most_copies = copies[c];
    foreach (set_ways[q, set]) if (set_ways[q][set] > most_in_set) most_in_set = set_ways[q][set];
    $display("walk bound of %0d lines: W %0d, P %0d, K %0d", lines.size(), most_ways, most_copies,
             most_in_set);
    return 4096 + 2 * longint'(most_ways > most_copies ? most_ways : most_copies) +
        32 * longint'(most_in_set);
  endfunction

  // The same bound for every copy that socket 0 could hold of a pool of lines, whatever the traffic
  // has left in its snoop filters.
  function automatic longint walk_bound_pool(line_t lines[$]);
    int in_slice[`KMR_SLICES];
    int in_set[`KMR_SLICES][`KMR_SF_SLICE_SETS];
    int most_ways = 0;
    int most_in_set = 0;
    int most;
    foreach (in_slice[q]) in_slice[q] = 0;
    foreach (in_set[q, set]) in_set[q][set] = 0;
    foreach (lines[index]) begin
      in_slice[slice_of(lines[index])]++;
      in_set[slice_of(lines[index])][sf_set_of(lines[index])]++;
    end
    foreach (in_slice[q])
    if (CLUSTERS * in_slice[q] > most_ways) most_ways = CLUSTERS * in_slice[q];
    foreach (in_set[q, set]) begin
      int ways = in_set[q][set] < SF_WAYS ? in_set[q][set] : SF_WAYS;
      if (CLUSTERS * ways > most_in_set) most_in_set = CLUSTERS * ways;
    end
    most = CORES * lines.size() > most_ways ? CORES * lines.size() : most_ways;
    return 4096 + 2 * longint'(most) + 32 * longint'(most_in_set);
  endfunction

  // Every core of a socket must hold none of the lines, each offender reported before the failure.
  function automatic void expect_none_held(int s, line_t lines[$], string what);
    int held = 0;
    foreach (lines[index])
    for (int c = 0; c < CLUSTERS; c++)
    for (int k = 0; k < CORES; k++) begin
      int state = u_env.state_of(s, c, k, lines[index]);
      if (state == CORE_I) continue;
      held++;
      $display("%s: core %0d.%0d.%0d holds line %h in %s, last snoop of it at cycle %0d", what, s,
               c, k, lines[index], state_name(state), last_snoop_of(s, c, k, lines[index]));
    end
    if (held != 0)
      fail($sformatf(
           "%s: %0d copies of %0d lines of the lost home are still held in socket %0d",
           what,
           held,
           lines.size(),
           s
           ));
  endfunction

  function automatic longint last_snoop_of(int s, int c, int k, line_t line);
    longint last = -1;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.core == k && entry.channel == CH_SNP &&
          entry.line == line)
        last = entry.cycle;
    end
    return last;
  endfunction

  function automatic longint first_snoop_of(int s, int c, int k, line_t line, longint since);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.core == k && entry.channel == CH_SNP &&
          entry.line == line && entry.cycle >= since)
        return entry.cycle;
    end
    return -1;
  endfunction

  // Containment of link k of socket s as seen by polling CONTAIN_LINK, no earlier than it happened.
  task automatic wait_link_contained(int s, int link, longint limit, output longint seen);
    bit [31:0] data;
    longint start = u_env.cycle_now();
    forever begin
      u_env.apb_read(s, REG_CONTAIN_LINK, data);
      if (data[CONTAIN_CONTAINED+link]) begin
        seen = u_env.cycle_now();
        return;
      end
      if (u_env.cycle_now() - start > limit)
        fail($sformatf(
             "socket %0d link %0d not contained %0d cycles after the upgrades", s, link, limit));
      u_env.step(8);
    end
  endtask

  // Lines whose RdUnique socket 0 has sent to the home since a cycle
  function automatic int escalated_lines(line_t lines[$], int home, longint since);
    int count = 0;
    foreach (lines[index])
    count += int'(link_messages_since(0, home, LOP_RD_UNIQUE, lines[index], since) != 0);
    return count;
  endfunction

  // Waits until the RdUniques have stopped leaving for a while. Upgrades not yet escalated are left
  // waiting, because they too are bound for the home.
  task automatic wait_escalations(line_t lines[$], int home, longint since);
    int sent = 0;
    longint changed = u_env.cycle_now();
    while (u_env.cycle_now() - changed < 200) begin
      int now_sent;
      u_env.step(8);
      now_sent = escalated_lines(lines, home, since);
      if (now_sent != sent) changed = u_env.cycle_now();
      sent = now_sent;
      if (u_env.cycle_now() - since > UPGRADE_SLOW_READ / 2) break;
    end
    $display("%0d: %0d of %0d upgrades escalated as RdUnique", u_env.cycle_now(), sent,
             lines.size());
    if (sent == 0)
      fail($sformatf(
           "socket 0 sent no RdUnique for %0d upgrades within %0d cycles",
           lines.size(),
           u_env.cycle_now() - since
           ));
  endtask

  // Socket 0 holds 32 lines of a home in S, each in one core of cluster 0 and one of cluster 1.
  // Every cluster-0 holder stores to its line while the home is lost, so each ReadUnique ends with
  // an error fill and the core keeps its S copy. Every copy must still be found by the link-down
  // walk within 4,096 + 2M + 32K cycles of the containment. The home is lost by LINK_ENABLE just
  // before the stores, by LINK_ENABLE while the RdUniques wait at a slow home, or by the TO_REQ
  // timeout of those RdUniques.
  task automatic upgrade_walk(upgrade_loss_e loss);
    int lost = lost_home_argument(1);
    int link = u_env.link_toward(0, lost);
    int pair = u_env.pair_of(0, link);
    int partner_link = u_env.link_toward(lost, 0);
    int third = lost == 2 ? 3 : 2;
    line_t lines[$];
    longint bound;
    longint contained;
    longint stores_sent;
    longint first_error = -1;
    longint last_walk = -1;
    int late = 0;
    int wrong_fills = 0;

    u_env.hold_units = 8;
    u_env.scrub = 0;
    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.allowed_classes[ERR_LINK_RETRAIN] = 1'b1;
    u_env.allowed_classes[ERR_LINK_DOWN] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.contain_link_allowed[0] |= 3'(1 << link);
    u_env.contain_link_allowed[lost] |= 3'(1 << partner_link);
    if (loss == LOSS_BY_TIMEOUT) begin
      u_env.to_core = `KMR_TIMEOUT_GAP;
      u_env.to_snoop = 2 * `KMR_TIMEOUT_GAP;
      u_env.to_req = 3 * `KMR_TIMEOUT_GAP;
      u_env.allowed_classes[ERR_TIMEOUT] = 1'b1;
    end
    u_env.hang_limit = 80000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();

    // S in one core of each of clusters 0 and 1, with the socket in O or, once a third socket
    // shares the lines, in S so that an upgrade escalates
    upgrade_lines(lost, 3300, UPGRADE_LINES, lines);
    foreach (lines[i]) u_env.ld(0, 0, i % CORES, lines[i]);
    u_env.wait_idle();
    if (loss != LOSS_AFTER_REQUEST) begin
      foreach (lines[i]) u_env.ld(third, 2, i % CORES, lines[i]);
      u_env.wait_idle();
    end
    foreach (lines[i]) u_env.ld(0, 1, (i + 3) % CORES, lines[i]);
    u_env.wait_idle();
    foreach (lines[i]) begin
      u_env.expect_state(0, 0, i % CORES, lines[i], CORE_S, "setup");
      u_env.expect_state(0, 1, (i + 3) % CORES, lines[i], CORE_S, "setup");
    end
    bound = walk_bound_now(lines);
    u_env.check_inclusion("before the home is lost");
    u_env.start_log();

    u_env.check_ref(kmr_ref_lose_link(0, lost), $sformatf("loss of the link to socket %0d", lost));
    link_lost[pair] = 1'b1;
    case (loss)
      LOSS_AFTER_REQUEST: begin
        u_env.link_enable[0] &= ~(1 << link);
        u_env.apb_write(0, REG_LINK_ENABLE, 32'(u_env.link_enable[0]));
        contained   = u_env.cycle_now();
        stores_sent = contained;
        foreach (lines[i]) u_env.st(0, 0, i % CORES, lines[i]);
      end
      LOSS_WHILE_ESCALATED: begin
        u_env.socket_memory_knob(lost, MEM_READ_LATENCY, UPGRADE_SLOW_READ);
        stores_sent = u_env.cycle_now();
        foreach (lines[i]) u_env.st(0, 0, i % CORES, lines[i]);
        wait_escalations(lines, lost, stores_sent);
        u_env.link_enable[0] &= ~(1 << link);
        u_env.apb_write(0, REG_LINK_ENABLE, 32'(u_env.link_enable[0]));
        contained = u_env.cycle_now();
      end
      default: begin
        u_env.socket_memory_knob(lost, MEM_READ_LATENCY, UPGRADE_STALLED_READ);
        stores_sent = u_env.cycle_now();
        foreach (lines[i]) u_env.st(0, 0, i % CORES, lines[i]);
        wait_link_contained(0, link, UPGRADE_STALLED_READ, contained);
      end
    endcase
    $display("%0d: stores sent from cycle %0d, link %0d toward socket %0d contained by cycle %0d",
             u_env.cycle_now(), stores_sent, link, lost, contained);

    // the walk must be done by the bound; the traffic is then left to drain
    if (u_env.cycle_now() < contained + bound + 200)
      u_env.step(int'(contained + bound + 200 - u_env.cycle_now()));
    u_env.wait_idle();

    // every upgrade failed
    foreach (lines[i]) begin
      int beats;
      int errors;
      int poisoned;
      longint filled = u_env.first_fill_cycle(0, 0, i % CORES, lines[i]);
      u_env.fills_of(0, 0, i % CORES, lines[i], beats, errors, poisoned);
      if (filled >= 0 && (first_error < 0 || filled < first_error)) first_error = filled;
      if (beats == 2 && errors == 2 && poisoned == 2) continue;
      wrong_fills++;
      $display("core 0.0.%0d upgrade of line %h got %0d beats, %0d with ERR, %0d poisoned",
               i % CORES, lines[i], beats, errors, poisoned);
    end
    if (wrong_fills != 0)
      fail($sformatf(
           "%0d of %0d upgrades of lines of the lost home got no error fill",
           wrong_fills,
           lines.size()
           ));
    if (loss == LOSS_BY_TIMEOUT && first_error >= 0 && first_error < contained)
      contained = first_error;

    // every holder of the lost home's lines was snooped within the bound
    foreach (lines[i]) begin
      int holders[2];
      holders[0] = i % CORES;
      holders[1] = (i + 3) % CORES;
      for (int c = 0; c < 2; c++) begin
        longint snooped;
        snooped = first_snoop_of(0, c, holders[c], lines[i], stores_sent);
        if (snooped > last_walk) last_walk = snooped;
        if (snooped >= 0 && snooped - contained <= bound) continue;
        late++;
        $display("core 0.%0d.%0d held line %h in S and was %s", c, holders[c], lines[i],
                 snooped < 0 ? "never snooped" : $sformatf("snooped at cycle %0d", snooped));
      end
    end
    $display("MEASURED upgrade_walk_last_snoop %0d cycles after the containment, bound %0d",
             last_walk - contained, bound);
    if (late != 0)
      fail($sformatf(
           "%0d of %0d holders of lines of socket %0d were not snooped within %0d cycles of the containment at cycle %0d",
           late,
           2 * lines.size(),
           lost,
           bound,
           contained
           ));
    expect_none_held(0, lines, "after the walk");

    u_env.wait_register(lost, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + partner_link),
                        32'h1 << (STATUS_CLEANUP_DONE + partner_link), 120000, $sformatf(
                        "home cleanup at socket %0d", lost));
    u_env.wait_register(0, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + link),
                        32'h1 << (STATUS_CLEANUP_DONE + link), 120000, "home cleanup at socket 0");
    u_env.finish_test();
  endtask

  // Random traffic of every socket over lines of one home, with many stores from S, while socket 0
  // loses that home through LINK_ENABLE. Once the traffic has drained and the walk bound has passed
  // since the containment, socket 0 must hold none of the lines.
  task automatic lost_home_upgrade_random(int count);
    int lost = lost_home_argument(1);
    int link = u_env.link_toward(0, lost);
    int pair = u_env.pair_of(0, link);
    int partner_link = u_env.link_toward(lost, 0);
    line_t pool[$];
    longint bound;
    longint contained;
    int remaining;

    u_env.hold_units = 8;
    u_env.scrub = 0;
    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.allowed_classes[ERR_LINK_RETRAIN] = 1'b1;
    u_env.allowed_classes[ERR_LINK_DOWN] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.contain_link_allowed[0] |= 3'(1 << link);
    u_env.contain_link_allowed[lost] |= 3'(1 << partner_link);
    u_env.hang_limit = 80000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.all_clusters_knob(KNOB_LOAD_PERCENT, 45);
    u_env.all_clusters_knob(KNOB_STORE_PERCENT, 45);
    u_env.start_system();
    u_env.start_log();

    upgrade_lines(lost, 3400, UPGRADE_LINES, pool);
    bound = walk_bound_pool(pool);
    u_env.start_random_all(pool, count);
    u_env.step(1500 + int'($urandom_range(500)));

    u_env.check_ref(kmr_ref_lose_link(0, lost), $sformatf("loss of the link to socket %0d", lost));
    link_lost[pair] = 1'b1;
    u_env.link_enable[0] &= ~(1 << link);
    u_env.apb_write(0, REG_LINK_ENABLE, 32'(u_env.link_enable[0]));
    contained = u_env.cycle_now();
    remaining = 0;
    for (int c = 0; c < CLUSTERS; c++) remaining += int'(!cluster_status[0][c].idle);
    $display(
        "%0d: link %0d toward socket %0d disabled under traffic, %0d clusters of socket 0 busy, walk bound %0d",
        contained, link, lost, remaining, bound);

    u_env.wait_idle();
    if (u_env.cycle_now() < contained + bound + 200)
      u_env.step(int'(contained + bound + 200 - u_env.cycle_now()));
    u_env.wait_idle();
    $display("MEASURED upgrade_random_traffic_end %0d cycles after the containment",
             u_env.cycle_now() - contained);
    expect_none_held(0, pool, "after the traffic and the walk bound");

    u_env.wait_register(lost, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + partner_link),
                        32'h1 << (STATUS_CLEANUP_DONE + partner_link), 120000, $sformatf(
                        "home cleanup at socket %0d", lost));
    u_env.wait_register(0, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + link),
                        32'h1 << (STATUS_CLEANUP_DONE + link), 120000, "home cleanup at socket 0");
    u_env.finish_test();
  endtask

  // Home 1 loses socket 3 while sockets 2 and 3 share its lines. An upgrade of socket 2 then needs an
  // answer from the lost socket, so the home fails it with an error completion and keeps its
  // directory entry. The core keeps its S copy, which must stay covered by its snoop filter, so that
  // a store of socket 0 after the clean-up takes it.
  task automatic upgrade_error_lost_sharer();
    localparam int HOME = 1;
    localparam int GONE = 3;
    localparam int REQUESTER = 2;
    localparam int LINES = 8;
    int link = u_env.link_toward(HOME, GONE);
    int pair = u_env.pair_of(HOME, link);
    int partner_link = u_env.link_toward(GONE, HOME);
    line_t lines[$];
    longint cleared;

    u_env.hold_units = 8;
    u_env.scrub = 0;
    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.allowed_classes[ERR_LINK_RETRAIN] = 1'b1;
    u_env.allowed_classes[ERR_LINK_DOWN] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.contain_link_allowed[HOME] |= 3'(1 << link);
    u_env.contain_link_allowed[GONE] |= 3'(1 << partner_link);
    u_env.hang_limit = 80000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();

    upgrade_lines(HOME, 3500, LINES, lines);
    foreach (lines[i]) u_env.ld(GONE, 0, i, lines[i]);
    u_env.wait_idle();
    // a second read queued behind the first would escalate as RdUnique and take socket 3's copy,
    // so the two clusters read one after the other
    foreach (lines[i]) u_env.ld(REQUESTER, 0, i, lines[i]);
    u_env.wait_idle();
    foreach (lines[i]) u_env.ld(REQUESTER, 1, i, lines[i]);
    u_env.wait_idle();
    foreach (lines[i])
      u_env.expect_state(GONE, 0, i, lines[i], CORE_S, "set-up of the shared lines");
    u_env.check_inclusion("with the lines shared by sockets 2 and 3");
    u_env.start_log();

    u_env.check_ref(kmr_ref_lose_link(HOME, GONE), "loss of the link between sockets 1 and 3");
    link_lost[pair] = 1'b1;
    u_env.link_enable[HOME] &= ~(1 << link);
    u_env.apb_write(HOME, REG_LINK_ENABLE, 32'(u_env.link_enable[HOME]));
    cleared = u_env.cycle_now();
    u_env.step(16);
    foreach (lines[i]) u_env.st(REQUESTER, 0, i, lines[i]);
    u_env.wait_idle();

    foreach (lines[i]) begin
      expect_error_fill(REQUESTER, 0, i, lines[i], "upgrade that needed the lost sharer");
      u_env.expect_state(REQUESTER, 0, i, lines[i], CORE_S, "failed upgrade");
    end
    $display("%0d: %0d upgrades failed after home %0d lost socket %0d at cycle %0d",
             u_env.cycle_now(), lines.size(), HOME, GONE, cleared);
    u_env.check_inclusion("after the failed upgrades");

    u_env.wait_register(HOME, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + link),
                        32'h1 << (STATUS_CLEANUP_DONE + link), 120000, "home cleanup at socket 1");
    u_env.wait_register(GONE, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + partner_link),
                        32'h1 << (STATUS_CLEANUP_DONE + partner_link), 120000,
                        "home cleanup at socket 3");
    u_env.wait_idle();
    expect_none_held(GONE, lines, "walk of socket 3");
    u_env.check_inclusion("after the clean-up");

    // the home snoops socket 2, which must find its core
    u_env.coherence_sweep(lines, 0, 3, 7);
    foreach (lines[i])
      if (link_messages_since(
              HOME, REQUESTER, LOP_SNP_INV, lines[i], cleared
          ) + link_messages_since(
              HOME, REQUESTER, LOP_SNP_UNIQUE, lines[i], cleared
          ) == 0)
        fail($sformatf(
             "home %0d sent socket %0d no snoop for line %h, which the directory lists",
             HOME,
             REQUESTER,
             lines[i]
             ));
    u_env.finish_test();
  endtask

  // Lines poisoned in the memory of home 1 are shared by sockets 0 and 2, and the cores of socket 0
  // upgrade them. The poisoned fill grants E as usual, so the snoop filter must hold each core in O
  // and a later store of socket 3 must take the line.
  task automatic poison_upgrade_cover();
    localparam int HOME = 1;
    localparam int LINES = 4;
    line_t lines[$];

    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();
    upgrade_lines(HOME, 3600, LINES, lines);
    foreach (lines[i]) u_env.g_socket[HOME].u_socket.poison_memory(lines[i]);
    foreach (lines[i]) u_env.ld(2, 0, i, lines[i]);
    u_env.wait_idle();
    foreach (lines[i]) u_env.ld(0, 0, i, lines[i]);
    u_env.wait_idle();
    u_env.start_log();

    foreach (lines[i]) u_env.st(0, 0, i, lines[i]);
    u_env.wait_idle();
    foreach (lines[i]) begin
      int beats;
      int errors;
      int poisoned;
      int state;
      u_env.fills_of(0, 0, i, lines[i], beats, errors, poisoned);
      void'(fill_state_of(0, 0, i, lines[i], state));
      if (beats != 2 || errors != 0 || poisoned != 2 || state != CORE_E)
        fail($sformatf(
             "upgrade of poisoned line %h by core 0.0.%0d got %0d beats, %0d with ERR, %0d poisoned, state %0d, expected two poisoned beats in E",
             lines[i],
             i,
             beats,
             errors,
             poisoned,
             state
             ));
      u_env.expect_state(0, 0, i, lines[i], CORE_M, "store after the poisoned upgrade");
      u_env.expect_socket_clear(2, lines[i], "upgrade of socket 0");
    end
    u_env.check_inclusion("after the poisoned upgrades");
    u_env.coherence_sweep(lines, 3, 3, 7);
    u_env.finish_test();
  endtask

  task automatic upgrade_test(string name, int count);
    case (name)
      "lost_home_upgrade_walk": upgrade_walk(LOSS_AFTER_REQUEST);
      "escalated_upgrade_walk": upgrade_walk(LOSS_WHILE_ESCALATED);
      "upgrade_timeout_walk": upgrade_walk(LOSS_BY_TIMEOUT);
      "lost_home_upgrade_random": lost_home_upgrade_random(count);
      "upgrade_error_lost_sharer": upgrade_error_lost_sharer();
      "poison_upgrade_cover": poison_upgrade_cover();
      default: fail($sformatf("unknown test '%s'", name));
    endcase
  endtask
