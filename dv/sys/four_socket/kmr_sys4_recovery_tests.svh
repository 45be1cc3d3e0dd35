  // containment, lost homes, broadcast counts and error logs
  localparam int WRITEBACK_ENTRIES = `KMR_WB_ENTRIES;

  task automatic expect_count(string what, int seen, int expected);
    $display("%0d: %s is %0d, expected %0d", u_env.cycle_now(), what, seen, expected);
    if (seen != expected) fail($sformatf("%s is %0d, expected %0d", what, seen, expected));
  endtask

  // first line address and info of one log
  task automatic log_first(int s, int class_index, output line_t line, output bit [31:0] info);
    bit [31:0] address_lo;
    bit [31:0] address_hi;
    u_env.apb_read(s, reg_log_addr_lo(class_index), address_lo);
    u_env.apb_read(s, reg_log_addr_hi(class_index), address_hi);
    u_env.apb_read(s, reg_log_info(class_index), info);
    line = line_t'({address_hi[7:0], address_lo});
  endtask

  function automatic longint fill_state_of(int s, int c, int k, line_t line, output int state);
    state = -1;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == CH_DATD && entry.core == k &&
          entry.line == line) begin
        state = entry.state;
        return entry.cycle;
      end
    end
    return -1;
  endfunction

  // The core that the snoop round of one read sent the data-bearing SnpUnique to, or -1. The
  // cluster and core are packed as 8c+k.
  function automatic int data_snoop_target(int s, line_t line, longint since);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.channel == CH_SNP && entry.op == OP_SNP_UNIQUE &&
          entry.line == line && entry.cycle >= since)
        return CORES * entry.cluster + entry.core;
    end
    return -1;
  endfunction

  function automatic longint first_snoop_cycle(int s, line_t line, longint since);
    foreach (port_log[index])
      if (port_log[index].socket == s && port_log[index].channel == CH_SNP &&
          port_log[index].line == line && port_log[index].cycle >= since)
        return port_log[index].cycle;
    return -1;
  endfunction

  function automatic longint first_link_message(int from_socket, int to_socket, int op, line_t line,
                                                longint since);
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      if (!entry.data && entry.from_socket == from_socket && entry.to_socket == to_socket &&
          entry.op == op && entry.line == line && entry.cycle >= since)
        return entry.cycle;
    end
    return -1;
  endfunction

  // Two cores hold the line in S, one of which stops answering, then a store of cluster 2 snoops
  // both. The read depends on the stalled core only when that core was the one sent SnpUnique.
  task automatic contained_round(line_t line, int stalled_cluster, int stalled_core,
                                 int live_cluster, int live_core, int requester_core,
                                 bit live_first, output bit live_data);
    localparam int REQUESTER_CLUSTER = 2;
    longint start;
    int target;
    int beats;
    int errors;
    int poisoned;
    int state;
    longint filled;
    longint written_back;
    string role;

    if (live_first) u_env.ld(0, live_cluster, live_core, line);
    else u_env.ld(0, stalled_cluster, stalled_core, line);
    u_env.wait_idle();
    if (live_first) u_env.ld(0, stalled_cluster, stalled_core, line);
    else u_env.ld(0, live_cluster, live_core, line);
    u_env.wait_idle();
    u_env.expect_state(0, stalled_cluster, stalled_core, line, CORE_S, "setup");
    u_env.expect_state(0, live_cluster, live_core, line, CORE_S, "setup");

    u_env.stall(0, stalled_cluster, stalled_core, 1'b1, 1'b0, 1'b0);
    u_env.step(8);
    start = u_env.cycle_now();
    u_env.st(0, REQUESTER_CLUSTER, requester_core, line);
    u_env.wait_idle(60000);

    target = data_snoop_target(0, line, start);
    if (target < 0) fail($sformatf("the store of line %h sent no SnpUnique in socket 0", line));
    live_data = target == CORES * live_cluster + live_core;
    role = live_data ? "live" : "stalled";
    $display("line %h: SnpUnique to core 0.%0d.%0d at cycle %0d, the %s holder", line,
             target / CORES, target % CORES, first_snoop_cycle(0, line, start), role);
    if (!live_data) begin
      expect_error_fill(0, REQUESTER_CLUSTER, requester_core, line,
                        "read that waited for the contained core's data");
      return;
    end

    // filled from the live holder, which answered clean, and the socket keeps the line
    u_env.fills_of(0, REQUESTER_CLUSTER, requester_core, line, beats, errors, poisoned);
    filled = fill_state_of(0, REQUESTER_CLUSTER, requester_core, line, state);
    written_back = first_link_message(0, home_of(line), LOP_WRITE_BACK, line, start);
    $display("line %h: store sent at cycle %0d, filled at %0d in state %0d, socket WriteBack at %0d",
             line, request_sent(0, REQUESTER_CLUSTER, requester_core, line),
             filled, state, written_back);
    if (beats != 2 || errors != 0 || poisoned != 0 || state != CORE_E)
      fail($sformatf(
           "core 0.%0d.%0d got %0d beats for line %h at cycle %0d, %0d with ERR, %0d poisoned, in state %0d, expected the live holder's clean line in E",
           REQUESTER_CLUSTER,
           requester_core,
           beats,
           line,
           filled,
           errors,
           poisoned,
           state
           ));
    if (written_back >= 0)
      fail($sformatf(
           "socket 0 sent WriteBack for line %h at cycle %0d after the contained core's made-up answer, but its requester holds the line from the live holder",
           line, written_back));
  endtask

  // A core that is contained while its SnpInv is pending gets a made-up answer without data when
  // another holder sends the line, and the socket keeps ownership. The choice of the holder sent
  // SnpUnique is free, so the two rounds put the live holder in the higher cluster and later, then
  // in the lower cluster and first, and at least one of them must choose it.
  task automatic contained_snoop_other_holder();
    line_t lines[2];
    bit live[2];
    longint late;
    int beats;
    int errors;
    int poisoned;

    u_env.to_core = `KMR_TIMEOUT_GAP;
    u_env.to_snoop = 2 * `KMR_TIMEOUT_GAP;
    u_env.to_req = 3 * `KMR_TIMEOUT_GAP;
    u_env.allowed_classes[ERR_TIMEOUT] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.contain_core_allowed[0] = (32'd1 << 0) | (32'd1 << (CORES + 1));
    u_env.hang_limit = 30000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();
    u_env.start_log();
    lines[0] = home_line(1, 2000);
    lines[1] = home_line(1, 2001);

    contained_round(lines[0], 0, 0, 1, 0, 0, 1'b0, live[0]);
    contained_round(lines[1], 1, 1, 0, 2, 1, 1'b1, live[1]);
    if (!live[0] && !live[1])
      fail("neither round sent SnpUnique to the live holder, so no read got its data from it");
    u_env.expect_register(0, REG_CONTAIN_CORE, u_env.contain_core_allowed[0], '1, "CONTAIN_CORE");

    // the home still lists socket 0 as owner of a line served by the live holder
    late = u_env.cycle_now();
    u_env.ld(2, 0, 0, lines[0]);
    u_env.ld(2, 0, 1, lines[1]);
    u_env.wait_idle();
    for (int k = 0; k < 2; k++) begin
      if (!live[k]) continue;
      if (link_messages_since(1, 0, LOP_SNP_SHARED, lines[k], late) +
          link_messages_since(1, 0, LOP_SNP_UNIQUE, lines[k], late) +
          link_messages_since(1, 0, LOP_SNP_INV, lines[k], late) == 0)
        fail($sformatf("home 1 sent socket 0 no snoop for line %h, which socket 0 still owns",
                       lines[k]));
      u_env.fills_of(2, 0, k, lines[k], beats, errors, poisoned);
      if (beats != 2 || errors != 0 || poisoned != 0)
        fail($sformatf(
             "core 2.0.%0d got %0d beats for line %h, %0d with ERR and %0d poisoned, expected clean data",
             k,
             beats,
             lines[k],
             errors,
             poisoned
             ));
    end
    u_env.finish_test();
  endtask

  // Clearing LINK_ENABLE of the link to socket 1 makes socket 0 lose that home at once. Reads sent
  // right after it fail for every line of the lost home, including lines cached in the socket.
  task automatic lost_home_cached_reads();
    localparam int LOST = 1;
    localparam int LINES = 12;
    int link = u_env.link_toward(0, LOST);
    int pair = u_env.pair_of(0, link);
    int partner_link = u_env.link_toward(LOST, 0);
    line_t lines[LINES];
    string held_as[3] = '{"shared", "dirty", "owned"};
    longint cleared;
    int count;

    u_env.hold_units = 8;
    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.allowed_classes[ERR_LINK_RETRAIN] = 1'b1;
    u_env.allowed_classes[ERR_LINK_DOWN] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.contain_link_allowed[0] |= 3'(1 << link);
    u_env.contain_link_allowed[LOST] |= 3'(1 << partner_link);
    u_env.hang_limit = 80000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();
    u_env.start_log();

    // shared by two clusters, dirty in cluster 0, clean and owned in cluster 1
    for (int i = 0; i < LINES; i++) begin
      lines[i] = home_line(LOST, 2100 + i);
      case (i % 3)
        0: begin
          u_env.ld(0, 0, i % CORES, lines[i]);
          u_env.ld(0, 1, i % CORES, lines[i]);
        end
        1: u_env.st(0, 0, i % CORES, lines[i]);
        default: u_env.ld(0, 1, i % CORES, lines[i]);
      endcase
    end
    u_env.wait_idle();

    u_env.check_ref(kmr_ref_lose_link(0, LOST), "loss of the link between sockets 0 and 1");
    link_lost[pair] = 1'b1;
    u_env.link_enable[0] &= ~(1 << link);
    u_env.apb_write(0, REG_LINK_ENABLE, 32'(u_env.link_enable[0]));
    cleared = u_env.cycle_now();
    u_env.step(16);
    for (int i = 0; i < LINES; i++) begin
      u_env.ld(0, 2, i % CORES, lines[i]);
      u_env.ld(0, 3, i % CORES, lines[i]);
    end

    u_env.wait_register(LOST, REG_STATUS, 32'h1 << (STATUS_LINK_DOWN + partner_link),
                        32'h1 << (STATUS_LINK_DOWN + partner_link), 40000, "partner link down");
    u_env.wait_register(LOST, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + partner_link),
                        32'h1 << (STATUS_CLEANUP_DONE + partner_link), 120000,
                        "home cleanup at socket 1");
    u_env.wait_register(0, REG_STATUS, 32'h1 << (STATUS_CLEANUP_DONE + link),
                        32'h1 << (STATUS_CLEANUP_DONE + link), 120000, "home cleanup at socket 0");
    u_env.wait_idle();

    // every read after the clear failed, whatever the socket held
    count = 0;
    for (int i = 0; i < LINES; i++)
      for (int c = 2; c < CLUSTERS; c++) begin
        int beats;
        int errors;
        int poisoned;
        u_env.fills_of(0, c, i % CORES, lines[i], beats, errors, poisoned);
        if (beats == 2 && errors == 2 && poisoned == 2) continue;
        count++;
        $display("core 0.%0d.%0d read line %h (held %s) and got %0d beats, %0d with ERR, first at cycle %0d",
                 c, i % CORES, lines[i], held_as[i%3], beats, errors,
                 u_env.first_fill_cycle(0, c, i % CORES, lines[i]));
      end
    if (count != 0)
      fail($sformatf(
           "%0d of %0d reads of lines of the lost home sent after LINK_ENABLE was cleared at cycle %0d got no error fill",
           count,
           2 * LINES,
           cleared
           ));
    for (int i = 0; i < LINES; i++) u_env.expect_socket_clear(0, lines[i], "walk of socket 0");

    // the clear is a configuration change at socket 0 and a lost link at its partner
    expect_log_count(0, ERR_LINK_DOWN, 0, "after LINK_ENABLE was cleared");
    expect_log_count(0, ERR_CONTAIN, 0, "after LINK_ENABLE was cleared");
    u_env.log_count(LOST, ERR_LINK_DOWN, count);
    if (count == 0) fail("socket 1 logged no LINK_DOWN for the link that socket 0 disabled");
    u_env.expect_register(0, REG_CONTAIN_LINK, 32'(1 << (CONTAIN_BY_SOFTWARE + link)),
                          32'(7 << CONTAIN_BY_SOFTWARE), "BY_SOFTWARE");
    u_env.finish_test();
  endtask

  // Two lost snoop filter lines of cluster 1 of socket 0, the first held by two cores and the
  // second by one. The broadcast snoop that finds the first must leave the second covered.
  task automatic sf_count_two_holders();
    localparam int CLUSTER = 1;
    localparam int SLICE = 1;
    localparam int SET = 5;
    localparam int HOME = 3;
    line_t first = sf_alias_line(HOME, SLICE, SET, 0);
    line_t second = sf_alias_line(HOME, SLICE, SET, 1);
    line_t finder_one = sf_alias_line(HOME, SLICE, SET, 2);
    line_t finder_two = sf_alias_line(HOME, SLICE, SET, 3);
    line_t used[$];
    longint start;

    u_env.allowed_classes[ERR_SF_UE] = 1'b1;
    u_env.scrub = 0;
    u_env.start_system();
    u_env.start_log();

    // the first line loses its entry with two holders
    u_env.ld(0, CLUSTER, 0, first);
    u_env.wait_idle();
    arm_double_error(0, 1'b0, first, CLUSTER);
    u_env.ld(0, CLUSTER, 1, first);
    u_env.wait_idle();
    expect_injected(0, "the forward of the first line");
    u_env.expect_state(0, CLUSTER, 0, first, CORE_S, "forward of the first line");
    u_env.expect_state(0, CLUSTER, 1, first, CORE_S, "forward of the first line");
    u_env.ld(0, 0, 0, finder_one);
    u_env.wait_idle();
    expect_log_count(0, ERR_SF_UE, 1, "after the first lost entry");
    expect_count("broadcast count after the first lost entry", sf_broadcast_count(0, CLUSTER, first),
                 1);

    // the second line loses its entry with one holder
    u_env.ld(0, CLUSTER, 2, second);
    u_env.wait_idle();
    arm_double_error(0, 1'b0, second, CLUSTER);
    u_env.st(0, CLUSTER, 3, second);
    u_env.wait_idle();
    expect_injected(0, "the forward of the second line");
    u_env.expect_only(0, CLUSTER, 3, second, "forward of the second line");
    u_env.ld(0, 0, 1, finder_two);
    u_env.wait_idle();
    expect_log_count(0, ERR_SF_UE, 2, "after the second lost entry");
    expect_count("broadcast count after the second lost entry",
                 sf_broadcast_count(0, CLUSTER, second), 2);
    u_env.check_inclusion("with two lost lines");

    // one broadcast snoop finds the first line in two cores
    start = u_env.cycle_now();
    u_env.st(0, 2, 0, first);
    u_env.wait_idle();
    expect_broadcast_snoop(0, CLUSTER, first, start, -1, "store of the first lost line");
    u_env.expect_only(0, 2, 0, first, "store of the first lost line");
    $display("%0d: broadcast count after the first line was found is %0d, one lost line is left",
             u_env.cycle_now(), sf_broadcast_count(0, CLUSTER, second));
    u_env.check_inclusion("with one lost line left");

    // the second line is still covered and must be snooped
    start = u_env.cycle_now();
    u_env.st(0, 3, 0, second);
    u_env.wait_idle();
    expect_broadcast_snoop(0, CLUSTER, second, start, -1, "store of the second lost line");
    u_env.expect_only(0, 3, 0, second, "store of the second lost line");
    expect_count("broadcast count after both lines were found", sf_broadcast_count(0, CLUSTER, second),
                 -1);
    used.push_back(first);
    used.push_back(second);
    used.push_back(finder_one);
    used.push_back(finder_two);
    u_env.coherence_sweep(used, 1, 3, 7);
    u_env.finish_test();
  endtask

  // place a double error in the directory entry of a line through the read of its last sharer
  task automatic lose_directory_entry(line_t line, int first_socket, int second_socket, int core,
                                      line_t finder, int expected_ue);
    int home = home_of(line);
    u_env.ld(first_socket, 0, core, line);
    u_env.wait_idle();
    arm_double_error(home, 1'b1, line, 0);
    u_env.ld(second_socket, 0, core, line);
    u_env.wait_idle();
    expect_injected(home, $sformatf("the read of line %h by socket %0d", line, second_socket));
    u_env.ld(home, 1, core, finder);
    u_env.wait_idle();
    expect_log_count(home, ERR_DIR_UE, expected_ue, $sformatf("after the read of line %h", finder));
  endtask

  // Two lost directory lines of home 1, each shared by two other sockets. The broadcast that finds
  // the first line in two sockets must leave the second covered.
  task automatic dir_count_two_holders();
    localparam int HOME = 1;
    localparam int SLICE = 2;
    localparam int SET = 'h13;
    line_t first = dir_alias_line(HOME, SLICE, SET, 0);
    line_t second = dir_alias_line(HOME, SLICE, SET, 1);
    line_t finder_one = dir_alias_line(HOME, SLICE, SET, 2);
    line_t finder_two = dir_alias_line(HOME, SLICE, SET, 3);
    line_t used[$];
    longint start;

    u_env.allowed_classes[ERR_DIR_UE] = 1'b1;
    u_env.scrub = 0;
    u_env.start_system();
    u_env.start_log();

    lose_directory_entry(first, 0, 2, 0, finder_one, 1);
    lose_directory_entry(second, 0, 3, 1, finder_two, 2);
    u_env.check_inclusion("with two lost directory lines");

    // sockets 0 and 2 both answer the broadcast for the first line with HIT
    start = u_env.cycle_now();
    u_env.st(3, 2, 0, first);
    u_env.wait_idle();
    expect_three_invalidations(first, start, "store of socket 3 of the first lost line");
    u_env.expect_only(3, 2, 0, first, "store of the first lost line");

    // the second line is still held by sockets 0 and 3
    start = u_env.cycle_now();
    u_env.st(2, 2, 0, second);
    u_env.wait_idle();
    expect_three_invalidations(second, start, "store of socket 2 of the second lost line");
    u_env.expect_only(2, 2, 0, second, "store of the second lost line");
    used.push_back(first);
    used.push_back(second);
    used.push_back(finder_one);
    used.push_back(finder_two);
    u_env.coherence_sweep(used, 0, 3, 7);
    u_env.finish_test();
  endtask

  // A broadcast of home 1 for a line that its own core holds dirty gets that core's data, which the
  // directory never tracked, so the count of the lost line of sockets 0 and 2 must stay.
  task automatic dir_count_home_clusters();
    localparam int HOME = 1;
    localparam int SLICE = 3;
    localparam int SET = 'h0b;
    line_t lost = dir_alias_line(HOME, SLICE, SET, 0);
    line_t own = dir_alias_line(HOME, SLICE, SET, 1);
    line_t used[$];
    longint start;
    int beats;
    int errors;
    int poisoned;

    u_env.allowed_classes[ERR_DIR_UE] = 1'b1;
    u_env.scrub = 0;
    u_env.start_system();
    u_env.start_log();

    u_env.st(HOME, 0, 0, own);
    u_env.wait_idle();
    u_env.ld(0, 0, 0, lost);
    u_env.wait_idle();
    u_env.step(60);
    arm_double_error(HOME, 1'b1, lost, 0);
    u_env.ld(2, 0, 0, lost);
    u_env.wait_idle();
    expect_injected(HOME, "the read of socket 2");
    u_env.expect_state(0, 0, 0, lost, CORE_S, "read of socket 2");

    // the lookup for the home's dirty line finds the lost way
    start = u_env.cycle_now();
    u_env.st(3, 0, 0, own);
    u_env.wait_idle();
    expect_log_count(HOME, ERR_DIR_UE, 1, "after the store of the home's dirty line");
    expect_three_invalidations(own, start, "store of the home's dirty line");
    u_env.expect_only(3, 0, 0, own, "store of the home's dirty line");
    u_env.fills_of(3, 0, 0, own, beats, errors, poisoned);
    if (beats != 2 || errors != 0 || poisoned != 0)
      fail($sformatf("store of the home's dirty line got %0d beats, %0d with ERR, %0d poisoned",
                     beats, errors, poisoned));
    u_env.check_inclusion("with the lost line covered");

    start = u_env.cycle_now();
    u_env.st(3, 1, 0, lost);
    u_env.wait_idle();
    expect_three_invalidations(lost, start, "store of the lost line");
    u_env.expect_only(3, 1, 0, lost, "store of the lost line");
    used.push_back(lost);
    used.push_back(own);
    u_env.coherence_sweep(used, 0, 3, 7);
    u_env.finish_test();
  endtask

  // DIR_UE records the line whose lookup found the error, with its slice and set
  task automatic dir_ue_log_line();
    localparam int HOME = 2;
    line_t line = home_line(HOME, 2200);
    line_t logged;
    bit [31:0] info;

    u_env.allowed_classes[ERR_DIR_UE] = 1'b1;
    u_env.scrub = 0;
    u_env.start_system();
    u_env.start_log();
    u_env.ld(0, 0, 0, line);
    u_env.wait_idle();
    arm_double_error(HOME, 1'b1, line, 0);
    u_env.ld(1, 0, 0, line);
    u_env.wait_idle();
    expect_injected(HOME, "the second sharer's read");
    u_env.st(3, 0, 0, line);
    u_env.wait_idle();
    expect_log_count(HOME, ERR_DIR_UE, 1, "after the store of the lost line");
    log_first(HOME, ERR_DIR_UE, logged, info);
    $display("DIR_UE line %h info %h", logged, info);
    if (logged != line)
      fail($sformatf("DIR_UE records line %h, expected %h, whose lookup found the error", logged,
                     line));
    if (info[INFO_SLICE_LO+:2] != slice_of(line) || info[14+:`KMR_DIR_SET_W] != dir_set_of(line))
      fail($sformatf("DIR_UE info %h, expected slice %0d and set %h", info, slice_of(line),
                     dir_set_of(line)));
    u_env.expect_only(3, 0, 0, line, "store of the lost line");
    u_env.finish_test();
  endtask

  // a wrong log is reported at once and failed at the end, so that every source is seen
  string poison_problem = "";

  task automatic expect_poison_log(int s, line_t line, int detail, string what);
    line_t logged;
    bit [31:0] info;
    int count;
    string problem = "";
    u_env.log_count(s, ERR_POISON, count);
    log_first(s, ERR_POISON, logged, info);
    $display("%0d: socket %0d POISON count %0d, line %h, info %h (%s)", u_env.cycle_now(), s, count,
             logged, info, what);
    if (count == 0) problem = $sformatf("socket %0d logged no POISON %s", s, what);
    else if (int'(info[INFO_DETAIL_LO+:2]) != detail || logged != line)
      problem = $sformatf(
          "socket %0d POISON %s records line %h with DETAIL %0d, expected line %h and DETAIL %0d (cycle %0d)",
          s,
          what,
          logged,
          info[INFO_DETAIL_LO+:2],
          line,
          detail,
          u_env.cycle_now()
      );
    if (problem != "") $display("%s", problem);
    if (problem != "" && poison_problem == "") poison_problem = problem;
    u_env.apb_write(s, reg_log_status(ERR_POISON), 32'h1);
  endtask

  // A line poisoned in the memory of home 1 travels as poisoned Data over a link and as a poisoned
  // SnpRespData from a cluster. Each receiver logs POISON with the line of its transaction.
  task automatic poison_log_line();
    localparam int HOME = 1;
    line_t line = home_line(HOME, 2300);

    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();
    u_env.start_log();
    u_env.g_socket[HOME].u_socket.poison_memory(line);

    // poisoned memory data, received by socket 0 over a link
    u_env.ld(0, 0, 0, line);
    u_env.wait_idle();
    u_env.expect_state(0, 0, 0, line, CORE_E, "read of the poisoned line");
    expect_poison_log(HOME, line, 0, "for the memory read");
    expect_poison_log(0, line, 2, "for the Data from the home");

    // the poisoned copy answers a snoop of another cluster
    u_env.ld(0, 1, 0, line);
    u_env.wait_idle();
    expect_poison_log(0, line, 1, "for the SnpRespData of core 0.0.0");

    // the owner socket gives up the clean copies, and socket 2 receives poisoned Data
    u_env.st(2, 0, 0, line);
    u_env.wait_idle();
    expect_poison_log(2, line, 2, "for the Data of a store");
    if (poison_problem != "") fail(poison_problem);
    u_env.finish_test();
  endtask

  bit recovery_feeding;

  // every cluster outside one socket gets more random operations whenever it runs dry
  task automatic recovery_feeder(line_t lines[$], int quiet_socket);
    while (recovery_feeding) begin
      for (int s = 0; s < SOCKETS; s++)
        for (int c = 0; c < CLUSTERS; c++)
          if (s != quiet_socket && cluster_status[s][c].idle && cluster_commands[s][c].size() == 0)
            u_env.start_random(s, c, lines, 10);
      u_env.step(32);
    end
  endtask

  // Directory errors of home 1 are injected one at a time into a set that sockets 0, 2 and 3 fight
  // over. Every error is logged exactly once, found by a lookup or by the scrubber.
  task automatic dir_errors_logged_once();
    localparam int HOME = 1;
    localparam int SLICE = 1;
    localparam int SET = 'h1a;
    localparam int ERRORS = 12;
    localparam int SPACING = 1800;
    line_t lines[$];
    int injected[2];
    int logged;
    int logged_ce;
    bit double;
    longint armed;
    longint written;
    bit [31:0] data;

    u_env.allowed_classes[ERR_DIR_CE] = 1'b1;
    u_env.allowed_classes[ERR_DIR_UE] = 1'b1;
    u_env.scrub = 16;
    u_env.hang_limit = 40000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.start_system();
    for (int i = 0; i < 2 * `KMR_DIR_WAYS; i++) lines.push_back(dir_alias_line(HOME, SLICE, SET, i));
    injected[0] = 0;
    injected[1] = 0;

    recovery_feeding = 1'b1;
    fork
      recovery_feeder(lines, HOME);
    join_none

    for (int n = 0; n < ERRORS; n++) begin
      double = n % 2 == 1;
      arm_error(HOME, 1'b1, double, lines[0], 0);
      armed = u_env.cycle_now();
      forever begin
        u_env.step(16);
        u_env.apb_read(HOME, REG_INJECT, data);
        if (!data[INJECT_ARM]) break;
        if (u_env.cycle_now() - armed > 20000)
          fail($sformatf("armed directory error %0d was never written under traffic", n));
      end
      injected[int'(double)]++;
      written = u_env.cycle_now();
      $display("%0d: %s directory error %0d written %0d cycles after ARM", u_env.cycle_now(),
               double ? "double" : "single", n, u_env.cycle_now() - armed);

      // an error may still wait for its lookup or scrub read, but none is logged twice
      for (int poll = 0; poll < SPACING / 20; poll++) begin
        u_env.step(20);
        u_env.log_count(HOME, ERR_DIR_CE, logged_ce);
        u_env.log_count(HOME, ERR_DIR_UE, logged);
        if (logged_ce > injected[0] || logged > injected[1])
          fail($sformatf(
               "%0d DIR_CE and %0d DIR_UE logged after %0d single and %0d double errors, ARM of the last seen clear at cycle %0d",
               logged_ce,
               logged,
               injected[0],
               injected[1],
               written
               ));
      end
    end
    recovery_feeding = 1'b0;
    u_env.step(64);
    u_env.wait_idle();

    // a whole scrub pass finds any error that no lookup read
    u_env.step(2 * `KMR_DIR_SLICE_SETS * 16 + 1000);
    u_env.log_count(HOME, ERR_DIR_CE, logged);
    $display("MEASURED dir_ce_logged %0d of %0d", logged, injected[0]);
    if (logged != injected[0])
      fail($sformatf("DIR_CE COUNT is %0d after %0d single errors, one at a time", logged,
                     injected[0]));
    u_env.log_count(HOME, ERR_DIR_UE, logged);
    $display("MEASURED dir_ue_logged %0d of %0d", logged, injected[1]);
    if (logged != injected[1])
      fail($sformatf("DIR_UE COUNT is %0d after %0d double errors, one at a time", logged,
                     injected[1]));
    u_env.check_inclusion("after the injections");
    u_env.coherence_sweep(lines, 0, 3, 7);
    u_env.finish_test();
  endtask

  // Lower bound of the writeback buffer entries of one slice of socket 0 that wait on home 1: each
  // WriteBack that reached the home is held from then until its WbGo reaches socket 0.
  function automatic void writeback_waits(int slice, output longint opened[$],
                                          output longint closed[$]);
    opened.delete();
    closed.delete();
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      longint answered = -1;
      if (entry.data || entry.from_socket != 0 || entry.to_socket != 1 ||
          entry.op != LOP_WRITE_BACK || int'(slice_of(entry.line)) != slice)
        continue;
      for (int later = index + 1; later < link_log.size() && answered < 0; later++) begin
        link_event_t answer = link_log[later];
        if (!answer.data && answer.from_socket == 1 && answer.to_socket == 0 &&
            answer.op == LOP_WB_GO && answer.tag == entry.src_tag)
          answered = answer.cycle;
      end
      opened.push_back(entry.cycle);
      closed.push_back(answered < 0 ? longint'(u_env.cycle_now()) : answered);
    end
  endfunction

  function automatic int waits_at(longint opened[$], longint closed[$], longint at);
    int count = 0;
    foreach (opened[index]) if (opened[index] <= at && closed[index] > at) count++;
    return count;
  endfunction

  // Cores of socket 0 write back lines of home 1 in one slice while the home's tracker is busy, so
  // the slice's writeback buffer fills, and home snoops arrive for lines that are still on their
  // way out of the cores. Every request must complete within the bound.
  task automatic wb_full_home_snoops();
    localparam int SLICE = 0;
    localparam int WRITTEN = 48;
    localparam int READ = 32;
    localparam int SNOOPED = 16;
    line_t written[WRITTEN];
    line_t read[READ];
    line_t snooped[SNOOPED];
    line_t used[$];
    longint opened[$];
    longint closed[$];
    int most = 0;
    int crossings = 0;
    int full_crossings = 0;

    u_env.start_system();
    for (int i = 0; i < WRITTEN; i++) begin
      written[i] = spread_line(1, SLICE, 3000 + i);
      u_env.st(0, i % CLUSTERS, (i / CLUSTERS) % CORES, written[i]);
      used.push_back(written[i]);
    end
    for (int j = 0; j < READ; j++) read[j] = spread_line(1, SLICE, 3100 + j);
    for (int k = 0; k < SNOOPED; k++) snooped[k] = written[3*k];
    u_env.wait_idle();
    u_env.start_log();

    // reads of sockets 2 and 3 fill the home tracker of the slice, then the writebacks start
    for (int j = 0; j < READ; j++) u_env.ld(2 + j % 2, (j / 2) % CLUSTERS, j / 8, read[j]);
    for (int i = 0; i < WRITTEN; i++) u_env.ev(0, i % CLUSTERS, (i / CLUSTERS) % CORES, written[i]);
    for (int k = 0; k < SNOOPED; k++) begin
      u_env.step(k < 4 ? 2 : 6);
      u_env.st(k % 2 == 0 ? 1 : 2, k % CLUSTERS, 4 + (k / 4) % 4, snooped[k]);
    end
    u_env.wait_idle();

    // the buffer must have been full while a home snoop met a core writeback
    writeback_waits(SLICE, opened, closed);
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      int waiting;
      longint core_writeback = -1;
      bit socket_sent = 1'b0;
      if (entry.data || entry.from_socket != 1 || entry.to_socket != 0) continue;
      if (entry.op != LOP_SNP_SHARED && entry.op != LOP_SNP_UNIQUE && entry.op != LOP_SNP_INV)
        continue;
      waiting = waits_at(opened, closed, entry.cycle);
      if (waiting > most) most = waiting;
      foreach (port_log[p])
        if (port_log[p].socket == 0 && port_log[p].channel == CH_REQ &&
            port_log[p].op == OP_WRITE_BACK && port_log[p].line == entry.line &&
            port_log[p].cycle < entry.cycle)
          core_writeback = port_log[p].cycle;
      foreach (link_log[w])
        if (!link_log[w].data && link_log[w].from_socket == 0 && link_log[w].to_socket == 1 &&
            link_log[w].op == LOP_WRITE_BACK && link_log[w].line == entry.line &&
            link_log[w].cycle < entry.cycle)
          socket_sent = 1'b1;
      if (core_writeback < 0 || socket_sent) continue;
      crossings++;
      if (waiting >= WRITEBACK_ENTRIES) full_crossings++;
    end
    $display("MEASURED wb_full_most_waiting %0d of %0d entries", most, WRITEBACK_ENTRIES);
    $display("MEASURED wb_full_crossings %0d, %0d with the buffer full", crossings, full_crossings);
    $display("MEASURED wb_full_worst_completion %0d cycles, %s", worst_completion(),
             slowest_request());
    if (worst_completion() > COMPLETION_LIMIT)
      fail($sformatf("a request took %0d cycles, over the bound of %0d", worst_completion(),
                     COMPLETION_LIMIT));
    if (full_crossings == 0)
      fail($sformatf(
           "no home snoop met a core writeback while the writeback buffer of slice %0d was full (most waiting %0d, %0d crossings)",
           SLICE, most, crossings));
    for (int k = 0; k < SNOOPED; k++)
      u_env.expect_only(k % 2 == 0 ? 1 : 2, k % CLUSTERS, 4 + (k / 4) % 4, snooped[k],
                        "store that snooped a writeback");
    foreach (read[j]) used.push_back(read[j]);
    u_env.check_inclusion("after the writebacks");
    u_env.coherence_sweep(used, 3, 3, 7);
    u_env.finish_test();
  endtask

  task automatic recovery_test(string name);
    case (name)
      "contained_snoop_other_holder": contained_snoop_other_holder();
      "lost_home_cached_reads": lost_home_cached_reads();
      "sf_count_two_holders": sf_count_two_holders();
      "dir_count_two_holders": dir_count_two_holders();
      "dir_count_home_clusters": dir_count_home_clusters();
      "dir_ue_log_line": dir_ue_log_line();
      "poison_log_line": poison_log_line();
      "dir_errors_logged_once": dir_errors_logged_once();
      "wb_full_home_snoops": wb_full_home_snoops();
      default: fail($sformatf("unknown test '%s'", name));
    endcase
  endtask
