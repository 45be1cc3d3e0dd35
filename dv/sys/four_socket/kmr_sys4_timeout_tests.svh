  // socket and request timeouts against both expiry bounds of Kenmare-SCB Interface, section
  // Timeouts
  localparam int TIMEOUT_NEAR = 0;
  localparam int TIMEOUT_FAR = 1;
  localparam longint TIMEOUT_SPREAD = 512;
  localparam longint TIMEOUT_SEEN_SLACK = 16;
  localparam int TIMEOUT_REPLAY = 2048;
  localparam int TIMEOUT_RETRAIN = 4096;
  localparam int TIMEOUT_HOLD_UNITS = 13;
  localparam int TIMEOUT_FAR_REQUEST = 1_000_000;
  localparam int TIMEOUT_FAR_SNOOP = 990_000;

  typedef enum int {
    EXPIRE_SNOOP,
    EXPIRE_READ,
    EXPIRE_WRITEBACK
  } expire_e;

  // first link message of one op from one socket to another for a line, as delivered, or -1
  function automatic longint link_delivered(int from_socket, int to_socket, int op, line_t line,
                                            longint since);
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      if (!entry.data && entry.from_socket == from_socket && entry.to_socket == to_socket &&
          entry.op == op && entry.line == line && entry.cycle >= since)
        return entry.cycle;
    end
    return -1;
  endfunction

  function automatic longint request_since(int s, int c, int k, line_t line, longint since);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.core == k && entry.channel == CH_REQ &&
          entry.line == line && entry.cycle >= since)
        return entry.cycle;
    end
    return -1;
  endfunction

  // Polls CONTAIN_LINK of one link. The register is read at some cycle between the issue and the
  // end of each access, so the containment shows after the issue of the last clear read and no
  // later than the end of the first read that shows it.
  task automatic watch_link_containment(int s, int link, longint limit, output longint last_clear,
                                        output longint seen);
    bit [31:0] data;
    longint start = u_env.cycle_now();
    longint issued;
    last_clear = -1;
    forever begin
      issued = u_env.cycle_now();
      u_env.apb_read(s, REG_CONTAIN_LINK, data);
      if (data[CONTAIN_CONTAINED+link]) begin
        seen = u_env.cycle_now();
        return;
      end
      last_clear = issued;
      if (u_env.cycle_now() - start > limit)
        fail($sformatf("socket %0d did not contain link %0d within %0d cycles", s, link, limit));
    end
  endtask

  // Socket 0 waits on socket 1 while every flit from socket 1 to socket 0 is corrupted, so the
  // answer never arrives and the link, which retrains only after eight replay timeouts, stays up
  // until the timeout contains it. The socket level waits for a snoop answer at the home, the
  // request level for Data at the remote tracker or for WbGo at the writeback buffer. Socket 1
  // gets limits beyond the test, so that only socket 0 times out.
  task automatic timeout_bounds(expire_e which);
    localparam int GAP = `KMR_TIMEOUT_GAP;
    int near_link = u_env.link_toward(TIMEOUT_NEAR, TIMEOUT_FAR);
    int far_link = u_env.link_toward(TIMEOUT_FAR, TIMEOUT_NEAR);
    int pair = u_env.pair_of(TIMEOUT_NEAR, near_link);
    int from_far = u_env.side_of(TIMEOUT_FAR, far_link);
    line_t line;
    longint limit;
    int level;
    longint corrupted;
    longint requested;
    longint delivered;
    longint earliest;
    longint latest;
    longint last_clear;
    longint seen;
    longint silent_limit;
    longint far_down;
    int count;
    int beats;
    int errors;
    int poisoned;
    bit [31:0] info;
    bit [31:0] address_lo;
    bit [31:0] address_hi;

    u_env.hold_units = TIMEOUT_HOLD_UNITS;
    u_env.link_timeout = TIMEOUT_RETRAIN << 16 | TIMEOUT_REPLAY;
    u_env.to_core = GAP;
    u_env.to_snoop = 2 * GAP;
    u_env.to_req = 3 * GAP;
    u_env.allowed_classes[ERR_LINK_REPLAY] = 1'b1;
    u_env.allowed_classes[ERR_LINK_RETRAIN] = 1'b1;
    u_env.allowed_classes[ERR_LINK_DOWN] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    u_env.allowed_classes[ERR_TIMEOUT] = 1'b1;
    u_env.contain_link_allowed[TIMEOUT_NEAR] |= 3'(1 << near_link);
    u_env.contain_link_allowed[TIMEOUT_FAR] |= 3'(1 << far_link);
    u_env.hang_limit = 120000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    u_env.start_system();
    u_env.apb_write(TIMEOUT_FAR, REG_TO_REQ, TIMEOUT_FAR_REQUEST);
    u_env.apb_write(TIMEOUT_FAR, REG_TO_SNOOP, TIMEOUT_FAR_SNOOP);
    u_env.start_log();

    // setup, with the far socket holding the line dirty or the near core about to write it back
    case (which)
      EXPIRE_SNOOP: begin
        line = home_line(TIMEOUT_NEAR, 2400);
        u_env.st(TIMEOUT_FAR, 0, 0, line);
        limit = 2 * GAP;
        level = 1;
      end
      EXPIRE_READ: begin
        line  = home_line(TIMEOUT_FAR, 2401);
        limit = 3 * GAP;
        level = 2;
      end
      default: begin
        line = home_line(TIMEOUT_FAR, 2402);
        u_env.st(TIMEOUT_NEAR, 0, 0, line);
        limit = 3 * GAP;
        level = 2;
      end
    endcase
    u_env.wait_idle();

    // from here on nothing from the far socket reaches the near one
    link_lost[pair] = 1'b1;
    u_env.u_phy.set_corrupt_all(pair, from_far, 1'b1, 1'b0);
    u_env.step(16);
    corrupted = u_env.cycle_now();
    if (which == EXPIRE_WRITEBACK) u_env.ev(TIMEOUT_NEAR, 0, 0, line);
    else u_env.ld(TIMEOUT_NEAR, 0, 0, line);

    // The wait begins after the core's request and no later than the message that the answer
    // belongs to, which the far socket receives.
    delivered = -1;
    while (delivered < 0) begin
      u_env.step(1);
      case (which)
        EXPIRE_SNOOP: begin
          delivered = link_delivered(TIMEOUT_NEAR, TIMEOUT_FAR, LOP_SNP_SHARED, line, corrupted);
          if (delivered < 0)
            delivered = link_delivered(TIMEOUT_NEAR, TIMEOUT_FAR, LOP_SNP_UNIQUE, line, corrupted);
          if (delivered < 0)
            delivered = link_delivered(TIMEOUT_NEAR, TIMEOUT_FAR, LOP_SNP_INV, line, corrupted);
        end
        EXPIRE_READ: begin
          delivered = link_delivered(TIMEOUT_NEAR, TIMEOUT_FAR, LOP_RD_SHARED, line, corrupted);
          if (delivered < 0)
            delivered = link_delivered(TIMEOUT_NEAR, TIMEOUT_FAR, LOP_RD_UNIQUE, line, corrupted);
        end
        default:
        delivered = link_delivered(TIMEOUT_NEAR, TIMEOUT_FAR, LOP_WRITE_BACK, line, corrupted);
      endcase
      if (u_env.cycle_now() - corrupted > limit)
        fail($sformatf("socket 1 received no message for line %h that socket 0 waits on", line));
    end
    requested = request_since(TIMEOUT_NEAR, 0, 0, line, corrupted);
    if (requested < 0) fail($sformatf("core 0.0.0 sent no request for line %h", line));

    // The loss is declared once the message has crossed, because the home then holds a grant
    // for the near socket and may poison the line at its clean-up.
    u_env.check_ref(kmr_ref_lose_link(TIMEOUT_NEAR, TIMEOUT_FAR),
                    "loss of the link between sockets 0 and 1");
    watch_link_containment(TIMEOUT_NEAR, near_link, 4 * limit, last_clear, seen);
    earliest = requested + limit;
    latest   = delivered + limit + TIMEOUT_SPREAD + TIMEOUT_SEEN_SLACK;
    $display(
        "MEASURED timeout_level%0d_expiry %0d to %0d cycles after the message, limit %0d, request %0d cycles before the message",
        level, last_clear - delivered, seen - delivered, limit, delivered - requested);
    if (seen < earliest)
      fail($sformatf(
           "link %0d contained by cycle %0d, before the earliest expiry %0d (request at %0d plus %0d)",
           near_link,
           seen,
           earliest,
           requested,
           limit
           ));
    if (last_clear >= latest)
      fail($sformatf(
           "link %0d still not contained at cycle %0d, after the latest expiry %0d (message received at %0d plus %0d and %0d)",
           near_link,
           last_clear,
           latest,
           delivered,
           limit,
           TIMEOUT_SPREAD
           ));

    // what the timeout logs and contains
    u_env.expect_register(TIMEOUT_NEAR, REG_CONTAIN_LINK,
                          32'(1 << (CONTAIN_BY_TIMEOUT + near_link)),
                          32'(1 << (CONTAIN_BY_TIMEOUT + near_link)), "BY_TIMEOUT");
    expect_log_count(TIMEOUT_NEAR, ERR_TIMEOUT, 1, "for one lost answer");
    u_env.log_info(TIMEOUT_NEAR, ERR_TIMEOUT, info);
    u_env.apb_read(TIMEOUT_NEAR, reg_log_addr_lo(ERR_TIMEOUT), address_lo);
    u_env.apb_read(TIMEOUT_NEAR, reg_log_addr_hi(ERR_TIMEOUT), address_hi);
    if (info[INFO_DETAIL_LO+:2] != 2'(level) || info[INFO_LINK_LO+:2] != 2'(near_link))
      fail($sformatf("TIMEOUT info %h, expected level %0d and link %0d", info, level, near_link));
    if (line_t'({address_hi[7:0], address_lo}) != line)
      fail($sformatf("TIMEOUT names line %h, expected %h", {address_hi[7:0], address_lo}, line));
    expect_log_count(TIMEOUT_NEAR, ERR_CONTAIN, 1, "for one timeout");
    u_env.log_info(TIMEOUT_NEAR, ERR_CONTAIN, info);
    if (info[INFO_DETAIL_LO+:2] != 1 || info[INFO_LINK_LO+:2] != 2'(near_link))
      fail($sformatf("CONTAIN info %h, expected a link containment of link %0d", info, near_link));
    for (int s = 0; s < SOCKETS; s++) begin
      if (s == TIMEOUT_NEAR) continue;
      u_env.log_count(s, ERR_TIMEOUT, count);
      if (count != 0) fail($sformatf("socket %0d logged %0d timeouts, expected none", s, count));
    end

    // the partner hears nothing more and goes down by itself
    silent_limit = 18 * TIMEOUT_REPLAY + 2 * TIMEOUT_RETRAIN + TIMEOUT_SEEN_SLACK;
    u_env.wait_register(TIMEOUT_FAR, REG_STATUS, 32'h1 << (STATUS_LINK_DOWN + far_link),
                        32'h1 << (STATUS_LINK_DOWN + far_link),
                        silent_limit - (u_env.cycle_now() - seen), "partner link down");
    far_down = u_env.cycle_now();
    if (which != EXPIRE_WRITEBACK) begin
      u_env.wait_idle();
      u_env.fills_of(TIMEOUT_NEAR, 0, 0, line, beats, errors, poisoned);
      if (beats != 2 || errors != 2 || poisoned != 2)
        fail($sformatf(
             "core 0.0.0 got %0d beats, %0d with ERR and %0d poisoned for line %h, expected an error fill",
             beats,
             errors,
             poisoned,
             line
             ));
    end

    // both homes clean the lost socket out of their directories
    u_env.wait_cleanup(TIMEOUT_FAR, far_link, far_down, 1, "home cleanup at socket 1");
    u_env.wait_cleanup(TIMEOUT_NEAR, near_link, seen, 1, "home cleanup at socket 0");
    u_env.wait_idle();
    if (which == EXPIRE_WRITEBACK) begin
      u_env.log_count(TIMEOUT_NEAR, ERR_POISON, count);
      if (count == 0) fail("socket 0 dropped the written-back line and logged no lost data");
    end
    u_env.expect_socket_clear(TIMEOUT_NEAR, line, "after the containment");
    u_env.expect_socket_clear(TIMEOUT_FAR, line, "after the containment");
    u_env.finish_test();
  endtask

  task automatic timeout_test(string name);
    case (name)
      "timeout_snoop_bounds": timeout_bounds(EXPIRE_SNOOP);
      "timeout_read_bounds": timeout_bounds(EXPIRE_READ);
      "timeout_writeback_bounds": timeout_bounds(EXPIRE_WRITEBACK);
      default: fail($sformatf("unknown test '%s'", name));
    endcase
  endtask
