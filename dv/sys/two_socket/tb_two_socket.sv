`include "kmr_defs.vh"

module tb_two_socket
  import kmr_sys_pkg::*;
  import kmr_ref_pkg::*;
;

  localparam longint FORWARD_LIMIT = 14;

  kmr_sys_env #(.SOCKETS(2)) u_env ();

  function automatic line_t home_line(int s, int index);
    return u_env.home_line(s, index);
  endfunction

  function automatic void fail(string text);
    u_env.fail(text);
  endfunction

  // link messages of one transaction, found by line and then by tag
  function automatic bit find_link(int from_socket, int to_socket, int op, line_t line,
                                   output link_event_t found);
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      if (!entry.data && entry.from_socket == from_socket && entry.to_socket == to_socket &&
          entry.op == op && entry.line == line) begin
        found = entry;
        return 1'b1;
      end
    end
    found = '{default: 0};
    return 1'b0;
  endfunction

  // responses found by their tags
  function automatic bit find_response(int from_socket, int to_socket, int op, int tag, int src_tag,
                                       output link_event_t found);
    foreach (link_log[index]) begin
      link_event_t entry = link_log[index];
      if (!entry.data && entry.from_socket == from_socket && entry.to_socket == to_socket &&
          entry.op == op && (tag < 0 || entry.tag == tag) &&
          (src_tag < 0 || entry.src_tag == src_tag)) begin
        found = entry;
        return 1'b1;
      end
    end
    found = '{default: 0};
    return 1'b0;
  endfunction

  // a clean two-beat fill of one core in the given state
  function automatic void expect_fill(int s, int c, int k, line_t line, int state, string what);
    int beats = 0;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket != s || entry.cluster != c || entry.channel != CH_DATD || entry.core != k ||
          entry.line != line)
        continue;
      beats++;
      if (entry.state != state || entry.error || entry.poison)
        fail($sformatf(
             "%s: fill beat to core %0d.%0d.%0d for line %h has state %s, ERR %0d, poison %0d, expected a clean %s",
             what,
             s,
             c,
             k,
             line,
             state_name(
                 entry.state
             ),
             entry.error,
             entry.poison,
             state_name(
                 state
             )
             ));
    end
    if (beats != 2)
      fail($sformatf(
           "%s: core %0d.%0d.%0d received %0d fill beats for line %h, expected 2",
           what,
           s,
           c,
           k,
           beats,
           line
           ));
  endfunction

  // the cycle of the first port event that matches, or -1
  function automatic longint first_port(int s, int c, int channel, int op, line_t line, int core);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == channel && entry.op == op &&
          entry.line == line && entry.core == core)
        return entry.cycle;
    end
    return -1;
  endfunction

  // the cycle at which the core answered the snoop it received for the line, or -1
  function automatic longint snoop_answer(int s, int c, int k, line_t line);
    int snpid = -1;
    longint sent = -1;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == CH_SNP && entry.core == k &&
          entry.line == line) begin
        snpid = entry.id;
        sent  = entry.cycle;
      end
    end
    if (snpid < 0) return -1;
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.socket == s && entry.cluster == c && entry.channel == CH_RSPU && entry.core == k &&
          entry.id == snpid && entry.cycle >= sent && entry.op <= OP_SNP_RESP_FWDED)
        return entry.cycle;
    end
    return -1;
  endfunction

  function automatic longint memory_reads(int s);
    return memory_status[s][0].reads + memory_status[s][1].reads;
  endfunction

  function automatic longint memory_writes(int s);
    return memory_status[s][0].writes + memory_status[s][1].writes;
  endfunction

  // Make cluster c of socket s hold back its SNP credits and spend the one it has left, so that
  // the bridge has none for it. The cluster runs with one SNP credit.
  task automatic starve_snoop_credit(int s, int c, line_t spare);
    u_env.ld(s, c, 7, spare);
    u_env.wait_idle();
    u_env.cluster_knob(s, c, KNOB_SNOOP_CREDIT_HOLD, 1);
    u_env.start_log();
    u_env.ld(s, (c + 1) % CLUSTERS, 7, spare);
    u_env.wait_idle();
    if (u_env.port_count(s, c, CH_SNP, OP_SNP_SHARED, spare, 7) != 1)
      fail($sformatf(
           "the snoop meant to spend the SNP credit of cluster %0d.%0d did not go there", s, c));
  endtask

  // tests

  // one ReadShared from socket 0 to a line of socket 1, end to end
  task automatic read_remote();
    line_t line = home_line(1, 100);
    longint reads[2];
    link_event_t request;
    link_event_t ack;
    int home_tag;
    int beats;

    u_env.start_system();
    u_env.st(1, 0, 0, line);
    u_env.wait_idle();
    u_env.ev(1, 0, 0, line);
    u_env.wait_idle();
    if (kmr_ref_latest(longint'(line)) != 1) fail("the store before the remote read was not made");
    reads[0] = memory_reads(0);
    reads[1] = memory_reads(1);

    u_env.start_log();
    u_env.ld(0, 0, 0, line);
    u_env.wait_idle();
    u_env.expect_state(0, 0, 0, line, CORE_E, "remote read of an uncached line");
    u_env.expect_only(0, 0, 0, line, "remote read of an uncached line");
    expect_fill(0, 0, 0, line, CORE_E, "remote read");
    if (memory_reads(1) != reads[1] + 1 || memory_reads(0) != reads[0])
      fail($sformatf(
           "the remote read made %0d reads at the home and %0d at the requester",
           memory_reads(
               1
           ) - reads[1],
           memory_reads(
               0
           ) - reads[0]
           ));

    // the link transaction: RdShared, two beats of Data granting O, CompAck
    if (!find_link(0, 1, LOP_RD_SHARED, line, request)) fail("no RdShared crossed the link");
    if (u_env.link_count(0, 1, LOP_RD_SHARED, line) != 1) fail("more than one RdShared was sent");
    beats = 0;
    home_tag = -1;
    foreach (link_log[index]) begin
      if (link_log[index].data && link_log[index].from_socket == 1 &&
          link_log[index].op == LOP_DATA && link_log[index].tag == request.src_tag) begin
        beats++;
        if (link_log[index].state != LST_O || link_log[index].error || link_log[index].poison)
          fail($sformatf(
               "Data beat grants state %0d with ERR %0d poison %0d, expected O",
               link_log[index].state,
               link_log[index].error,
               link_log[index].poison
               ));
        home_tag = link_log[index].src_tag;
      end
    end
    if (beats != 2) fail($sformatf("%0d Data beats answered the RdShared, expected 2", beats));
    if (!find_response(0, 1, LOP_COMP_ACK, home_tag, request.src_tag, ack))
      fail("no CompAck naming the home entry and the requester entry went back to the home");
    if (ack.line != line)
      fail($sformatf("the CompAck carries line %h, expected %h", ack.line, line));
    if (u_env.port_count(0, 0, CH_RSPU, OP_COMP_ACK, '0, 0) != 1)
      fail("the core did not send one CompAck for its fill");
    u_env.finish_test();
  endtask

  // idle forwards inside a cluster, request on the REQ wire to snoop on the SNP wire
  task automatic intra_cluster_forward();
    line_t lines[4];
    int holders[4][3];
    int requesters[4][3];
    bit unique_op[4];
    longint worst = 0;
    longint latency;

    lines[0] = home_line(0, 200);
    holders[0] = '{0, 0, 0};
    requesters[0] = '{0, 0, 1};
    unique_op[0] = 1'b0;
    lines[1] = home_line(0, 201);
    holders[1] = '{0, 1, 0};
    requesters[1] = '{0, 1, 2};
    unique_op[1] = 1'b1;
    lines[2] = home_line(1, 202);
    holders[2] = '{0, 2, 0};
    requesters[2] = '{0, 2, 3};
    unique_op[2] = 1'b0;
    lines[3] = home_line(1, 203);
    holders[3] = '{1, 3, 0};
    requesters[3] = '{1, 3, 1};
    unique_op[3] = 1'b1;

    u_env.start_system();
    for (int i = 0; i < 4; i++) begin
      u_env.ld(holders[i][0], holders[i][1], holders[i][2], lines[i]);
      u_env.wait_idle();
      u_env.expect_state(holders[i][0], holders[i][1], holders[i][2], lines[i], CORE_E,
                         "forward setup");
      u_env.step(200);
      u_env.start_log();
      if (unique_op[i]) u_env.st(requesters[i][0], requesters[i][1], requesters[i][2], lines[i]);
      else u_env.ld(requesters[i][0], requesters[i][1], requesters[i][2], lines[i]);
      u_env.wait_idle();
      if (forward_samples.size() != 1 ||
          forward_samples[0].op != (unique_op[i] ? OP_SNP_FWD_UNIQUE : OP_SNP_FWD_SHARED) ||
          forward_samples[0].line != lines[i])
        fail($sformatf(
             "%s of line %h by core %0d.%0d.%0d produced %0d forwarding snoops",
             unique_op[i] ? "ReadUnique" : "ReadShared",
             lines[i],
             requesters[i][0],
             requesters[i][1],
             requesters[i][2],
             forward_samples.size()
             ));
      latency = forward_samples[0].snoop_cycle - forward_samples[0].request_cycle;
      $display("forward %0d (%s, line %h, socket %0d): %0d cycles", i,
               unique_op[i] ? "SnpFwdUnique" : "SnpFwdShared", lines[i], holders[i][0], latency);
      if (latency > worst) worst = latency;
      if (unique_op[i]) begin
        u_env.expect_state(requesters[i][0], requesters[i][1], requesters[i][2], lines[i], CORE_M,
                           "forwarded ReadUnique");
        u_env.expect_only(requesters[i][0], requesters[i][1], requesters[i][2], lines[i],
                          "forwarded ReadUnique");
      end else begin
        u_env.expect_state(requesters[i][0], requesters[i][1], requesters[i][2], lines[i], CORE_S,
                           "forwarded ReadShared");
        u_env.expect_state(holders[i][0], holders[i][1], holders[i][2], lines[i], CORE_S,
                           "forwarded ReadShared");
      end
    end
    $display("MEASURED forward_latency %0d", worst);
    if (worst > FORWARD_LIMIT)
      fail($sformatf(
           "idle intra-cluster forward took %0d cycles, the specification's limit is %0d",
           worst,
           FORWARD_LIMIT
           ));
    u_env.finish_test();
  endtask

  // reads served by another cluster of the socket, dirty and clean
  task automatic cross_cluster_read();
    u_env.start_system();
    for (int home = 0; home < 2; home++) begin
      line_t dirty = home_line(home, 300);
      line_t clean = home_line(home, 310);

      u_env.st(0, 0, 0, dirty);
      u_env.wait_idle();
      u_env.start_log();
      u_env.ld(0, 2, 0, dirty);
      u_env.wait_idle();
      u_env.expect_state(0, 2, 0, dirty, CORE_M, "read of another cluster's dirty line");
      u_env.expect_only(0, 2, 0, dirty, "read of another cluster's dirty line");
      if (u_env.port_count(0, 0, CH_SNP, OP_SNP_SHARED, dirty, 0) != 1)
        fail("the dirty holder did not receive exactly one SnpShared");
      expect_fill(0, 2, 0, dirty, CORE_M, "read of another cluster's dirty line");
      if (u_env.link_count(
              0, 1, LOP_RD_SHARED, dirty
          ) + u_env.link_count(
              0, 1, LOP_RD_UNIQUE, dirty
          ) != 0)
        fail("a read served inside the socket went to the home");

      u_env.ld(0, 1, 0, clean);
      u_env.wait_idle();
      u_env.start_log();
      u_env.ld(0, 3, 5, clean);
      u_env.wait_idle();
      u_env.expect_state(0, 1, 0, clean, CORE_S, "read of another cluster's clean line");
      u_env.expect_state(0, 3, 5, clean, CORE_S, "read of another cluster's clean line");
      if (u_env.port_count(0, 1, CH_SNP, OP_SNP_SHARED, clean, 0) != 1)
        fail("the clean holder did not receive exactly one SnpShared");
      expect_fill(0, 3, 5, clean, CORE_S, "read of another cluster's clean line");
    end
    u_env.finish_test();
  endtask

  // invalidations at cluster and socket level, with the upgrade of a line held shared
  task automatic read_unique_invalidate();
    line_t remote = home_line(1, 400);
    line_t local_line = home_line(0, 401);
    line_t home_owned = home_line(0, 402);
    link_event_t request;

    u_env.start_system();

    // socket 0 and socket 1 share a line of socket 1, then a core of socket 0 upgrades
    u_env.ld(0, 0, 0, remote);
    u_env.wait_idle();
    u_env.ld(0, 1, 0, remote);
    u_env.wait_idle();
    u_env.ld(1, 0, 0, remote);
    u_env.wait_idle();
    u_env.expect_state(0, 0, 0, remote, CORE_S, "sharing setup");
    u_env.expect_state(0, 1, 0, remote, CORE_S, "sharing setup");
    u_env.expect_state(1, 0, 0, remote, CORE_S, "sharing setup");
    u_env.start_log();
    u_env.st(0, 0, 0, remote);
    u_env.wait_idle();
    u_env.expect_state(0, 0, 0, remote, CORE_M, "upgrade from S");
    u_env.expect_only(0, 0, 0, remote, "upgrade from S");
    if (u_env.link_count(0, 1, LOP_RD_UNIQUE, remote) != 1)
      fail("the upgrade of a line held in S did not send one RdUnique");
    if (u_env.port_count(0, 1, CH_SNP, OP_SNP_INV, remote, 0) != 1)
      fail("the other local sharer did not receive one SnpInv");
    if (u_env.port_count(1, 0, CH_SNP, OP_SNP_INV, remote, 0) != 1)
      fail("the home's own sharer did not receive one SnpInv");
    expect_fill(0, 0, 0, remote, CORE_E, "upgrade from S");

    // sharers in three clusters of a socket in O, one in the requester's cluster
    u_env.ld(0, 0, 0, local_line);
    u_env.wait_idle();
    u_env.ld(0, 0, 1, local_line);
    u_env.wait_idle();
    u_env.ld(0, 1, 0, local_line);
    u_env.wait_idle();
    u_env.ld(0, 2, 0, local_line);
    u_env.wait_idle();
    u_env.start_log();
    u_env.st(0, 0, 2, local_line);
    u_env.wait_idle();
    u_env.expect_state(0, 0, 2, local_line, CORE_M, "ReadUnique with sharers in three clusters");
    u_env.expect_only(0, 0, 2, local_line, "ReadUnique with sharers in three clusters");
    if (u_env.port_count(0, 0, CH_SNP, OP_SNP_FWD_UNIQUE, local_line) != 1)
      fail("no single SnpFwdUnique to the sharer in the requester's cluster");
    if (u_env.port_count(
            0, 1, CH_SNP, OP_SNP_INV, local_line, 0
        ) != 1 || u_env.port_count(
            0, 2, CH_SNP, OP_SNP_INV, local_line, 0
        ) != 1)
      fail("the sharers of other clusters did not receive one SnpInv each");
    if (u_env.port_count(0, 0, CH_SNP, OP_SNP_INV, local_line) != 1)
      fail("the second sharer of the requester's cluster did not receive one SnpInv");

    // the owner is in another cluster only
    u_env.start_log();
    u_env.st(0, 3, 3, local_line);
    u_env.wait_idle();
    u_env.expect_state(0, 3, 3, local_line, CORE_M, "ReadUnique of another cluster's dirty line");
    u_env.expect_only(0, 3, 3, local_line, "ReadUnique of another cluster's dirty line");
    if (u_env.port_count(0, 0, CH_SNP, OP_SNP_UNIQUE, local_line, 2) != 1)
      fail("the dirty owner did not receive one SnpUnique");
    expect_fill(0, 3, 3, local_line, CORE_M, "ReadUnique of another cluster's dirty line");

    // a home line shared by a remote socket, upgraded at the home
    u_env.ld(1, 0, 0, home_owned);
    u_env.wait_idle();
    u_env.ld(1, 1, 0, home_owned);
    u_env.wait_idle();
    u_env.ld(0, 0, 0, home_owned);
    u_env.wait_idle();
    u_env.start_log();
    u_env.st(0, 1, 1, home_owned);
    u_env.wait_idle();
    u_env.expect_state(0, 1, 1, home_owned, CORE_M, "upgrade at the home");
    u_env.expect_only(0, 1, 1, home_owned, "upgrade at the home");
    if (!find_link(0, 1, LOP_SNP_INV, home_owned, request))
      fail("the home did not send SnpInv to the sharing socket");
    if (u_env.port_count(
            1, 0, CH_SNP, OP_SNP_INV, home_owned, 0
        ) != 1 || u_env.port_count(
            1, 1, CH_SNP, OP_SNP_INV, home_owned, 0
        ) != 1)
      fail("the sharing socket did not pass SnpInv to both holders");
    u_env.finish_test();
  endtask

  // WriteBack and Evict at core and socket level
  task automatic writeback_evict();
    line_t dirty_remote = home_line(1, 420);
    line_t clean_remote = home_line(1, 421);
    line_t shared_remote = home_line(1, 422);
    line_t dirty_local = home_line(0, 423);
    link_event_t message;
    longint writes;

    u_env.start_system();

    u_env.st(0, 0, 0, dirty_remote);
    u_env.wait_idle();
    writes = memory_writes(1);
    u_env.start_log();
    u_env.ev(0, 0, 0, dirty_remote);
    u_env.wait_idle();
    u_env.expect_only(-1, 0, 0, dirty_remote, "socket WriteBack");
    if (!find_link(0, 1, LOP_WRITE_BACK, dirty_remote, message))
      fail("the last dirty copy of a remote line left without a socket WriteBack");
    if (u_env.link_count(1, 0, LOP_WB_GO, dirty_remote, 1'b1) != 1)
      fail("no single WbGo came back");
    if (u_env.link_data_count(0, 1, LOP_WB_DATA) != 2)
      fail($sformatf(
           "%0d WbData beats crossed the link, expected 2", u_env.link_data_count(0, 1, LOP_WB_DATA)
           ));
    if (memory_writes(1) != writes + 1) fail("the home did not write the line to memory once");
    if (u_env.port_count(0, 0, CH_RSPD, OP_WB_GO, dirty_remote, 0) != 1)
      fail("the core did not receive one WbGo");

    u_env.ld(0, 0, 0, clean_remote);
    u_env.wait_idle();
    u_env.start_log();
    u_env.ev(0, 0, 0, clean_remote);
    u_env.wait_idle();
    if (u_env.link_count(0, 1, LOP_EVICT, clean_remote) != 1)
      fail("the last clean copy of a remote line left without one socket Evict");
    if (u_env.port_count(0, 0, CH_RSPD, OP_COMP, clean_remote, 0) != 1)
      fail("the core's Evict did not receive one Comp");

    u_env.ld(0, 0, 0, shared_remote);
    u_env.wait_idle();
    u_env.ld(0, 1, 0, shared_remote);
    u_env.wait_idle();
    u_env.start_log();
    u_env.ev(0, 0, 0, shared_remote);
    u_env.wait_idle();
    if (u_env.link_count(0, 1, LOP_EVICT, shared_remote) != 0)
      fail("the socket sent Evict while another of its cores kept the line");
    u_env.ev(0, 1, 0, shared_remote);
    u_env.wait_idle();
    if (u_env.link_count(0, 1, LOP_EVICT, shared_remote) != 1)
      fail("the last copy left without one socket Evict");

    u_env.st(0, 2, 0, dirty_local);
    u_env.wait_idle();
    writes = memory_writes(0);
    u_env.start_log();
    u_env.ev(0, 2, 0, dirty_local);
    u_env.wait_idle();
    if (memory_writes(0) != writes + 1) fail("the home's own WriteBack did not reach memory once");
    if (u_env.link_count(0, 1, LOP_WRITE_BACK, dirty_local) != 0)
      fail("a WriteBack of a home line crossed the link");

    // the other socket reads what went to memory
    u_env.ld(1, 0, 0, dirty_remote);
    u_env.ld(1, 0, 1, dirty_local);
    u_env.wait_idle();
    u_env.finish_test();
  endtask

  // home snoops to a socket that holds the line
  task automatic home_snoop();
    line_t dirty = home_line(1, 430);
    line_t clean_owned = home_line(1, 431);
    line_t single = home_line(1, 432);
    link_event_t message;
    longint writes;

    u_env.start_system();

    // SnpShared takes the dirty line home
    u_env.st(0, 0, 0, dirty);
    u_env.wait_idle();
    writes = memory_writes(1);
    u_env.start_log();
    u_env.ld(1, 0, 0, dirty);
    u_env.wait_idle();
    if (!find_link(1, 0, LOP_SNP_SHARED, dirty, message)) fail("the home sent no SnpShared");
    if (u_env.port_count(0, 0, CH_SNP, OP_SNP_SHARED, dirty, 0) != 1)
      fail("the owning socket did not pass SnpShared to its single holder");
    if (u_env.link_data_count(0, 1, LOP_SNP_RESP_DATA) != 2)
      fail("the owning socket did not answer with two SnpRespData beats");
    if (memory_writes(1) != writes + 1) fail("the home did not write the snooped data to memory");
    u_env.expect_state(1, 0, 0, dirty, CORE_E, "home read of a line owned elsewhere");
    u_env.expect_only(1, 0, 0, dirty, "home read of a line owned elsewhere");

    // SnpUnique to a socket holding the line clean in two clusters
    u_env.ld(0, 0, 0, clean_owned);
    u_env.wait_idle();
    u_env.ld(0, 2, 0, clean_owned);
    u_env.wait_idle();
    u_env.start_log();
    u_env.st(1, 1, 0, clean_owned);
    u_env.wait_idle();
    if (!find_link(1, 0, LOP_SNP_UNIQUE, clean_owned, message))
      fail("the home sent no SnpUnique to the owning socket");
    if (u_env.port_count(
            0, 0, CH_SNP, OP_SNP_INV, clean_owned, 0
        ) != 1 || u_env.port_count(
            0, 2, CH_SNP, OP_SNP_INV, clean_owned, 0
        ) != 1)
      fail("the owning socket did not pass SnpInv to both holders");
    u_env.expect_state(1, 1, 0, clean_owned, CORE_M, "home store of a line owned elsewhere");
    u_env.expect_only(1, 1, 0, clean_owned, "home store of a line owned elsewhere");

    // SnpShared to a single clean holder leaves S on both sides, then SnpInv takes it
    u_env.ld(0, 0, 0, single);
    u_env.wait_idle();
    u_env.start_log();
    u_env.ld(1, 0, 0, single);
    u_env.wait_idle();
    u_env.expect_state(0, 0, 0, single, CORE_S, "home read of a line held clean elsewhere");
    u_env.expect_state(1, 0, 0, single, CORE_S, "home read of a line held clean elsewhere");
    if (!find_response(0, 1, LOP_SNP_RESP, -1, -1, message) || message.state != LST_S)
      fail("the holding socket did not answer SnpResp with S");
    u_env.start_log();
    u_env.st(1, 0, 0, single);
    u_env.wait_idle();
    u_env.expect_state(1, 0, 0, single, CORE_M, "home upgrade");
    u_env.expect_only(1, 0, 0, single, "home upgrade");
    if (u_env.port_count(0, 0, CH_SNP, OP_SNP_INV, single, 0) != 1)
      fail("the sharing core did not receive one SnpInv");
    u_env.finish_test();
  endtask

  // a store, a read from another cluster, both evictions, then a read from the other socket
  task automatic read_after_store_cross_cluster();
    line_t line = home_line(1, 440);
    u_env.start_system();
    u_env.start_log();
    u_env.st(0, 0, 0, line);
    u_env.wait_idle();
    u_env.ld(0, 1, 0, line);
    u_env.wait_idle();
    u_env.expect_state(0, 1, 0, line, CORE_M, "read of a line stored in another cluster");
    u_env.expect_only(0, 1, 0, line, "read of a line stored in another cluster");
    u_env.ev(0, 0, 0, line);
    u_env.ev(0, 1, 0, line);
    u_env.wait_idle();
    if (u_env.link_count(
            0, 1, LOP_WRITE_BACK, line
        ) != 1 || u_env.link_count(
            0, 1, LOP_EVICT, line
        ) != 0)
      fail("the dirty line did not leave the socket as one WriteBack");
    u_env.ld(1, 2, 0, line);
    u_env.wait_idle();
    u_env.expect_state(1, 2, 0, line, CORE_E, "read at the home after the writeback");
    u_env.finish_test();
  endtask

  // the sole sharer of a line its socket owns upgrades with a dataless E grant
  task automatic upgrade_sole_sharer();
    u_env.start_system();
    for (int home = 0; home < 2; home++) begin
      line_t line = home_line(home, 410);
      int grants = 0;
      u_env.ld(0, 0, 0, line);
      u_env.wait_idle();
      u_env.ld(0, 1, 0, line);
      u_env.wait_idle();
      u_env.ev(0, 1, 0, line);
      u_env.wait_idle();
      u_env.expect_state(0, 0, 0, line, CORE_S, "sole sharer setup");
      u_env.expect_only(0, 0, 0, line, "sole sharer setup");
      u_env.start_log();
      u_env.st(0, 0, 0, line);
      u_env.wait_idle();
      u_env.expect_state(0, 0, 0, line, CORE_M, "upgrade of the sole sharer");
      foreach (port_log[index]) begin
        port_event_t entry = port_log[index];
        if (entry.channel == CH_RSPD && entry.socket == 0 && entry.cluster == 0 &&
            entry.op == OP_COMP && entry.line == line) begin
          grants++;
          if (entry.state != CORE_E || entry.error) fail("the dataless grant is not Comp with E");
        end
        if (entry.channel == CH_DATD && entry.line == line)
          fail("the upgrade was answered with data");
      end
      if (grants != 1) fail($sformatf("%0d dataless grants for the upgrade, expected 1", grants));
      if (u_env.link_count(0, 1, LOP_RD_UNIQUE, line) != 0)
        fail("the upgrade of a line the socket owns went to the home");
    end
    u_env.finish_test();
  endtask

  // forwards and fills in E or M wait until every invalidation is answered, here with the SNP
  // credits of the other cluster held back
  task automatic inval_before_forward();
    line_t  forwarded = home_line(0, 450);
    line_t  passed = home_line(0, 452);
    line_t  escalated = home_line(1, 454);
    longint answered;
    longint released;

    u_env.cluster_knob(0, 1, KNOB_SNP_CREDITS, 1);
    u_env.start_system();

    // holders in the requester's cluster and in cluster 1
    u_env.ld(0, 0, 0, forwarded);
    u_env.wait_idle();
    u_env.ld(0, 1, 0, forwarded);
    u_env.wait_idle();
    starve_snoop_credit(0, 1, home_line(0, 451));
    u_env.start_log();
    u_env.st(0, 0, 2, forwarded);
    u_env.step(600);
    if (u_env.port_count(0, 0, CH_SNP, OP_SNP_FWD_UNIQUE, forwarded) != 0)
      fail("SnpFwdUnique left before the SnpInv to the other cluster was answered");
    u_env.expect_state(0, 0, 2, forwarded, CORE_I, "ReadUnique waiting for an invalidation");
    u_env.cluster_knob(0, 1, KNOB_SNOOP_CREDIT_HOLD, 0);
    u_env.wait_idle();
    answered = snoop_answer(0, 1, 0, forwarded);
    released = first_port(0, 0, CH_SNP, OP_SNP_FWD_UNIQUE, forwarded, 0);
    if (released < 0) released = first_port(0, 0, CH_SNP, OP_SNP_FWD_UNIQUE, forwarded, 1);
    if (answered < 0 || released < 0 || released <= answered)
      fail($sformatf(
           "SnpFwdUnique at cycle %0d, the invalidation answered at cycle %0d", released, answered
           ));
    u_env.expect_state(0, 0, 2, forwarded, CORE_M, "ReadUnique after the invalidation");
    u_env.expect_only(0, 0, 2, forwarded, "ReadUnique after the invalidation");

    // holders in two other clusters, the data passes through the bridge
    u_env.ld(0, 1, 2, passed);
    u_env.wait_idle();
    u_env.ld(0, 2, 1, passed);
    u_env.wait_idle();
    starve_snoop_credit(0, 1, home_line(0, 453));
    u_env.start_log();
    u_env.st(0, 3, 0, passed);
    u_env.step(600);
    if (u_env.port_count(0, 3, CH_DATD, 0, passed) != 0)
      fail("the fill in E or M left before the cluster 1 holder answered");
    u_env.cluster_knob(0, 1, KNOB_SNOOP_CREDIT_HOLD, 0);
    u_env.wait_idle();
    answered = snoop_answer(0, 1, 2, passed);
    released = first_port(0, 3, CH_DATD, 0, passed, 0);
    if (answered < 0 || released < 0 || released <= answered)
      fail($sformatf(
           "fill at cycle %0d, the cluster 1 holder answered at cycle %0d", released, answered));
    u_env.expect_only(0, 3, 0, passed, "ReadUnique with holders in two other clusters");

    // an upgrade that escalates, with a local sharer in the starved cluster
    u_env.ld(1, 0, 0, escalated);
    u_env.wait_idle();
    u_env.ld(0, 0, 1, escalated);
    u_env.wait_idle();
    u_env.ld(0, 1, 4, escalated);
    u_env.wait_idle();
    starve_snoop_credit(0, 1, home_line(0, 455));
    u_env.start_log();
    u_env.st(0, 0, 1, escalated);
    u_env.step(600);
    if (u_env.port_count(0, 0, CH_DATD, 0, escalated) != 0)
      fail("the escalated upgrade was filled before the local sharer answered");
    u_env.cluster_knob(0, 1, KNOB_SNOOP_CREDIT_HOLD, 0);
    u_env.wait_idle();
    answered = snoop_answer(0, 1, 4, escalated);
    released = first_port(0, 0, CH_DATD, 0, escalated, 1);
    if (answered < 0 || released < 0 || released <= answered)
      fail($sformatf(
           "upgrade fill at cycle %0d, the local sharer answered at cycle %0d", released, answered
           ));
    u_env.expect_only(0, 0, 1, escalated, "escalated upgrade");
    u_env.finish_test();
  endtask

  // A dirty snoop filter eviction of the socket's last copy meets a home SnpUnique while the
  // remote tracker and writeback buffer of its slice are kept full by slow memory at the home.
  task automatic dirty_evict_vs_snoop_full();
    localparam int SLICE = 2;
    localparam int SET = 'h155;
    localparam int WAYS = `KMR_SF_WAYS;
    line_t victims[$];
    line_t extra  [$];
    line_t written[$];

    u_env.hang_limit = 60000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.start_system();
    for (int i = 0; i < WAYS + 4; i++) victims.push_back(sf_alias_line(1, SLICE, SET, i));
    for (int i = 0; i < 36; i++) written.push_back(spread_line(1, SLICE, 5000 + i));

    for (int i = 0; i < WAYS; i++) u_env.st(0, 0, i % CORES, victims[i]);
    foreach (written[i]) u_env.st(0, 1 + i % 3, i % CORES, written[i]);
    u_env.wait_idle();

    // slow memory at the home keeps its trackers and the requester's entries busy
    u_env.socket_memory_knob(1, MEM_READ_LATENCY, 1500);
    u_env.socket_memory_knob(1, MEM_WRITE_LATENCY, 400);
    for (int j = 0; j < 150; j++) begin
      extra.push_back(spread_line(1, SLICE, 6000 + j));
      u_env.ld(0, 1 + j % 3, (j / 3) % CORES, extra[j]);
    end
    u_env.step(60);
    foreach (written[i]) u_env.ev(0, 1 + i % 3, i % CORES, written[i]);
    u_env.step(60);

    // new lines into the full set, and home snoops for every possible victim
    for (int i = WAYS; i < WAYS + 4; i++) u_env.ld(0, 0, i % CORES, victims[i]);
    for (int i = 0; i < WAYS; i++) begin
      u_env.st(1, i % CLUSTERS, i % CORES, victims[i]);
      u_env.step(3);
    end
    u_env.wait_idle(400000);
    for (int i = 0; i < WAYS; i++) begin
      u_env.expect_state(1, i % CLUSTERS, i % CORES, victims[i], CORE_M, "home store of a victim");
      u_env.expect_only(1, i % CLUSTERS, i % CORES, victims[i], "home store of a victim");
    end
    u_env.socket_memory_knob(1, MEM_READ_LATENCY, 20);
    u_env.socket_memory_knob(1, MEM_WRITE_LATENCY, 20);
    u_env.coherence_sweep(victims, 0, 3, 7);
    u_env.finish_test();
  endtask

  // home snoops swept across the window between a core's WriteBack, its WbGo and its WbData
  task automatic snoop_in_wbgo_window();
    localparam int LINES = 64;
    localparam int EARLY = 16;
    line_t lines[LINES];
    u_env.start_system();
    for (int i = 0; i < LINES; i++) begin
      lines[i] = home_line(1, 500 + i);
      u_env.st(0, i % CLUSTERS, (i / CLUSTERS) % CORES, lines[i]);
    end
    u_env.wait_idle();
    for (int t = 0; t < LINES; t++) begin
      for (int i = 0; i < LINES; i++) begin
        int offset = i - EARLY;
        if ((offset < 0 ? -offset : 0) == t)
          u_env.ev(0, i % CLUSTERS, (i / CLUSTERS) % CORES, lines[i]);
        if ((offset > 0 ? offset : 0) == t)
          u_env.st(1, i % CLUSTERS, (i / CLUSTERS) % CORES, lines[i]);
      end
      u_env.step(1);
    end
    u_env.wait_idle();
    for (int i = 0; i < LINES; i++) begin
      u_env.expect_only(1, i % CLUSTERS, (i / CLUSTERS) % CORES, lines[i], "WbGo window race");
      u_env.ld(0, (i + 1) % CLUSTERS, 6, lines[i]);
    end
    u_env.wait_idle();
    u_env.finish_test();
  endtask

  // reads arrive at the home right behind writebacks while memory serves reads past pending writes
  task automatic writeback_then_read_slow_bresp();
    localparam int LINES = 32;
    line_t remote_written[LINES];
    line_t home_written  [LINES];
    for (int s = 0; s < 2; s++) begin
      u_env.socket_memory_knob(s, MEM_STALE_READS, 1);
      u_env.socket_memory_knob(s, MEM_WRITE_LATENCY, 300);
      u_env.socket_memory_knob(s, MEM_WRITE_JITTER, 0);
    end
    u_env.hang_limit = 40000;
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.start_system();
    for (int i = 0; i < LINES; i++) begin
      remote_written[i] = home_line(1, 600 + i);
      home_written[i]   = home_line(1, 640 + i);
      u_env.st(0, i % CLUSTERS, (i / CLUSTERS) % CORES, remote_written[i]);
      u_env.st(1, i % CLUSTERS, (i / CLUSTERS) % CORES, home_written[i]);
    end
    u_env.wait_idle();
    for (int i = 0; i < LINES; i++) begin
      u_env.ev(0, i % CLUSTERS, (i / CLUSTERS) % CORES, remote_written[i]);
      u_env.ev(1, i % CLUSTERS, (i / CLUSTERS) % CORES, home_written[i]);
    end
    for (int t = 0; t < LINES; t++) begin
      u_env.ld(1, t % CLUSTERS, 6, remote_written[t]);
      u_env.ld(0, t % CLUSTERS, 6, home_written[t]);
      u_env.step(1);
    end
    u_env.wait_idle();
    for (int i = 0; i < LINES; i++) begin
      u_env.ld(0, (i + 1) % CLUSTERS, 7, remote_written[i]);
      u_env.ld(1, (i + 1) % CLUSTERS, 7, home_written[i]);
    end
    u_env.wait_idle();
    u_env.finish_test();
  endtask

  // requests allocating in one full snoop filter set in consecutive cycles, and snoops one cycle
  // behind requests for the same line
  task automatic alias_set_back_to_back();
    localparam int SLICE = 1;
    localparam int SET = 'h2a5;
    localparam int WAYS = `KMR_SF_WAYS;
    line_t lines[$];
    u_env.start_system();
    for (int i = 0; i < WAYS + 36; i++) lines.push_back(sf_alias_line(1, SLICE, SET, i));

    for (int i = 0; i < WAYS; i++) u_env.ld(0, 0, i % CORES, lines[i]);
    u_env.wait_idle();

    // eight new lines into the full set from one cluster, and the other clusters into theirs
    for (int k = 0; k < CORES; k++) u_env.ld(0, 0, k, lines[WAYS+k]);
    for (int c = 1; c < CLUSTERS; c++)
      for (int k = 0; k < 6; k++) u_env.ld(0, c, k, lines[WAYS+8+6*(c-1)+k]);
    for (int i = 0; i < 8; i++) u_env.st(1, i % CLUSTERS, i / CLUSTERS, lines[i]);
    u_env.wait_idle();

    // a request and a snoop for the same line, offset by 0 to 7 cycles
    for (int i = 0; i < 8; i++) begin
      u_env.ld(0, 1, 6, lines[WAYS+28+i]);
      u_env.step(i);
      u_env.st(1, 2, 6, lines[WAYS+28+i]);
      u_env.wait_idle();
    end
    u_env.coherence_sweep(lines, 1, 3, 7);
    u_env.finish_test();
  endtask

  // fills and writebacks through both bridges together
  task automatic fill_writeback_throughput(int count);
    line_t  pool_0 [$];
    line_t  pool_1 [$];
    longint start;
    longint cycles;
    longint lines;

    u_env.all_clusters_knob(KNOB_ISSUE_PERCENT, 100);
    u_env.all_clusters_knob(KNOB_LOAD_PERCENT, 30);
    u_env.all_clusters_knob(KNOB_STORE_PERCENT, 60);
    u_env.all_clusters_knob(KNOB_CAPACITY, 8);
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 4000);
    u_env.start_system();
    for (int i = 0; i < 1024; i++) begin
      pool_0.push_back(spread_line(1, i % 4, 7000 + i));
      pool_1.push_back(spread_line(0, i % 4, 7000 + i));
    end
    lines = -(memory_reads(0) + memory_reads(1) + memory_writes(0) + memory_writes(1));
    start = u_env.cycle_now();
    for (int c = 0; c < CLUSTERS; c++) begin
      u_env.start_random(0, c, pool_0, count);
      u_env.start_random(1, c, pool_1, count);
    end
    u_env.wait_idle();
    cycles = u_env.cycle_now() - start;
    lines += memory_reads(0) + memory_reads(1) + memory_writes(0) + memory_writes(1);
    $display("MEASURED fill_writeback_lines_per_cycle %0.3f (%0d memory lines in %0d cycles)",
             real'(lines) / real'(cycles), lines, cycles);
    $display(
        "the specification states no limit for this figure, so the test checks only correctness");
    u_env.finish_test();
  endtask

  // every error fill is poisoned, grants nothing and is for a line of the lost socket
  function automatic void expect_errors_lost_only(string what);
    foreach (port_log[index]) begin
      port_event_t entry = port_log[index];
      if (entry.channel != CH_DATD || !entry.error) continue;
      if (!entry.poison || entry.state != CORE_I)
        fail($sformatf(
             "%s: error fill beat to core %0d.%0d.%0d for line %h at cycle %0d has poison %0d and state %s",
             what,
             entry.socket,
             entry.cluster,
             entry.core,
             entry.line,
             entry.cycle,
             entry.poison,
             state_name(
                 entry.state
             )
             ));
      if (home_of(entry.line) == entry.socket)
        fail($sformatf(
             "%s: core %0d.%0d.%0d got an error fill for line %h of its own home at cycle %0d",
             what,
             entry.socket,
             entry.cluster,
             entry.core,
             entry.line,
             entry.cycle
             ));
    end
  endfunction

  // The PHY end of socket 1 never trains, so neither link of the pair completes initialization.
  // Both bridges contain the link after the initialization limit, log it as a link gone down, fail
  // every read bound for the other socket with an error fill, serve their own home lines once the
  // home opens and clean the lost socket out of their directories after HOLD.
  task automatic link_init_limit();
    localparam longint INIT_LIMIT = 65536;
    localparam longint EARLY = INIT_LIMIT - 256;
    localparam longint LATE = INIT_LIMIT + 2000;
    localparam longint HOLD_CYCLES = 8 * 4096;
    localparam longint AT_ONCE = 4000;
    line_t remote[2][$];
    line_t own[2][$];
    int link[2];
    longint sweep_end[2];
    longint contained_at[2];
    bit [31:0] data;
    bit [31:0] info;
    int count;
    int beats;
    int errors;
    int poisoned;

    link[0] = u_env.link_toward(0, 1);
    link[1] = u_env.link_toward(1, 0);
    u_env.u_phy.set_never_ready(0, 1, 1'b1);
    u_env.wait_links_up = 1'b0;
    u_env.hold_units = 8;
    u_env.to_req = 200000;
    u_env.hang_limit = 120000;
    u_env.allowed_classes[ERR_LINK_DOWN] = 1'b1;
    u_env.allowed_classes[ERR_CONTAIN] = 1'b1;
    u_env.allowed_classes[ERR_POISON] = 1'b1;
    for (int s = 0; s < 2; s++) u_env.contain_link_allowed[s] |= 3'(1 << link[s]);
    u_env.all_clusters_knob(KNOB_LATENCY_LIMIT, 0);
    u_env.all_clusters_knob(KNOB_ALLOW_ERRORS, 1);
    link_lost[0] = 1'b1;
    u_env.check_ref(kmr_ref_lose_link(0, 1), "loss of the link that never comes up");
    u_env.start_system();
    u_env.start_log();
    for (int s = 0; s < 2; s++) begin
      sweep_end[s] = socket_status[s].first_credit[0];
      for (int c = 1; c < CLUSTERS; c++)
      if (socket_status[s].first_credit[c] > sweep_end[s])
        sweep_end[s] = socket_status[s].first_credit[c];
    end

    // reads and stores bound for the other socket and for the own home, all waiting
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < 4; i++) begin
        remote[s].push_back(home_line(1 - s, 1100 + 10 * s + i));
        own[s].push_back(home_line(s, 1200 + 10 * s + i));
        if (i % 2 == 0) u_env.ld(s, i, 0, remote[s][i]);
        else u_env.st(s, i, 0, remote[s][i]);
        if (i % 2 == 0) u_env.st(s, i, 1, own[s][i]);
        else u_env.ld(s, i, 1, own[s][i]);
      end

    // nothing is contained or served before the limit
    while (u_env.cycle_now() < (sweep_end[0] < sweep_end[1] ? sweep_end[0] : sweep_end[1]) + EARLY)
      u_env.step(16);
    for (int s = 0; s < 2; s++) begin
      u_env.apb_read(s, REG_STATUS, data);
      if (data[STATUS_LINK_UP+link[s]])
        fail($sformatf("socket %0d link %0d is up although its partner never trained", s, link[s]));
      if (data[STATUS_HOME_OPEN])
        fail($sformatf(
             "socket %0d opened its home %0d cycles after the sweep, before its link was contained",
             s,
             u_env.cycle_now() - sweep_end[s]
             ));
      u_env.expect_register(s, REG_CONTAIN_LINK, 0, 32'(1 << link[s]) * 32'h1111,
                            "CONTAIN_LINK before the initialization limit");
      for (int c = 0; c < CLUSTERS; c++)
      if (cluster_status[s][c].completions != 0)
        fail($sformatf(
             "cluster %0d.%0d completed %0d requests before the link was contained",
             s,
             c,
             cluster_status[s][c].completions
             ));
    end

    // containment by the initialization limit, seen in the registers of both sockets
    for (int s = 0; s < 2; s++) begin
      bit [31:0] mask = 32'(1 << link[s]) << CONTAIN_CONTAINED | 32'(1 << link[s]) << CONTAIN_BY_INIT;
      u_env.wait_register(s, REG_CONTAIN_LINK, mask, mask, sweep_end[s] + LATE - u_env.cycle_now(),
                          "containment by the initialization limit");
      contained_at[s] = u_env.cycle_now();
      u_env.expect_register(
          s, REG_CONTAIN_LINK, 0,
          32'(1 << link[s]) << CONTAIN_BY_TIMEOUT | 32'(1 << link[s]) << CONTAIN_BY_SOFTWARE,
          "CONTAIN_LINK cause");
      u_env.expect_register(
          s, REG_STATUS, 32'(1 << link[s]) << STATUS_LINK_DOWN,
          32'(1 << link[s]) << STATUS_LINK_DOWN | 32'(1 << link[s]) << STATUS_LINK_UP,
          "STATUS LINK_DOWN");
      u_env.log_count(s, ERR_CONTAIN, count);
      if (count != 1) fail($sformatf("socket %0d logged %0d containments, expected 1", s, count));
      u_env.log_info(s, ERR_CONTAIN, info);
      if (info[INFO_DETAIL_LO+:2] != 1 || info[INFO_LINK_LO+:2] != 2'(link[s]))
        fail($sformatf(
             "socket %0d CONTAIN log info %h, expected DETAIL 1 (link) and LINK %0d",
             s,
             info,
             link[s]
             ));
      u_env.expect_register(s, REG_IRQ_STATUS, 32'(1 << ERR_CONTAIN), 32'(1 << ERR_CONTAIN),
                            "IRQ_STATUS CONTAIN");
      u_env.step(2);
      if (!socket_status[s].irq) fail($sformatf("socket %0d irq is low after the containment", s));

      // the containment is logged as a link gone down
      u_env.log_count(s, ERR_LINK_DOWN, count);
      if (count != 1)
        fail($sformatf("socket %0d logged %0d LINK_DOWN errors, expected 1", s, count));
      u_env.log_info(s, ERR_LINK_DOWN, info);
      if (info[INFO_LINK_LO+:2] != 2'(link[s]))
        fail($sformatf("socket %0d LINK_DOWN log info %h, expected LINK %0d", s, info, link[s]));
      u_env.expect_register(s, REG_IRQ_STATUS, 32'(1 << ERR_LINK_DOWN), 32'(1 << ERR_LINK_DOWN),
                            "IRQ_STATUS LINK_DOWN");
      u_env.note($sformatf(
                 "socket %0d link %0d contained about %0d cycles after the sweep",
                 s,
                 link[s],
                 contained_at[s] - sweep_end[s]
                 ));
    end
    u_env.wait_register(0, REG_STATUS, 32'h2, 32'h2, 40000, "home open after the containment");
    u_env.wait_register(1, REG_STATUS, 32'h2, 32'h2, 40000, "home open after the containment");
    u_env.wait_idle();

    // every read bound for the lost socket ends with an error fill, own lines are served
    for (int s = 0; s < 2; s++)
      for (int i = 0; i < 4; i++) begin
        u_env.fills_of(s, i, 0, remote[s][i], beats, errors, poisoned);
        if (beats != 2 || errors != 2 || poisoned != 2)
          fail($sformatf(
               "%s of line %h bound for the lost socket by core %0d.%0d.0 got %0d beats, %0d with ERR, %0d poisoned; expected an error fill",
               i % 2 == 0 ? "ReadShared" : "ReadUnique",
               remote[s][i],
               s,
               i,
               beats,
               errors,
               poisoned
               ));
        u_env.expect_state(s, i, 0, remote[s][i], CORE_I, "error fill");
        expect_fill(s, i, 1, own[s][i], CORE_E, "own home line after the containment");
        if (first_port(s, i, CH_DATD, 0, remote[s][i], 0) > contained_at[s] + AT_ONCE)
          fail($sformatf(
               "the error fill of line %h to core %0d.%0d.0 came at cycle %0d, more than %0d cycles after the containment was seen at cycle %0d",
               remote[s][i],
               s,
               i,
               first_port(
                   s, i, CH_DATD, 0, remote[s][i], 0
               ),
               AT_ONCE,
               contained_at[s]
               ));
      end
    expect_errors_lost_only("requests made before the containment");

    // later requests for lines of the lost home fail at once
    u_env.start_log();
    for (int s = 0; s < 2; s++) begin
      u_env.ld(s, 0, 2, remote[s][1]);
      u_env.st(s, 1, 2, remote[s][2]);
    end
    u_env.wait_idle(4000);
    for (int s = 0; s < 2; s++) begin
      u_env.fills_of(s, 0, 2, remote[s][1], beats, errors, poisoned);
      if (beats != 2 || errors != 2 || poisoned != 2)
        fail($sformatf(
             "late ReadShared of socket %0d got %0d beats, %0d with ERR, %0d poisoned",
             s,
             beats,
             errors,
             poisoned
             ));
      u_env.fills_of(s, 1, 2, remote[s][2], beats, errors, poisoned);
      if (beats != 2 || errors != 2 || poisoned != 2)
        fail($sformatf(
             "late ReadUnique of socket %0d got %0d beats, %0d with ERR, %0d poisoned",
             s,
             beats,
             errors,
             poisoned
             ));
    end
    expect_errors_lost_only("requests made after the containment");

    // the home removes the lost socket from its directory once HOLD has passed
    for (int s = 0; s < 2; s++)
      u_env.wait_register(s, REG_STATUS, 32'(1 << link[s]) << STATUS_CLEANUP_DONE,
                          32'(1 << link[s]) << STATUS_CLEANUP_DONE,
                          contained_at[s] + HOLD_CYCLES + 80000 - u_env.cycle_now(),
                          "home cleanup of the lost socket");
    u_env.finish_test();
  endtask

  // the inclusion rules on made-up array images, without traffic, so that a copy that no entry
  // covers is seen to fail
  task automatic inclusion_rules();
    localparam int SF_WAY = 7 % `KMR_SF_WAYS;
    localparam int DIR_WAY = 9 % `KMR_DIR_WAYS;
    line_t line = home_line(1, 990);
    copy_t copy = '{socket: 0, cluster: 2, core: 5, line: line, state: CORE_S};
    int slice = int'(slice_of(line));
    int set = int'(sf_set_of(line));
    int key = int'(dir_set_of(line)) << `KMR_DIR_WAY_W | DIR_WAY;
    sf_set_image_t image = '0;
    bit [`KMR_SF_DATA_W-1:0] entry = '0;
    dir_entry_t directory = '0;
    string found;

    // snoop filter
    if (sf_covers(copy, found)) fail("a copy without a snoop filter entry is taken as covered");
    entry[`KMR_SF_E_TAG] = `KMR_SF_TAG_OF(line);
    entry[`KMR_SF_E_STATE] = `KMR_SF_ST_S;
    entry[`KMR_SF_E_PRESENCE] = 8'h10;
    image[SF_WAY*`KMR_SF_DATA_W+:`KMR_SF_DATA_W] = entry;
    sf_image_write(0, slice, 2, set, image);
    if (sf_covers(copy, found)) fail("a copy without its presence bit is taken as covered");
    entry[`KMR_SF_E_PRESENCE] = 8'h30;
    image[SF_WAY*`KMR_SF_DATA_W+:`KMR_SF_DATA_W] = entry;
    sf_image_write(0, slice, 2, set, image);
    if (!sf_covers(copy, found)) fail($sformatf("a covered copy fails (%s)", found));
    copy.state = CORE_M;
    if (sf_covers(copy, found)) fail("a copy in M under an entry in S is taken as covered");
    copy.cluster = 1;
    copy.state   = CORE_S;
    if (sf_covers(copy, found)) fail("an entry of another cluster is taken as covering");
    image = '0;
    entry = '0;
    entry[`KMR_SF_E_STATE] = `KMR_SF_ST_BCAST;
    image[3*`KMR_SF_DATA_W+:`KMR_SF_DATA_W] = entry;
    sf_image_write(0, slice, 1, set, image);
    if (sf_covers(copy, found)) fail("a broadcast way with a zero count is taken as covering");
    entry[7:0] = 8'd2;
    image[3*`KMR_SF_DATA_W+:`KMR_SF_DATA_W] = entry;
    sf_image_write(0, slice, 1, set, image);
    if (!sf_covers(copy, found)) fail("a broadcast way with a count does not cover");

    // directory of the home, socket 0 is reached through link 2 of socket 1
    if (dir_covers(copy, found)) fail("a copy without a directory entry is taken as covered");
    directory[`KMR_DIR_E_TAG] = `KMR_DIR_TAG_OF(line);
    directory[`KMR_DIR_E_STATE] = `KMR_DIR_ST_VALID;
    directory[`KMR_DIR_E_SHARERS] = 3'b001;
    dir_image_write(1, slice, key, directory);
    if (dir_covers(copy, found)) fail("a directory entry without the holder is taken as covering");
    directory[`KMR_DIR_E_SHARERS] = 3'b101;
    dir_image_write(1, slice, key, directory);
    if (!dir_covers(copy, found)) fail($sformatf("a shared copy fails the directory (%s)", found));
    copy.state = CORE_E;
    if (dir_covers(copy, found))
      fail("an E copy under an entry that is not owned is taken as covered");
    directory[`KMR_DIR_E_SHARERS] = 3'b100;
    directory[`KMR_DIR_E_OWNED] = 1'b1;
    dir_image_write(1, slice, key, directory);
    if (!dir_covers(copy, found)) fail($sformatf("an owned copy fails the directory (%s)", found));

    for (int c = 0; c < CLUSTERS; c++) kmr_sys_image_pkg::kmr_sys_image_sf_clear(0, slice, c);
    kmr_sys_image_pkg::kmr_sys_image_dir_clear(1, slice);
    $display("TEST PASSED");
    $finish;
  endtask

  function automatic int ops_count();
    int count;
    if (!$value$plusargs("ops=%d", count)) count = 200;
    return count;
  endfunction

  initial begin
    @(posedge u_env.clk);
    $display("test %s on two sockets", u_env.test_name);
    case (u_env.test_name)
      "inclusion_rules", "read_remote", "intra_cluster_forward",
      "cross_cluster_read", "read_unique_invalidate", "writeback_evict",
      "home_snoop", "read_after_store_cross_cluster", "upgrade_sole_sharer",
      "inval_before_forward", "dirty_evict_vs_snoop_full", "snoop_in_wbgo_window",
      "writeback_then_read_slow_bresp", "alias_set_back_to_back", "fill_writeback_throughput",
      "link_init_limit", "random_hot64", "stalled_core_contained",
      "lone_reset_mid_traffic", "retrain_fail_shared_owned", "case":
      ;
      default: fail($sformatf("unknown test '%s'", u_env.test_name));
    endcase
  end

  // Each test runs in a process of its own. One process that called them all became a single
  // C++ function of several megabytes, which the compiler takes most of an hour to optimize.
  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "inclusion_rules") inclusion_rules();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "read_remote") read_remote();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "intra_cluster_forward") intra_cluster_forward();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "cross_cluster_read") cross_cluster_read();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "read_unique_invalidate") read_unique_invalidate();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "writeback_evict") writeback_evict();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "home_snoop") home_snoop();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "read_after_store_cross_cluster") read_after_store_cross_cluster();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "upgrade_sole_sharer") upgrade_sole_sharer();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "inval_before_forward") inval_before_forward();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "dirty_evict_vs_snoop_full") dirty_evict_vs_snoop_full();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "snoop_in_wbgo_window") snoop_in_wbgo_window();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "writeback_then_read_slow_bresp") writeback_then_read_slow_bresp();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "alias_set_back_to_back") alias_set_back_to_back();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "link_init_limit") link_init_limit();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "fill_writeback_throughput") fill_writeback_throughput(ops_count());
  end

  initial begin
    line_t lines[$];
    @(posedge u_env.clk);
    if (u_env.test_name == "random_hot64") begin
      u_env.hot_pool(lines);
      u_env.test_random(lines, ops_count(), 4000);
    end
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "stalled_core_contained") u_env.test_stalled_core_contained();
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "lone_reset_mid_traffic") u_env.test_lone_reset_mid_traffic(ops_count());
  end

  initial begin
    @(posedge u_env.clk);
    if (u_env.test_name == "retrain_fail_shared_owned")
      u_env.test_retrain_fail_shared_owned(ops_count());
  end

  initial begin
    string path;
    @(posedge u_env.clk);
    if (u_env.test_name == "case") begin
      if (!$value$plusargs("case=%s", path)) fail("+test=case without +case=<file>");
      u_env.test_case(path);
    end
  end

endmodule
