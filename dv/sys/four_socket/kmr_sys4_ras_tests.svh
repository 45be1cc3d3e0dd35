  // RAS logs under traffic, timeout limits and their nesting
  localparam int RAS_WINDOWS = 4;
  localparam int RAS_CORRUPT_CYCLES = 3000;
  localparam int RAS_SETTLE_CYCLES = 3000;
  localparam int RAS_SCRUB = 64;
  localparam longint RAS_INJECT_LIMIT = 20000;
  localparam longint REPLAY_TIMEOUT = 1024;
  localparam longint TIMEOUT_STEP_SLACK = 512;
  localparam longint TIMEOUT_ANSWER_SLACK = 400;

  bit ras_feeding;
  string ras_replay_problem = "";
  int ras_armed_class[SOCKETS];
  int ras_armed_slice[SOCKETS];
  int ras_armed_cluster[SOCKETS];
  bit ras_injected[SOCKETS];

  // random traffic is topped up whenever it drains, so that every register access meets traffic
  task automatic ras_feeder(line_t lines[$], int quiet_socket = -1, int quiet_cluster = -1);
    while (ras_feeding) begin
      if (u_env.all_idle())
        for (int s = 0; s < SOCKETS; s++)
        for (int c = 0; c < CLUSTERS; c++)
        if (s != quiet_socket || c != quiet_cluster) u_env.start_random(s, c, lines, 30);
      u_env.step(64);
    end
  endtask

  // flits dropped by the receivers of one socket, from the link monitors
  function automatic longint received_drops(int s);
    longint total = 0;
    for (int p = 0; p < PAIRS; p++) begin
      if (u_env.pair_b_socket(p) == s)
        total += link_stats[p][0].bad_crc + link_stats[p][0].out_of_sequence;
      if (u_env.pair_a_socket(p) == s)
        total += link_stats[p][1].bad_crc + link_stats[p][1].out_of_sequence;
    end
    return total;
  endfunction

  function automatic longint received_bad_crc(int s);
    longint total = 0;
    for (int p = 0; p < PAIRS; p++) begin
      if (u_env.pair_b_socket(p) == s) total += link_stats[p][0].bad_crc;
      if (u_env.pair_a_socket(p) == s) total += link_stats[p][1].bad_crc;
    end
    return total;
  endfunction

  function automatic longint sent_drops(int s);
    longint total = 0;
    for (int p = 0; p < PAIRS; p++) begin
      if (u_env.pair_a_socket(p) == s)
        total += link_stats[p][0].bad_crc + link_stats[p][0].out_of_sequence;
      if (u_env.pair_b_socket(p) == s)
        total += link_stats[p][1].bad_crc + link_stats[p][1].out_of_sequence;
    end
    return total;
  endfunction

  task automatic expect_irq(int s, bit expected, string what);
    bit [31:0] status;
    bit [31:0] enable;
    u_env.step(2);
    if (socket_status[s].irq != expected) begin
      u_env.apb_read(s, REG_IRQ_STATUS, status);
      u_env.apb_read(s, REG_IRQ_ENABLE, enable);
      fail($sformatf(
           "socket %0d irq is %0d %s, expected %0d (IRQ_STATUS %h, IRQ_ENABLE %h)",
           s,
           socket_status[s].irq,
           what,
           expected,
           status,
           enable
           ));
    end
  endtask

  // one array error armed through INJECT, waited for until the hardware clears ARM
  task automatic ras_inject(int s, bit directory);
    bit [31:0] value = '0;
    bit [31:0] data;
    longint start;
    ras_armed_slice[s] = $urandom_range(3);
    ras_armed_cluster[s] = $urandom_range(CLUSTERS - 1);
    ras_armed_class[s] = directory ? ERR_DIR_CE : ERR_SF_CE;
    value[INJECT_ARM] = 1'b1;
    value[INJECT_TARGET] = directory;
    value[INJECT_SLICE_LO+:2] = 2'(ras_armed_slice[s]);
    value[INJECT_CLUSTER_LO+:2] = 2'(ras_armed_cluster[s]);
    value[INJECT_BIT_LO+:6] =
        6'($urandom_range(directory ? DIR_ENTRY_BITS - 1 : SF_ENTRY_BITS - 1));
    u_env.apb_write(s, REG_INJECT, value);
    start = u_env.cycle_now();
    ras_injected[s] = 1'b0;
    forever begin
      u_env.step(200);
      u_env.apb_read(s, REG_INJECT, data);
      if (!data[INJECT_ARM]) begin
        ras_injected[s] = 1'b1;
        return;
      end
      if (u_env.cycle_now() - start > RAS_INJECT_LIMIT) begin
        u_env.apb_write(s, REG_INJECT, 0);
        u_env.note(
            $sformatf(
            "socket %0d: armed %s error never written, disarmed", s, class_name(ras_armed_class[s])
            ));
        return;
      end
    end
  endtask

  // LINK_REPLAY of one socket against the drops the monitors saw since the last clear
  task automatic check_replay_log(int s, longint drops_in, longint crc_in, longint drops_out,
                                  longint cycles, int window, output int logged);
    bit [31:0] status;
    bit [31:0] info;
    bit [31:0] address_lo;
    bit [31:0] address_hi;
    longint upper = drops_in + drops_out + 3 * (cycles / REPLAY_TIMEOUT + 1);
    int link;

    u_env.apb_read(s, reg_log_status(ERR_LINK_REPLAY), status);
    logged = int'(status[31:16]);
    $display(
        "window %0d socket %0d LINK_REPLAY: %0d logged, %0d flits dropped at its receivers (%0d for CRC), %0d at its partners",
        window, s, logged, drops_in, crc_in, drops_out);

    // a wrong count fails the test at its end, so that the other logs are still checked
    if ((longint'(logged) < drops_in || longint'(logged) > upper) && ras_replay_problem == "")
      ras_replay_problem = $sformatf(
          "window %0d socket %0d logged %0d LINK_REPLAY errors, expected between %0d dropped flits and %0d (cycle %0d)",
          window,
          s,
          logged,
          drops_in,
          upper,
          u_env.cycle_now()
      );
    if (logged == 0) return;
    if (!status[LOG_VALID] || status[LOG_OVERFLOW] != (logged > 1))
      fail($sformatf(
           "window %0d socket %0d LINK_REPLAY LOG_STATUS %h with count %0d",
           window,
           s,
           status,
           logged
           ));
    u_env.apb_read(s, reg_log_info(ERR_LINK_REPLAY), info);
    u_env.apb_read(s, reg_log_addr_lo(ERR_LINK_REPLAY), address_lo);
    u_env.apb_read(s, reg_log_addr_hi(ERR_LINK_REPLAY), address_hi);
    link = int'(info[INFO_LINK_LO+:2]);
    if (address_lo != 0 || address_hi != 0)
      fail($sformatf(
           "window %0d socket %0d LINK_REPLAY records line %h_%h, expected zero",
           window,
           s,
           address_hi,
           address_lo
           ));
    if (info[INFO_DETAIL_LO+:2] > 1 || u_env.pair_of(s, link) < 0)
      fail($sformatf(
           "window %0d socket %0d LINK_REPLAY info %h names no connected link or a detail above 1",
           window,
           s,
           info
           ));
  endtask

  // array error of one socket: logged once with the slice and cluster that INJECT named
  task automatic check_array_log(int s, int window);
    bit [31:0] status;
    bit [31:0] info;
    bit [31:0] address_lo;
    bit [31:0] address_hi;
    int n = ras_armed_class[s];
    int expected = ras_injected[s] ? 1 : 0;

    if (ras_injected[s])
      u_env.wait_register(s, reg_log_status(n), 32'h1, 32'h1, 3 * 64 * RAS_SCRUB + 4000, $sformatf(
                          "%s logged after the scrub", class_name(n)));
    u_env.apb_read(s, reg_log_status(n), status);
    if (int'(status[31:16]) != expected || status[LOG_VALID] != (expected != 0) ||
        status[LOG_OVERFLOW])
      fail($sformatf(
           "window %0d socket %0d %s LOG_STATUS %h, %0d errors injected",
           window,
           s,
           class_name(
               n
           ),
           status,
           expected
           ));
    if (expected == 0) return;
    u_env.apb_read(s, reg_log_info(n), info);
    if (int'(info[INFO_SLICE_LO+:2]) != ras_armed_slice[s] ||
        (n == ERR_SF_CE && int'(info[INFO_CLUSTER_LO+:2]) != ras_armed_cluster[s]))
      fail($sformatf(
           "window %0d socket %0d %s info %h, injected into slice %0d cluster %0d",
           window,
           s,
           class_name(
               n
           ),
           info,
           ras_armed_slice[s],
           ras_armed_cluster[s]
           ));
    if (n == ERR_SF_CE) begin
      u_env.apb_read(s, reg_log_addr_lo(n), address_lo);
      u_env.apb_read(s, reg_log_addr_hi(n), address_hi);
      if (address_lo != 0 || address_hi != 0)
        fail($sformatf(
             "window %0d socket %0d SF_CE records line %h_%h, expected zero",
             window,
             s,
             address_hi,
             address_lo
             ));
    end
  endtask

  task automatic clear_logs(int s, int window);
    bit [31:0] status;
    bit [31:0] classes = (32'd1 << ERR_LINK_REPLAY) | (32'd1 << ERR_SF_CE) | (32'd1 << ERR_DIR_CE);
    for (int n = 0; n < CLASSES; n++) begin
      if (!classes[n]) continue;
      u_env.apb_write(s, reg_log_status(n), 32'h1);
      u_env.apb_read(s, reg_log_status(n), status);
      if (status != 0)
        fail($sformatf(
             "window %0d socket %0d %s LOG_STATUS %h after the clear",
             window,
             s,
             class_name(
                 n
             ),
             status
             ));
    end

    // the clear of a log leaves IRQ_STATUS, which software clears on its own
    u_env.apb_read(s, REG_IRQ_STATUS, status);
    if (ras_injected[s] && !status[ras_armed_class[s]])
      fail($sformatf(
           "window %0d socket %0d IRQ_STATUS %h lost the %s bit with the log clear",
           window,
           s,
           status,
           class_name(
               ras_armed_class[s]
           )
           ));
    u_env.apb_write(s, REG_IRQ_STATUS, classes);
    u_env.expect_register(s, REG_IRQ_STATUS, 0, classes, "after its clear");
    expect_irq(s, 1'b0, "after IRQ_STATUS was cleared");
  endtask

  // Link corruption and injected array errors are logged, counted against the monitors and
  // INJECT, and cleared over APB while random traffic runs. Only the array classes raise irq.
  task automatic ras_logs_traffic();
    line_t lines[$];
    longint drops_in[SOCKETS];
    longint crc_in[SOCKETS];
    longint drops_out[SOCKETS];
    longint window_start;
    longint replay_total = 0;
    int injected_total = 0;
    int logged;
    bit [31:0] status;
    bit [31:0] array_classes = (32'd1 << ERR_SF_CE) | (32'd1 << ERR_DIR_CE);

    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.allowed_classes[ERR_SF_CE] = 1'b1;
    u_env.allowed_classes[ERR_DIR_CE] = 1'b1;
    u_env.scrub = RAS_SCRUB;
    u_env.start_system();
    for (int s = 0; s < SOCKETS; s++) u_env.apb_write(s, REG_IRQ_ENABLE, array_classes);
    u_env.hot_pool(lines);
    ras_feeding = 1'b1;
    fork
      ras_feeder(lines);
    join_none

    for (int window = 0; window < RAS_WINDOWS; window++) begin
      window_start = u_env.cycle_now();
      for (int s = 0; s < SOCKETS; s++) begin
        drops_in[s] = -received_drops(s);
        crc_in[s] = -received_bad_crc(s);
        drops_out[s] = -sent_drops(s);
      end

      // link errors alone leave irq low
      set_corruption(CORRUPT_ONE_IN);
      u_env.step(RAS_CORRUPT_CYCLES);
      set_corruption(0);
      u_env.step(RAS_SETTLE_CYCLES);
      for (int s = 0; s < SOCKETS; s++) begin
        drops_in[s] += received_drops(s);
        crc_in[s] += received_bad_crc(s);
        drops_out[s] += sent_drops(s);
        check_replay_log(s, drops_in[s], crc_in[s], drops_out[s], u_env.cycle_now() - window_start,
                         window, logged);
        replay_total += longint'(logged);
        u_env.apb_read(s, REG_IRQ_STATUS, status);
        if (status[ERR_LINK_REPLAY] != (logged != 0))
          fail($sformatf(
               "window %0d socket %0d IRQ_STATUS %h with %0d LINK_REPLAY errors",
               window,
               s,
               status,
               logged
               ));
        expect_irq(s, 1'b0, "with only LINK_REPLAY logged");
      end

      // one array error per socket, found by lookups or the scrubber
      fork
        ras_inject(0, window % 2 == 1);
        ras_inject(1, window % 2 == 1);
        ras_inject(2, window % 2 == 1);
        ras_inject(3, window % 2 == 1);
      join
      for (int s = 0; s < SOCKETS; s++) begin
        check_array_log(s, window);
        injected_total += int'(ras_injected[s]);
        if (ras_injected[s]) expect_irq(s, 1'b1, "with an enabled class logged");
      end

      // cleared while traffic runs
      if (u_env.all_idle()) u_env.start_random_all(lines, 20);
      for (int s = 0; s < SOCKETS; s++) clear_logs(s, window);
    end

    ras_feeding = 1'b0;
    u_env.step(128);
    u_env.wait_idle();
    $display("MEASURED ras_replay_logged %0d", replay_total);
    $display("MEASURED ras_array_injected %0d", injected_total);
    if (replay_total == 0) fail("no LINK_REPLAY error was logged");
    if (injected_total == 0) fail("no array error was injected");
    if (ras_replay_problem != "") fail(ras_replay_problem);
    for (int s = 0; s < SOCKETS; s++) u_env.apb_write(s, REG_IRQ_ENABLE, 32'((1 << CLASSES) - 1));
    u_env.finish_test();
  endtask

  task automatic expect_limits(int s, int core, int snoop, int request, string what);
    u_env.expect_register(s, REG_TO_CORE, 32'(core), '1, {"TO_CORE ", what});
    u_env.expect_register(s, REG_TO_SNOOP, 32'(snoop), '1, {"TO_SNOOP ", what});
    u_env.expect_register(s, REG_TO_REQ, 32'(request), '1, {"TO_REQ ", what});
  endtask

  // Limits written out of order are refused with PSLVERR and change nothing, in order they are
  // taken. At the tightest legal limits a stalled core is contained by its own socket alone,
  // between TO_CORE and TO_CORE plus 512 cycles after its snoop.
  task automatic timeout_order();
    localparam int STALLED = 3;
    localparam int GAP = `KMR_TIMEOUT_GAP;
    line_t lines[$];
    line_t held = home_line(0, 1900);
    longint snooped = -1;
    longint filled;
    int beats;
    int errors;
    int poisoned;
    bit [31:0] info;
    bit [31:0] address_lo;
    bit [31:0] address_hi;

    u_env.start_system();
    u_env.hot_pool(lines);
    ras_feeding = 1'b1;

    // the cluster of the core stalled below holds none of the random lines
    fork
      ras_feeder(lines, 1, 0);
    join_none

    // refused against the reset values, at every socket while traffic runs
    for (int s = 0; s < SOCKETS; s++) begin
      expect_limits(s, 16384, 24576, 32768, "at reset");
      u_env.apb_write(s, REG_TO_CORE, GAP - 1, 1'b1);
      u_env.apb_write(s, REG_TO_CORE, 24576 - GAP + 1, 1'b1);
      u_env.apb_write(s, REG_TO_SNOOP, 16384 + GAP - 1, 1'b1);
      u_env.apb_write(s, REG_TO_SNOOP, 32768 - GAP + 1, 1'b1);
      u_env.apb_write(s, REG_TO_REQ, 24576 + GAP - 1, 1'b1);
      expect_limits(s, 16384, 24576, 32768, "after refused writes");

      // the bounds themselves are legal
      u_env.apb_write(s, REG_TO_CORE, 24576 - GAP);
      u_env.apb_write(s, REG_TO_CORE, 16384);
      u_env.apb_write(s, REG_TO_REQ, 24576 + GAP);
      u_env.apb_write(s, REG_TO_REQ, 32768);

      // lowered innermost first, raised outermost first
      u_env.apb_write(s, REG_TO_SNOOP, 3 * GAP, 1'b1);
      u_env.apb_write(s, REG_TO_CORE, GAP);
      u_env.apb_write(s, REG_TO_SNOOP, 2 * GAP);
      u_env.apb_write(s, REG_TO_REQ, 3 * GAP);
      expect_limits(s, GAP, 2 * GAP, 3 * GAP, "lowered");
      u_env.apb_write(s, REG_TO_CORE, 2 * GAP, 1'b1);
      u_env.apb_write(s, REG_TO_SNOOP, 3 * GAP, 1'b1);
      u_env.apb_write(s, REG_TO_REQ, 40000);
      u_env.apb_write(s, REG_TO_SNOOP, 30000);
      u_env.apb_write(s, REG_TO_CORE, 20000);
      expect_limits(s, 20000, 30000, 40000, "raised");
      u_env.apb_write(s, REG_TO_REQ, 30000 + GAP - 1, 1'b1);
      u_env.apb_write(s, REG_TO_SNOOP, 20000 + GAP - 1, 1'b1);
      expect_limits(s, 20000, 30000, 40000, "after refused lowering");

      // bits above the 20-bit field are reserved and take no part in the rule
      u_env.apb_write(s, REG_TO_CORE, 32'hFFF0_0000 | 32'(GAP));
      u_env.apb_write(s, REG_TO_SNOOP, 2 * GAP);
      u_env.apb_write(s, REG_TO_REQ, 3 * GAP);
      expect_limits(s, GAP, 2 * GAP, 3 * GAP, "at the tightest legal limits");
    end
    ras_feeding = 1'b0;
    u_env.step(128);
    u_env.wait_idle();

    // core 1.0.3 holds a line of home 0 dirty and stops answering snoops
    u_env.allowed_classes[ERR_TIMEOUT] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.contain_core_allowed[1] = 32'd1 << STALLED;
    u_env.hang_limit = 30000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_log();
    u_env.st(1, 0, STALLED, held);
    u_env.wait_idle();
    u_env.expect_state(1, 0, STALLED, held, CORE_M, "setup");
    u_env.stall(1, 0, STALLED, 1'b1, 1'b0, 1'b0);
    u_env.step(8);
    u_env.ld(2, 1, 0, held);
    u_env.wait_idle(60000);

    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == 1 && entry.cluster == 0 && entry.core == STALLED &&
          entry.channel == CH_SNP && entry.line == held) begin
        snooped = entry.cycle;
        break;
      end
    end
    if (snooped < 0) fail("the stalled core was never snooped for its dirty line");
    filled = u_env.first_fill_cycle(2, 1, 0, held);
    u_env.fills_of(2, 1, 0, held, beats, errors, poisoned);
    $display("MEASURED timeout_core_fill %0d cycles after the snoop, TO_CORE %0d",
             filled - snooped, GAP);
    if (beats != 2 || errors != 0 || poisoned != 2)
      fail($sformatf(
           "read of the line the contained core held dirty got %0d beats, %0d with ERR, %0d poisoned, expected a poisoned fill",
           beats,
           errors,
           poisoned
           ));
    if (filled - snooped < longint'(GAP) ||
        filled - snooped > longint'(GAP) + TIMEOUT_STEP_SLACK + TIMEOUT_ANSWER_SLACK)
      fail($sformatf(
           "fill at cycle %0d, %0d cycles after the snoop to the stalled core, expected TO_CORE %0d plus up to 512 and the answer's path",
           filled,
           filled - snooped,
           GAP
           ));

    // the core level alone fires, in the core's socket
    u_env.expect_register(1, REG_CONTAIN_CORE, 32'd1 << STALLED, '1, "CONTAIN_CORE");
    expect_log_count(1, ERR_TIMEOUT, 1, "for one stalled core");
    expect_log_count(1, ERR_CONTAIN, 1, "for one stalled core");
    u_env.log_info(1, ERR_TIMEOUT, info);
    if (info[INFO_DETAIL_LO+:2] != 0 || info[INFO_CLUSTER_LO+:2] != 0 ||
        info[INFO_CORE_LO+:3] != 3'(STALLED))
      fail($sformatf("socket 1 TIMEOUT info %h, expected level 0 for core 1.0.%0d", info, STALLED));
    u_env.apb_read(1, reg_log_addr_lo(ERR_TIMEOUT), address_lo);
    u_env.apb_read(1, reg_log_addr_hi(ERR_TIMEOUT), address_hi);
    if (address_lo != held[31:0] || address_hi != 32'(held[39:32]))
      fail($sformatf(
           "socket 1 TIMEOUT records line %h_%h, expected %h", address_hi, address_lo, held));
    for (int s = 0; s < SOCKETS; s++) begin
      u_env.expect_register(s, REG_CONTAIN_LINK, 0, 32'h77, "CONTAIN_LINK");
      if (s == 1) continue;
      u_env.expect_register(s, REG_CONTAIN_CORE, 0, '1, "CONTAIN_CORE");
      expect_log_count(s, ERR_TIMEOUT, 0, "while a core of socket 1 stalled");
      expect_log_count(s, ERR_CONTAIN, 0, "while a core of socket 1 stalled");
    end
    u_env.finish_test();
  endtask
