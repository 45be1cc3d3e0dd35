  // two array errors in one set, each logged exactly once
  localparam int SET_ERROR_ANSWER_DELAY = 900;
  localparam int SET_ERROR_READ_GAP = 150;
  localparam int SET_ERROR_ARM_LIMIT = 700;

  // Waits until the armed error has been written, which must happen within a limit.
  task automatic wait_injected(int s, longint limit, string what);
    bit [31:0] data;
    longint start = u_env.cycle_now();
    forever begin
      u_env.apb_read(s, REG_INJECT, data);
      if (!data[INJECT_ARM]) return;
      if (u_env.cycle_now() - start > limit) begin
        u_env.apb_write(s, REG_INJECT, 0);
        fail($sformatf(
             "socket %0d: %s changed no entry of the armed array within %0d cycles", s, what, limit
             ));
      end
      u_env.step(4);
    end
  endtask

  // whether a core has sent a snoop answer since a cycle
  function automatic bit snoop_answered(int s, int c, int k, longint since);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.core == k && entry.channel == CH_RSPU &&
          entry.cycle >= since &&
          (entry.op == OP_SNP_RESP || entry.op == OP_SNP_RESP_DATA || entry.op == OP_SNP_RESP_FWDED))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // COUNT of a class never exceeds the errors placed, and matches them once every read is done.
  task automatic expect_set_errors(int s, int class_index, int placed, bit settled, string when);
    int count;
    u_env.log_count(s, class_index, count);
    $display("%0d: socket %0d %s COUNT %0d %s, %0d errors placed", u_env.cycle_now(), s,
             class_name(class_index), count, when, placed);
    if (count > placed || (settled && count != placed))
      fail($sformatf(
           "socket %0d %s COUNT is %0d %s, expected %0d for %0d errors",
           s,
           class_name(
               class_index
           ),
           count,
           when,
           placed,
           placed
           ));
  endtask

  // Home 0 and sockets A, B and C behind its links 0, 1 and 2. Lines M, L, N and P share one
  // directory set. C owns M, and B's RdUnique of M waits 900 cycles for C's answer. Meanwhile A's
  // read writes L's entry with the first armed error, and B's transaction then writes M's entry with
  // the second, so that no read of the set comes between them. The reads of N, P and N again must
  // leave the count of the class at exactly 2, with the scrubber off.
  task automatic dir_two_in_set(bit double);
    localparam int HOME = 0;
    int slice = double ? 3 : 2;
    int set = double ? 'h07 : 'h16;
    int class_index = double ? ERR_DIR_UE : ERR_DIR_CE;
    int other_class = double ? ERR_DIR_CE : ERR_DIR_UE;
    int a = (HOME + 1) % SOCKETS;
    int b = (HOME + 2) % SOCKETS;
    int c = (HOME + 3) % SOCKETS;
    line_t m = dir_alias_line(HOME, slice, set, 0);
    line_t l = dir_alias_line(HOME, slice, set, 1);
    line_t n = dir_alias_line(HOME, slice, set, 2);
    line_t p = dir_alias_line(HOME, slice, set, 3);
    line_t used[$];
    longint start;

    u_env.allowed_classes[class_index] = 1'b1;
    u_env.scrub = 0;
    u_env.hang_limit = 40000;
    u_env.start_system();
    u_env.start_log();

    u_env.st(c, 0, 0, m);
    u_env.wait_idle();
    u_env.expect_state(c, 0, 0, m, CORE_M, "store of socket C");

    // C's core answers the home snoop late, so B's transaction stays open
    u_env.cluster_knob(c, 0, KNOB_SNOOP_DELAY_MIN, SET_ERROR_ANSWER_DELAY);
    u_env.cluster_knob(c, 0, KNOB_SNOOP_DELAY_MAX, SET_ERROR_ANSWER_DELAY);
    arm_error(HOME, 1'b1, double, m, 0);
    start = u_env.cycle_now();
    u_env.st(b, 0, 0, m);
    u_env.step(SET_ERROR_READ_GAP);
    u_env.ld(a, 0, 0, l);
    wait_injected(HOME, SET_ERROR_ARM_LIMIT, "the read of L by socket A");
    if (u_env.first_fill_cycle(b, 0, 0, m) >= 0)
      fail($sformatf(
           "setup: the RdUnique of socket %0d for line %h ended before the second error was armed",
           b,
           m
           ));
    arm_error(HOME, 1'b1, double, m, 0);
    u_env.wait_idle();
    expect_injected(HOME, "the end of the RdUnique of socket B");
    $display("%0d: RdUnique of line %h sent at cycle %0d, filled at %0d", u_env.cycle_now(), m,
             start, u_env.first_fill_cycle(b, 0, 0, m));
    u_env.cluster_knob(c, 0, KNOB_SNOOP_DELAY_MIN, 0);
    u_env.cluster_knob(c, 0, KNOB_SNOOP_DELAY_MAX, 3);
    expect_set_errors(HOME, class_index, 2, 1'b0, "before any read of the set");

    // three reads of the set
    u_env.ld(a, 0, 1, n);
    u_env.wait_idle();
    expect_set_errors(HOME, class_index, 2, 1'b0, "after the read of N");
    u_env.ld(b, 0, 1, p);
    u_env.wait_idle();
    expect_set_errors(HOME, class_index, 2, 1'b1, "after the read of P");
    u_env.ld(c, 0, 1, n);
    u_env.wait_idle();
    expect_set_errors(HOME, class_index, 2, 1'b1, "after the second read of N");
    expect_log_count(HOME, other_class, 0, "for errors of the other kind");
    for (int s = 0; s < SOCKETS; s++)
      if (s != HOME) expect_log_count(s, class_index, 0, "in a socket without errors");
    u_env.check_inclusion("after the reads of the set");

    used.push_back(m);
    used.push_back(l);
    used.push_back(n);
    used.push_back(p);
    u_env.coherence_sweep(used, HOME, 3, 7);
    expect_set_errors(HOME, class_index, 2, 1'b1, "after the coherence sweep");
    u_env.finish_test();
  endtask

  // Socket 0 holds W in cluster 1 and X in cluster 0, both in one snoop filter set index of one
  // slice. A home snoop of W waits 900 cycles for cluster 1's answer. Meanwhile a forward of X writes
  // cluster 0's set with the first armed error, and the answer for W then writes cluster 1's set
  // with the second. The next lookup of the set reads both errors, and later lookups must leave the
  // count of the class at exactly 2, with the scrubber off.
  task automatic sf_two_clusters(bit double);
    localparam int HOME = 1;
    int slice = double ? 1 : 2;
    int set = double ? 9 : 6;
    int class_index = double ? ERR_SF_UE : ERR_SF_CE;
    int other_class = double ? ERR_SF_CE : ERR_SF_UE;
    line_t w = sf_alias_line(HOME, slice, set, 0);
    line_t x = sf_alias_line(HOME, slice, set, 1);
    line_t first_finder = sf_alias_line(HOME, slice, set, 2);
    line_t second_finder = sf_alias_line(HOME, slice, set, 3);
    line_t used[$];
    longint start;

    u_env.allowed_classes[class_index] = 1'b1;
    u_env.scrub = 0;
    u_env.hang_limit = 40000;
    u_env.start_system();
    u_env.start_log();

    u_env.ld(0, 1, 0, w);
    u_env.ld(0, 0, 0, x);
    u_env.wait_idle();

    // cluster 1 answers the home snoop late
    u_env.cluster_knob(0, 1, KNOB_SNOOP_DELAY_MIN, SET_ERROR_ANSWER_DELAY);
    u_env.cluster_knob(0, 1, KNOB_SNOOP_DELAY_MAX, SET_ERROR_ANSWER_DELAY);
    start = u_env.cycle_now();
    u_env.st(2, 0, 0, w);
    u_env.step(SET_ERROR_READ_GAP);
    arm_error(0, 1'b0, double, x, 0);
    u_env.ld(0, 0, 1, x);
    wait_injected(0, SET_ERROR_ARM_LIMIT, "the forward of X in cluster 0");
    if (snoop_answered(0, 1, 0, start))
      fail($sformatf(
           "setup: core 0.1.0 answered the snoop of line %h before the second error was armed", w));
    arm_error(0, 1'b0, double, w, 1);
    u_env.wait_idle();
    expect_injected(0, "the answer of cluster 1 for W");
    u_env.expect_only(2, 0, 0, w, "store of socket 2");
    u_env.cluster_knob(0, 1, KNOB_SNOOP_DELAY_MIN, 0);
    u_env.cluster_knob(0, 1, KNOB_SNOOP_DELAY_MAX, 3);
    expect_set_errors(0, class_index, 2, 1'b0, "before any lookup of the set");

    // one lookup reads both clusters' sets, then two more lookups
    u_env.ld(0, 2, 0, first_finder);
    u_env.wait_idle();
    expect_set_errors(0, class_index, 2, 1'b1, "after the first lookup of the set");
    u_env.ld(0, 3, 0, second_finder);
    u_env.wait_idle();
    expect_set_errors(0, class_index, 2, 1'b1, "after the second lookup of the set");
    u_env.ld(0, 2, 1, x);
    u_env.wait_idle();
    expect_set_errors(0, class_index, 2, 1'b1, "after the third lookup of the set");
    expect_log_count(0, other_class, 0, "for errors of the other kind");
    for (int s = 1; s < SOCKETS; s++)
      expect_log_count(s, class_index, 0, "in a socket without errors");
    u_env.check_inclusion("after the lookups of the set");

    used.push_back(w);
    used.push_back(x);
    used.push_back(first_finder);
    used.push_back(second_finder);
    u_env.coherence_sweep(used, 3, 3, 7);
    expect_set_errors(0, class_index, 2, 1'b1, "after the coherence sweep");
    u_env.finish_test();
  endtask

  task automatic set_error_test(string name);
    case (name)
      "dir_ce_two_in_set": dir_two_in_set(1'b0);
      "dir_ue_two_in_set": dir_two_in_set(1'b1);
      "sf_ce_two_clusters": sf_two_clusters(1'b0);
      "sf_ue_two_clusters": sf_two_clusters(1'b1);
      default: fail($sformatf("unknown test '%s'", name));
    endcase
  endtask
