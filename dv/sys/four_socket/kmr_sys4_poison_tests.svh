  // poison from remote answers, and every error class counted under a storm
  localparam int COUNT_MAX = 65535;
  localparam int STORM_SET = 5;
  localparam int STORM_SURPLUS_CYCLES = 38;
  localparam int STORM_SATURATE_CYCLES = 5500;
  localparam int STORM_WRITERS = 4;
  localparam int STORM_CORRUPT_CYCLES = 3000;
  localparam int STORM_SETTLE_CYCLES = 3000;

  // the whole POISON log of one socket against the one error expected, then cleared
  task automatic expect_poison_once(int s, line_t line, int detail, string what);
    line_t logged;
    bit [31:0] info;
    int count;
    string problem = "";
    u_env.log_count(s, ERR_POISON, count);
    log_first(s, ERR_POISON, logged, info);
    $display("%0d: socket %0d POISON count %0d, line %h, info %h (%s)", u_env.cycle_now(), s,
             count, logged, info, what);
    if (count != 1 || int'(info[INFO_DETAIL_LO+:2]) != detail || logged != line)
      problem = $sformatf(
          "socket %0d POISON %s: COUNT %0d, line %h, DETAIL %0d, expected COUNT 1, line %h and DETAIL %0d (cycle %0d)",
          s,
          what,
          count,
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

  // the beats of a fill of one core for one line that carry poison, as a mask by beat number
  function automatic bit [1:0] fill_poison(int s, int c, int k, line_t line);
    bit [1:0] beats = '0;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == CH_DATD && entry.core == k &&
          entry.line == line && entry.poison)
        beats[entry.beat] = 1'b1;
    end
    return beats;
  endfunction

  // A core of socket 2 holds two lines of home 1 dirty, each with one beat lost. One answers the
  // home's snoop for a read of the home's own core, the other goes home as a WriteBack. Both
  // sockets log POISON once with the line, from the cluster at socket 2 and from the link at home.
  task automatic poison_remote_home();
    localparam int HOME = 1;
    localparam int OWNER = 2;
    line_t answered = home_line(HOME, 2400);
    line_t written = home_line(HOME, 2401);
    bit [1:0] memory;

    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();
    u_env.start_log();

    u_env.st(OWNER, 0, 0, answered);
    u_env.st(OWNER, 1, 0, written);
    u_env.wait_idle();
    model_call(OWNER, 0, CALL_POISON, 0, answered, 2'b10);
    model_call(OWNER, 1, CALL_POISON, 0, written, 2'b01);
    u_env.step(4);

    // SnpRespData with beat 1 poisoned
    u_env.ld(HOME, 1, 0, answered);
    u_env.wait_idle();
    if (fill_poison(HOME, 1, 0, answered) != 2'b10)
      fail($sformatf(
           "core 1.1.0 was filled with poison on beats %b of line %h, expected beat 1",
           fill_poison(
               HOME, 1, 0, answered
           ),
           answered
           ));
    expect_poison_once(OWNER, answered, 1, "for the SnpRespData of core 2.0.0");
    expect_poison_once(HOME, answered, 2, "for the SnpRespData of socket 2");
    memory = u_env.g_socket[HOME].u_socket.memory_poison(answered);
    if (!memory[1])
      fail($sformatf(
           "home memory of line %h holds poison %b, expected beat 1 poisoned", answered, memory));

    // WbData with beat 0 poisoned
    u_env.ev(OWNER, 1, 0, written);
    u_env.wait_idle();
    expect_poison_once(OWNER, written, 1, "for the WbData of core 2.1.0");
    expect_poison_once(HOME, written, 2, "for the WbData of socket 2");
    memory = u_env.g_socket[HOME].u_socket.memory_poison(written);
    if (!memory[0])
      fail($sformatf(
           "home memory of line %h holds poison %b, expected beat 0 poisoned", written, memory));
    if (poison_problem != "") fail(poison_problem);
    u_env.finish_test();
  endtask

  // storm plan and its expected counts
  int storm_expected[SOCKETS][CLASSES];
  line_t storm_poisoned[$];

  function automatic bit storm_line(line_t line);
    foreach (storm_poisoned[index]) if (storm_poisoned[index] == line) return 1'b1;
    return 1'b0;
  endfunction

  // one array error armed through INJECT and placed by a read that changes the chosen entry
  task automatic storm_array_error(int s, bit directory, bit double, int slice, int c, int index);
    line_t line;
    int reader;
    if (directory) begin
      line   = dir_alias_line(s, slice, STORM_SET, index);
      reader = (s + 1) % SOCKETS;
    end else begin
      line   = sf_alias_line((s + 1) % SOCKETS, slice, STORM_SET, index);
      reader = s;
    end
    arm_error(s, directory, double, line, c);
    u_env.ld(reader, c, index % CORES, line);
    u_env.wait_idle();
    expect_injected(s, $sformatf("the read of line %h by socket %0d", line, reader));
    storm_expected[s][directory ? (double ? ERR_DIR_UE : ERR_DIR_CE) :
        (double ? ERR_SF_UE : ERR_SF_CE)]++;
  endtask

  task automatic expect_class_count(int s, int n, int expected, string what, inout string problem);
    bit [31:0] status;
    int count;
    u_env.apb_read(s, reg_log_status(n), status);
    count = int'(status[31:16]);
    $display("%0d: socket %0d %s COUNT %0d, expected %0d %s (LOG_STATUS %h)", u_env.cycle_now(), s,
             class_name(n), count, expected, what, status);
    if (count != expected || status[LOG_VALID] != (expected != 0) ||
        status[LOG_OVERFLOW] != (expected > 1)) begin
      if (problem == "")
        problem = $sformatf(
            "socket %0d %s LOG_STATUS %h %s, expected COUNT %0d (cycle %0d)",
            s,
            class_name(
                n
            ),
            status,
            what,
            expected,
            u_env.cycle_now()
        );
    end
  endtask

  // surplus credits on every down channel of the given clusters of every socket, one a cycle
  task automatic surplus_everywhere(int first_cluster, int cycles);
    for (int s = 0; s < SOCKETS; s++)
      for (int c = first_cluster; c < CLUSTERS; c++) begin
        model_call(s, c, CALL_SURPLUS, DOWN_SNP, '0, cycles);
        model_call(s, c, CALL_SURPLUS, DOWN_RSP, '0, cycles);
        model_call(s, c, CALL_SURPLUS, DOWN_DAT, '0, cycles);
        storm_expected[s][ERR_PROTOCOL] += 3 * cycles;
      end
  endtask

  // Errors of several classes from every slice, port and link of the four bridges at once. Array
  // errors wait in three slices of each socket, all in one set index and two of each correctable
  // class, until the scrubber starts. Then cores of clusters 0 and 1 write back lines with a
  // poisoned beat while clusters 2 and 3 return surplus credits on all three down channels and
  // every link corrupts flits. Each COUNT must equal the errors made, and PROTOCOL must stop at its
  // maximum.
  task automatic error_storm();
    longint drops_in[SOCKETS];
    longint crc_in[SOCKETS];
    longint drops_out[SOCKETS];
    longint start;
    int logged;
    string problem = "";
    bit [31:0] status;
    bit [31:0] info;
    line_t line;

    u_env.allowed_classes[ERR_SF_CE] = 1'b1;
    u_env.allowed_classes[ERR_SF_UE] = 1'b1;
    u_env.allowed_classes[ERR_DIR_CE] = 1'b1;
    u_env.allowed_classes[ERR_DIR_UE] = 1'b1;
    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.allowed_classes[ERR_PROTOCOL] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.scrub = 0;
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    foreach (storm_expected[s, n]) storm_expected[s][n] = 0;
    storm_poisoned.delete();
    u_env.start_system();
    u_env.start_log();

    // array errors, one armed at a time in the whole system
    for (int s = 0; s < SOCKETS; s++) begin
      storm_array_error(s, 1'b0, 1'b0, 0, 0, 0);
      storm_array_error(s, 1'b0, 1'b0, 1, 1, 1);
      storm_array_error(s, 1'b0, 1'b1, 2, 0, 2);
      storm_array_error(s, 1'b1, 1'b0, 0, 0, 3);
      storm_array_error(s, 1'b1, 1'b0, 1, 1, 4);
      storm_array_error(s, 1'b1, 1'b1, 2, 0, 5);
    end

    // dirty lines of other homes, each with one beat lost
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < 2; c++)
        for (int k = 0; k < STORM_WRITERS; k++) begin
          line = home_line((s + 1 + k % 3) % SOCKETS, 2500 + 16 * s + 8 * c + k);
          u_env.st(s, c, k, line);
          storm_poisoned.push_back(line);
        end
    u_env.wait_idle();
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < 2; c++)
        for (int k = 0; k < STORM_WRITERS; k++) begin
          line = home_line((s + 1 + k % 3) % SOCKETS, 2500 + 16 * s + 8 * c + k);
          model_call(s, c, CALL_POISON, k, line, k % 2 == 0 ? 2'b01 : 2'b10);
          storm_expected[s][ERR_POISON]++;
          storm_expected[home_of(line)][ERR_POISON]++;
        end
    u_env.step(4);

    // the storm
    start = u_env.cycle_now();
    for (int s = 0; s < SOCKETS; s++) begin
      drops_in[s] = -received_drops(s);
      crc_in[s] = -received_bad_crc(s);
      drops_out[s] = -sent_drops(s);
    end
    set_corruption(CORRUPT_ONE_IN);
    for (int s = 0; s < SOCKETS; s++)
      for (int c = 0; c < 2; c++)
        for (int k = 0; k < STORM_WRITERS; k++)
          u_env.ev(s, c, k, home_line((s + 1 + k % 3) % SOCKETS, 2500 + 16 * s + 8 * c + k));
    surplus_everywhere(2, STORM_SURPLUS_CYCLES);
    for (int s = 0; s < SOCKETS; s++) u_env.apb_write(s, REG_SCRUB, 1);
    u_env.step(STORM_CORRUPT_CYCLES);
    set_corruption(0);
    u_env.step(STORM_SETTLE_CYCLES);
    u_env.wait_idle();
    for (int s = 0; s < SOCKETS; s++) begin
      drops_in[s] += received_drops(s);
      crc_in[s] += received_bad_crc(s);
      drops_out[s] += sent_drops(s);
      check_replay_log(s, drops_in[s], crc_in[s], drops_out[s], u_env.cycle_now() - start, 0,
                       logged);
    end

    // every count against the errors made
    for (int s = 0; s < SOCKETS; s++) begin
      for (int n = 0; n < CLASSES; n++)
      if (n != ERR_LINK_REPLAY)
        expect_class_count(s, n, storm_expected[s][n], "after the storm", problem);
      log_first(s, ERR_POISON, line, info);
      if (!storm_line(line) || info[INFO_DETAIL_LO+:2] == 0 || info[INFO_DETAIL_LO+:2] == 3)
        if (problem == "")
          problem = $sformatf(
              "socket %0d POISON records line %h with info %h, expected a written-back line from a cluster or a link",
              s,
              line,
              info
          );
      u_env.apb_read(s, REG_IRQ_STATUS, status);
      for (int n = 0; n < CLASSES; n++)
      if (n != ERR_LINK_REPLAY && status[n] != (storm_expected[s][n] != 0) && problem == "")
        problem = $sformatf(
            "socket %0d IRQ_STATUS %h, class %s was logged %0d times",
            s,
            status,
            class_name(
                n
            ),
            storm_expected[s][n]
        );
    end
    $display("MEASURED error_storm_protocol %0d per socket", storm_expected[0][ERR_PROTOCOL]);

    // PROTOCOL stops at its maximum
    u_env.step(64);
    surplus_everywhere(0, STORM_SATURATE_CYCLES);
    u_env.step(STORM_SATURATE_CYCLES + 200);
    u_env.wait_idle();
    for (int s = 0; s < SOCKETS; s++) begin
      $display("socket %0d PROTOCOL errors made %0d", s, storm_expected[s][ERR_PROTOCOL]);
      expect_class_count(s, ERR_PROTOCOL, COUNT_MAX, "after surplus credits past the maximum",
                         problem);
    end
    if (problem != "") fail(problem);
    if (ras_replay_problem != "") fail(ras_replay_problem);
    u_env.finish_test();
  endtask

  localparam int MEM_LINES = 24;
  localparam int ALWAYS = 1000000;

  task automatic set_memory_errors(int read_rate, int write_rate);
    for (int s = 0; s < SOCKETS; s++)
      for (int p = 0; p < PORTS; p++) begin
        memory_error_rate[s][p][0] = read_rate;
        memory_error_rate[s][p][1] = write_rate;
      end
    u_env.step(2);
  endtask

  function automatic longint memory_error_total(int s, int kind);
    longint total = 0;
    for (int p = 0; p < PORTS; p++) total += memory_errors[s][p][kind];
    return total;
  endfunction

  // the i-th dirty line of another home that socket s writes back
  function automatic line_t written_line(int s, int i);
    return home_line((s + 1 + i % 3) % SOCKETS, 2800 + 32 * s + i);
  endfunction

  // MEM of one socket against the error responses its memory gave, with the first error's place
  task automatic expect_memory_log(int s, longint expected, int detail, line_t lines[$],
                                   string what);
    line_t logged;
    bit [31:0] info;
    int count;
    bit [1:0] slice;
    bit known = 1'b0;
    u_env.log_count(s, ERR_MEM, count);
    log_first(s, ERR_MEM, logged, info);
    foreach (lines[index]) known |= logged == lines[index];
    $display("%0d: socket %0d MEM COUNT %0d, expected %0d %s, line %h, info %h", u_env.cycle_now(),
             s, count, expected, what, logged, info);
    if (longint'(count) != expected)
      fail($sformatf(
           "socket %0d MEM COUNT is %0d %s, memory gave %0d error responses",
           s,
           count,
           what,
           expected
           ));
    slice = slice_of(logged);
    if (!known || int'(info[INFO_DETAIL_LO+:2]) != detail || info[INFO_SLICE_LO+:2] != slice ||
        info[28] != slice[0])
      fail($sformatf(
           "socket %0d MEM %s records line %h with info %h, expected one of the lines, DETAIL %0d and its slice and port",
           s,
           what,
           logged,
           info,
           detail
           ));
    u_env.apb_write(s, reg_log_status(ERR_MEM), 32'h1);
  endtask

  // Every home answers every write with SLVERR while the other sockets write back lines in all
  // slices at once, and then every read beat with an error. MEM counts each write response and
  // each read beat.
  task automatic mem_error_count();
    line_t written[SOCKETS][$];
    line_t read[SOCKETS][$];
    longint earlier[SOCKETS];

    u_env.allowed_classes[ERR_MEM] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.all_memory_knob(MEM_ALLOW_ERRORS, 1);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();
    u_env.start_log();
    for (int s = 0; s < SOCKETS; s++)
      for (int i = 0; i < MEM_LINES; i++) begin
        line_t line = written_line(s, i);
        u_env.st(s, i % CLUSTERS, (i / CLUSTERS) % CORES, line);
        written[home_of(line)].push_back(line);
      end
    u_env.wait_idle();

    // write responses
    for (int s = 0; s < SOCKETS; s++) earlier[s] = memory_error_total(s, 1);
    set_memory_errors(0, ALWAYS);
    for (int s = 0; s < SOCKETS; s++)
      for (int i = 0; i < MEM_LINES; i++)
        u_env.ev(s, i % CLUSTERS, (i / CLUSTERS) % CORES, written_line(s, i));
    u_env.wait_idle();
    set_memory_errors(0, 0);
    for (int s = 0; s < SOCKETS; s++)
      expect_memory_log(s, memory_error_total(s, 1) - earlier[s], 1, written[s],
                        "after the writebacks");

    // read beats
    for (int s = 0; s < SOCKETS; s++) earlier[s] = memory_error_total(s, 0);
    set_memory_errors(ALWAYS, 0);
    for (int s = 0; s < SOCKETS; s++)
      for (int i = 0; i < MEM_LINES; i++) begin
        line_t line = home_line((s + 1 + i % 3) % SOCKETS, 2900 + 32 * s + i);
        u_env.ld(s, i % CLUSTERS, (i / CLUSTERS) % CORES, line);
        read[home_of(line)].push_back(line);
      end
    u_env.wait_idle();
    set_memory_errors(0, 0);
    for (int s = 0; s < SOCKETS; s++)
      expect_memory_log(s, 2 * (memory_error_total(s, 0) - earlier[s]), 0, read[s],
                        "after the reads");
    u_env.finish_test();
  endtask
