`include "kmr_defs.vh"

module tb_link;

  import kmr_link_pkg::*;
  import tb_link_pkg::*;

  localparam int LATENCY = 8;
  localparam int A = 0;
  localparam int B = 1;
  localparam int RESULT_OK = 0;
  localparam int RESULT_FAIL = 1;
  localparam int RESULT_NONE = 2;
  localparam int ANY_SEQUENCED = 16;
  localparam int EVT_DROP = 0;
  localparam int EVT_REPLAY = 1;
  localparam int EVT_RETRAIN = 2;
  localparam int MSG_VCS = 3;

  logic clk = 0;
  logic rst[2];
  logic [15:0] cfg_replay_timeout;
  logic [15:0] cfg_retrain_timeout;
  logic [1:0] contain = 2'b00;

  // status
  logic link_up[2];
  logic link_down[2];
  logic evt_crc_error[2];
  logic evt_replay[2];
  logic evt_retrain[2];

  // bridge side
  logic s_valid[2][VCS];
  logic s_ready[2][VCS];
  logic [`KMR_LMSG_W-1:0] s_msg[2][MSG_VCS];
  logic [`KMR_LDAT_HDR_W-1:0] s_dat_hdr[2];
  logic [`KMR_BEAT_W-1:0] s_dat_beat[2];
  logic m_valid[2][VCS];
  logic m_ready[2][VCS];
  logic [`KMR_LMSG_W-1:0] m_msg[2][MSG_VCS];
  logic [`KMR_LDAT_HDR_W-1:0] m_dat_hdr[2];
  logic [`KMR_BEAT_W-1:0] m_dat_beat[2];

  // phy side
  logic phy_tx_valid[2];
  logic [`KMR_FLIT_W-1:0] phy_tx_flit[2];
  logic phy_rx_valid[2];
  logic [`KMR_FLIT_W-1:0] phy_rx_flit[2];
  logic phy_ready[2];
  logic retrain_req[2];
  logic retrain_done[2];
  logic retrain_ok[2];

  // flits as the ends take them, where a test may replace the one arriving at the next edge
  logic rx_inject[2];
  logic [`KMR_FLIT_W-1:0] rx_inject_flit[2];
  logic [`KMR_FLIT_W-1:0] link_rx_flit[2];

  always #5 clk = ~clk;

  for (genvar e = 0; e < 2; e++) begin : g_end
    assign link_rx_flit[e] = rx_inject[e] ? rx_inject_flit[e] : phy_rx_flit[e];

    kmr_link u_link (
        .clk(clk),
        .rst(rst[e]),
        .cfg_replay_timeout(cfg_replay_timeout),
        .cfg_retrain_timeout(cfg_retrain_timeout),
        .s_contain(contain[e]),
        .link_up(link_up[e]),
        .link_down(link_down[e]),
        .evt_crc_error(evt_crc_error[e]),
        .evt_replay(evt_replay[e]),
        .evt_retrain(evt_retrain[e]),
        .s_req_valid(s_valid[e][VC_REQ]),
        .s_req_ready(s_ready[e][VC_REQ]),
        .s_req_msg(s_msg[e][VC_REQ]),
        .s_snp_valid(s_valid[e][VC_SNP]),
        .s_snp_ready(s_ready[e][VC_SNP]),
        .s_snp_msg(s_msg[e][VC_SNP]),
        .s_rsp_valid(s_valid[e][VC_RSP]),
        .s_rsp_ready(s_ready[e][VC_RSP]),
        .s_rsp_msg(s_msg[e][VC_RSP]),
        .s_dat_valid(s_valid[e][VC_DAT]),
        .s_dat_ready(s_ready[e][VC_DAT]),
        .s_dat_hdr(s_dat_hdr[e]),
        .s_dat_beat(s_dat_beat[e]),
        .m_req_valid(m_valid[e][VC_REQ]),
        .m_req_ready(m_ready[e][VC_REQ]),
        .m_req_msg(m_msg[e][VC_REQ]),
        .m_snp_valid(m_valid[e][VC_SNP]),
        .m_snp_ready(m_ready[e][VC_SNP]),
        .m_snp_msg(m_msg[e][VC_SNP]),
        .m_rsp_valid(m_valid[e][VC_RSP]),
        .m_rsp_ready(m_ready[e][VC_RSP]),
        .m_rsp_msg(m_msg[e][VC_RSP]),
        .m_dat_valid(m_valid[e][VC_DAT]),
        .m_dat_ready(m_ready[e][VC_DAT]),
        .m_dat_hdr(m_dat_hdr[e]),
        .m_dat_beat(m_dat_beat[e]),
        .m_phy_tx_valid(phy_tx_valid[e]),
        .m_phy_tx_flit(phy_tx_flit[e]),
        .s_phy_rx_valid(phy_rx_valid[e]),
        .s_phy_rx_flit(link_rx_flit[e]),
        .s_phy_ready(phy_ready[e]),
        .m_phy_retrain_req(retrain_req[e]),
        .s_phy_retrain_done(retrain_done[e]),
        .s_phy_retrain_ok(retrain_ok[e])
    );
  end

  kmr_phy_model #(
      .PAIRS(1),
      .LATENCY(LATENCY)
  ) u_phy (
      .clk(clk),
      .a_rst(rst[A]),
      .a_tx_valid(phy_tx_valid[A]),
      .a_tx_flit(phy_tx_flit[A]),
      .a_rx_valid(phy_rx_valid[A]),
      .a_rx_flit(phy_rx_flit[A]),
      .a_ready(phy_ready[A]),
      .a_retrain_req(retrain_req[A]),
      .a_retrain_done(retrain_done[A]),
      .a_retrain_ok(retrain_ok[A]),
      .b_rst(rst[B]),
      .b_tx_valid(phy_tx_valid[B]),
      .b_tx_flit(phy_tx_flit[B]),
      .b_rx_valid(phy_rx_valid[B]),
      .b_rx_flit(phy_rx_flit[B]),
      .b_ready(phy_ready[B]),
      .b_retrain_req(retrain_req[B]),
      .b_retrain_done(retrain_done[B]),
      .b_retrain_ok(retrain_ok[B])
  );

  // testbench state
  longint cycle = 0;
  longint max_cycles;
  string test_name;
  bit check_drop_events;
  link_source source[2][VCS];
  link_sink sink[2][VCS];
  link_scoreboard board;
  link_flit_monitor monitor;

  longint evt_count[2][3];
  longint retrain_requests[2];
  longint request_cycle[2];
  bit awaiting_done[2];
  longint down_run[2];
  longint up_cycle[2];
  longint down_cycle[2];
  longint first_accept[2][VCS];
  longint accepted_while_down[2];
  longint blocked[2][VCS];
  logic last_rst[2];
  logic last_up[2];
  logic last_down[2];
  logic last_request[2];

  function automatic string end_name(int e);
    return e == A ? "a" : "b";
  endfunction

  function automatic string port_name(int vc);
    string name = vc_name(vc);
    return name.tolower();
  endfunction

  function automatic string dir_name(int d);
    return d == A ? "ab" : "ba";
  endfunction

  function automatic void fail(string reason);
    $display("TEST FAILED: %s (cycle %0d, test %s)", reason, cycle, test_name);
    monitor.dump();
    $fatal(1);
  endfunction

  function automatic void measured(string name, real value);
    $display("MEASURED %s %0.4f", name, value);
  endfunction

  function automatic item_t bridge_item(int e, int vc, bit receive);
    if (vc == VC_DAT)
      return receive ? dat_item(m_dat_hdr[e], m_dat_beat[e]) : dat_item(s_dat_hdr[e], s_dat_beat[e]);
    return receive ? item_t'(m_msg[e][vc]) : item_t'(s_msg[e][vc]);
  endfunction

  // every cycle: sample, check, then drive the next values
  always @(posedge clk) begin
    string problem;
    item_t item;
    bit accepted;

    cycle++;
    if (cycle > max_cycles) fail($sformatf("watchdog, no end after %0d cycles", max_cycles));

    // end state
    for (int e = 0; e < 2; e++) begin
      if (link_up[e] && link_down[e]) fail($sformatf("end %s shows link_up and link_down together", end_name(e)));
      down_run[e] = link_down[e] ? down_run[e] + 1 : 0;
      if (link_up[e] && !last_up[e]) begin
        up_cycle[e] = cycle;
        for (int v = 0; v < VCS; v++) first_accept[e][v] = -1;
      end
      if (link_down[e] && !last_down[e]) down_cycle[e] = cycle;
      if (link_down[e]) begin
        board.lossy[A] = 1;
        board.lossy[B] = 1;
      end
      if (evt_crc_error[e]) evt_count[e][EVT_DROP]++;
      if (evt_replay[e]) evt_count[e][EVT_REPLAY]++;
      if (evt_retrain[e]) evt_count[e][EVT_RETRAIN]++;

      // retrain request held until done
      if (retrain_req[e] && !last_request[e] && !rst[e]) begin
        retrain_requests[e]++;
        request_cycle[e] = cycle;
        awaiting_done[e] = 1;
      end
      if (retrain_done[e] || rst[e] || link_down[e]) awaiting_done[e] = 0;
      else if (awaiting_done[e] && !retrain_req[e])
        fail($sformatf("end %s dropped m_phy_retrain_req before s_phy_retrain_done", end_name(e)));

    end

    // deliveries
    for (int e = 0; e < 2; e++) begin
      for (int v = 0; v < VCS; v++) begin
        item = bridge_item(e, v, 1);
        if (m_valid[e][v] && link_down[e])
          fail($sformatf("end %s m_%s_valid is high while link_down", end_name(e), port_name(v)));
        if (m_valid[e][v] && rst[e] && last_rst[e])
          fail($sformatf("end %s m_%s_valid is high in the second cycle of reset", end_name(e), port_name(v)));
        if (m_valid[e][v] && m_ready[e][v]) begin
          problem = board.check(1 - e, v, item, cycle);
          if (problem != "") fail(problem);
          monitor.on_taken(e, v);
        end
        if (!rst[e] && !link_down[e] && sink[e][v].last_valid && !sink[e][v].last_ready) begin
          if (!m_valid[e][v])
            fail($sformatf("end %s dropped m_%s_valid before ready", end_name(e), port_name(v)));
          if (item != sink[e][v].last_item)
            fail($sformatf("end %s changed the stalled %s from %s to %s", end_name(e), vc_name(v),
                           item_text(v, sink[e][v].last_item), item_text(v, item)));
        end
        sink[e][v].last_valid = m_valid[e][v];
        sink[e][v].last_ready = m_ready[e][v];
        sink[e][v].last_item = item;
      end
    end

    // a reset end loses its receive buffers and its transmit numbering
    for (int e = 0; e < 2; e++) begin
      if (rst[e]) begin
        monitor.reset_end(e);
        board.clear(1 - e);
        if (link_up[1-e]) begin
          board.lossy[A] = 1;
          board.lossy[B] = 1;
        end
      end
    end
    if (rst[A] && rst[B]) begin
      board.clear(A);
      board.clear(B);
      board.lossy[A] = 0;
      board.lossy[B] = 0;
    end

    // flits, arrivals before departures so that a departing flit may carry what just arrived
    for (int e = 0; e < 2; e++) begin
      monitor.sender_state(e, link_up[e] && !rst[e], cycle);
      if (phy_rx_valid[e]) begin
        problem = monitor.on_rx(1 - e, link_rx_flit[e], link_up[e] && !rst[e], cycle);
        if (problem != "") fail(problem);
      end
    end
    for (int e = 0; e < 2; e++) begin
      if (phy_tx_valid[e] && !rst[e]) begin
        problem = monitor.on_tx(e, phy_tx_flit[e], link_up[e], down_run[e], cycle);
        if (problem != "") fail(problem);
        if ($test$plusargs("trace")) $display("%0d tx %s %s", cycle, end_name(e), flit_text(phy_tx_flit[e]));
      end
    end

    // transfers offered by the bridge
    for (int e = 0; e < 2; e++) begin
      for (int v = 0; v < VCS; v++) begin
        accepted = s_valid[e][v] && s_ready[e][v];
        if (rst[e]) begin
          if (s_ready[e][v]) fail($sformatf("end %s s_%s_ready is high during reset", end_name(e), port_name(v)));
          if (!last_rst[e]) source[e][v].restart(cycle);
          else source[e][v].step(0, cycle);
        end else begin
          if (s_ready[e][v] && !link_up[e] && !link_down[e])
            fail($sformatf("end %s s_%s_ready is high before link_up", end_name(e), port_name(v)));
          if (!s_ready[e][v] && link_down[e])
            fail($sformatf("end %s s_%s_ready is low while link_down", end_name(e), port_name(v)));
          if (accepted) begin
            if (link_down[e]) begin
              accepted_while_down[e]++;
              board.dropped[e][v]++;
            end else board.push(e, v, source[e][v].item, source[e][v].offer_cycle);
            if (first_accept[e][v] < 0) first_accept[e][v] = cycle;
          end
          if (s_valid[e][v] && !s_ready[e][v] && link_up[e]) blocked[e][v]++;
          source[e][v].step(accepted, cycle);
        end
      end
      last_rst[e] = rst[e];
      last_up[e] = link_up[e];
      last_down[e] = link_down[e];
      last_request[e] = retrain_req[e];
    end

    // drive
    for (int e = 0; e < 2; e++) begin
      for (int v = 0; v < VCS; v++) begin
        s_valid[e][v] <= source[e][v].valid;
        m_ready[e][v] <= sink[e][v].next_ready();
      end
      for (int v = 0; v < MSG_VCS; v++) s_msg[e][v] <= source[e][v].item[`KMR_LMSG_W-1:0];
      s_dat_hdr[e] <= source[e][VC_DAT].item[ITEM_W-1:`KMR_BEAT_W];
      s_dat_beat[e] <= source[e][VC_DAT].item[`KMR_BEAT_W-1:0];
    end
  end

  // stimulus settings
  function automatic void traffic(int e, int vc, int rate);
    source[e][vc].rate = rate;
    source[e][vc].enabled = rate > 0;
  endfunction

  function automatic void traffic_all(int rate);
    for (int e = 0; e < 2; e++) for (int v = 0; v < VCS; v++) traffic(e, v, rate);
  endfunction

  function automatic void consumer(int e, int vc, int ready_pct, int stall_max);
    sink[e][vc].ready_pct = ready_pct;
    sink[e][vc].stall_max = stall_max;
  endfunction

  function automatic void consumer_all(int ready_pct, int stall_max);
    for (int e = 0; e < 2; e++) for (int v = 0; v < VCS; v++) consumer(e, v, ready_pct, stall_max);
  endfunction

  function automatic longint delivered_units(int d);
    longint total = 0;
    for (int v = 0; v < VCS; v++) total += board.delivered[d][v];
    return total;
  endfunction

  // flits of direction d dropped at their receiver while it was up
  function automatic longint received_drops(int d);
    return monitor.bad_crc_up[d] + monitor.out_of_order[d];
  endfunction

  function automatic bit sources_idle();
    for (int e = 0; e < 2; e++) for (int v = 0; v < VCS; v++) if (!source[e][v].idle()) return 0;
    return 1;
  endfunction

  function automatic longint phy_kind(int d, bit [`KMR_FLIT_TYPE_W-1:0] kind);
    return u_phy.carried[0][d][3'(kind)];
  endfunction

  function automatic longint phy_corrupted(int d, bit [`KMR_FLIT_TYPE_W-1:0] kind);
    return u_phy.corrupted[0][d][3'(kind)];
  endfunction

  // the sequence moves on falling edges, so it reads what the rising edge just recorded
  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_up(int limit);
    int waited = 0;
    while (!(link_up[A] && link_up[B])) begin
      @(negedge clk);
      waited++;
      if (waited > limit) fail($sformatf("links not up %0d cycles after reset", limit));
    end
  endtask

  task automatic reset_ends(bit reset_a, bit reset_b, int cycles);
    rst[A] <= reset_a;
    rst[B] <= reset_b;
    run(cycles);
    rst[A] <= 0;
    rst[B] <= 0;
    @(negedge clk);
  endtask

  task automatic start();
    reset_ends(1, 1, 20);
    wait_up(2000);
    $display("links up at cycle %0d", cycle);
  endtask

  // measure delivered messages and beats per cycle in each direction
  task automatic measure(int cycles, output real throughput[2], output real new_flits[2]);
    longint units_start[2];
    longint flits_start[2];
    for (int d = 0; d < 2; d++) begin
      units_start[d] = delivered_units(d);
      flits_start[d] = monitor.sent_total[d];
    end
    run(cycles);
    for (int d = 0; d < 2; d++) begin
      throughput[d] = real'(delivered_units(d) - units_start[d]) / real'(cycles);
      new_flits[d] = real'(monitor.sent_total[d] - flits_start[d]) / real'(cycles);
    end
  endtask

  // stop offering and wait until every message of a direction without loss is delivered
  task automatic drain(int limit);
    int waited = 0;
    for (int e = 0; e < 2; e++) begin
      for (int v = 0; v < VCS; v++) begin
        source[e][v].enabled = 0;
        sink[e][v].hold = 0;
        consumer(e, v, 100, 1);
      end
    end
    while (!(sources_idle() && (board.lossy[A] || board.pending(A) == 0) &&
             (board.lossy[B] || board.pending(B) == 0))) begin
      @(negedge clk);
      waited++;
      if (waited > limit)
        fail($sformatf("%0d messages from a and %0d from b not delivered %0d cycles after traffic stopped",
                       board.pending(A), board.pending(B), limit));
    end
    run(300);
  endtask

  // one cycle of a bounded wait
  task automatic tick(inout int waited, input int limit, input string what);
    @(negedge clk);
    waited++;
    if (waited > limit) fail($sformatf("%s did not happen within %0d cycles", what, limit));
  endtask

  task automatic wait_signal(int e, bit down, int limit, string what);
    int waited = 0;
    while (down ? !last_down[e] : !last_up[e]) tick(waited, limit, what);
  endtask

  // no message may wait longer than the specification's fault-free bound for a whole transaction
  localparam longint LATENCY_BOUND = 4000;

  function automatic void check_latency(string prefix, bit enforce);
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < VCS; v++) begin
        measured($sformatf("%s_worst_latency_%s_%s", prefix, vc_name(v), dir_name(d)),
                 real'(board.worst_latency[d][v]));
        if (enforce && board.worst_latency[d][v] > LATENCY_BOUND)
          fail($sformatf("a %s message from %s waited %0d cycles from offer to delivery", vc_name(v), end_name(d),
                         board.worst_latency[d][v]));
      end
    end
  endfunction

  function automatic void report();
    string lossy_note[2];
    for (int d = 0; d < 2; d++) lossy_note[d] = board.lossy[d] ? " (lossy)" : "";
    for (int d = 0; d < 2; d++) begin
      $display("%s: pushed %0d/%0d/%0d/%0d delivered %0d/%0d/%0d/%0d dropped while down %0d lost at reset %0d%s",
               dir_name(d), board.pushed[d][0], board.pushed[d][1], board.pushed[d][2], board.pushed[d][3],
               board.delivered[d][0], board.delivered[d][1], board.delivered[d][2], board.delivered[d][3],
               accepted_while_down[d], board.cleared[d][0] + board.cleared[d][1] + board.cleared[d][2] +
               board.cleared[d][3], lossy_note[d]);
      $display("%s: flits idle %0d ctrl %0d data %0d nak %0d init %0d init_ack %0d, new %0d replayed %0d in %0d runs",
               dir_name(d), phy_kind(d, `KMR_FLIT_IDLE), phy_kind(d, `KMR_FLIT_CTRL), phy_kind(d, `KMR_FLIT_DATA),
               phy_kind(d, `KMR_FLIT_NAK), phy_kind(d, `KMR_FLIT_INIT), phy_kind(d, `KMR_FLIT_INIT_ACK),
               monitor.sent_total[d], monitor.replayed[d], monitor.replay_runs[d]);
      $display("%s: corrupted %0d (data beat 0 %0d, beat 1 %0d), dropped %0d, lost in retrain %0d", dir_name(d),
               u_phy.corrupted_total(0, d), u_phy.corrupted_beat[0][d][0], u_phy.corrupted_beat[0][d][1],
               u_phy.dropped[0][d], u_phy.lost[0][d]);
      $display("%s: bad crc seen %0d, out of order %0d", dir_name(d), monitor.bad_crc[d], monitor.out_of_order[d]);
      $display("%s: peak unacknowledged %0d, peak held at receiver %0d/%0d/%0d/%0d", dir_name(d),
               monitor.peak_outstanding[d], monitor.peak_held[d][0], monitor.peak_held[d][1],
               monitor.peak_held[d][2], monitor.peak_held[d][3]);
    end
    for (int e = 0; e < 2; e++)
      $display("end %s: up %0d down %0d, evt_crc_error %0d evt_replay %0d evt_retrain %0d, retrain requests %0d",
               end_name(e), link_up[e], link_down[e], evt_count[e][EVT_DROP], evt_count[e][EVT_REPLAY],
               evt_count[e][EVT_RETRAIN], retrain_requests[e]);
  endfunction

  task automatic finish();
    report();
    for (int e = 0; e < 2; e++) begin
      if (evt_count[e][EVT_RETRAIN] != retrain_requests[e])
        fail($sformatf("end %s pulsed evt_retrain %0d times for %0d retrain requests", end_name(e),
                       evt_count[e][EVT_RETRAIN], retrain_requests[e]));
      if (check_drop_events && evt_count[e][EVT_DROP] != received_drops(1 - e))
        fail($sformatf("end %s pulsed evt_crc_error %0d times for %0d flits dropped, %0d of them for a bad crc",
                       end_name(e), evt_count[e][EVT_DROP], received_drops(1 - e), monitor.bad_crc_up[1-e]));
    end
    for (int d = 0; d < 2; d++)
      if (!board.lossy[d] && board.pending(d) != 0)
        fail($sformatf("%0d messages sent by %s never delivered", board.pending(d), end_name(d)));
    $display("TEST PASSED");
    $finish;
  endtask

  // tests

  task automatic test_credits();
    longint snp_start;
    longint req_start;
    longint blocked_start;
    longint hold_cycles = 3000;
    longint fill_cycles = 500;
    real rate;
    cfg_replay_timeout = 200;
    start();
    traffic_all(70);
    for (int e = 0; e < 2; e++) begin
      consumer(e, VC_REQ, 85, 4);
      consumer(e, VC_SNP, 85, 4);
      consumer(e, VC_RSP, 80, 4);
      consumer(e, VC_DAT, 80, 4);
    end
    run(1000);

    // REQ held at one end and SNP at the other, then the other way round
    for (int phase = 0; phase < 2; phase++) begin
      int held = phase == 0 ? B : A;
      sink[held][VC_REQ].hold = 1;
      sink[1-held][VC_SNP].hold = 1;
      run(int'(fill_cycles));
      snp_start = board.delivered[1-held][VC_SNP];
      req_start = board.delivered[held][VC_REQ];
      blocked_start = blocked[1-held][VC_REQ];
      run(int'(hold_cycles - fill_cycles));
      rate = real'(board.delivered[1-held][VC_SNP] - snp_start) / real'(hold_cycles - fill_cycles);
      measured($sformatf("credits_snp_per_cycle_req_blocked_%s", dir_name(1 - held)), rate);
      if (rate < 0.3)
        fail($sformatf("SNP to end %s moved %0.3f per cycle while its REQ was blocked", end_name(held), rate));
      rate = real'(board.delivered[held][VC_REQ] - req_start) / real'(hold_cycles - fill_cycles);
      measured($sformatf("credits_req_per_cycle_snp_blocked_%s", dir_name(held)), rate);
      if (rate < 0.3)
        fail($sformatf("REQ to end %s moved %0.3f per cycle while its SNP was blocked", end_name(1 - held), rate));
      if (blocked[1-held][VC_REQ] - blocked_start < longint'((hold_cycles - fill_cycles) / 2))
        fail($sformatf("end %s kept accepting REQ while its partner held every REQ", end_name(1 - held)));
      sink[held][VC_REQ].hold = 0;
      sink[1-held][VC_SNP].hold = 0;
      run(1000);
    end

    // RSP and DAT stall for short bursts at both ends
    for (int burst = 0; burst < 12; burst++) begin
      for (int e = 0; e < 2; e++) begin
        sink[e][VC_RSP].hold = 1;
        sink[e][VC_DAT].hold = 1;
      end
      run(80 + $urandom % 60);
      for (int e = 0; e < 2; e++) begin
        sink[e][VC_RSP].hold = 0;
        sink[e][VC_DAT].hold = 0;
      end
      run(60 + $urandom % 100);
    end

    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < VCS; v++) begin
        measured($sformatf("credits_peak_held_%s_%s", vc_name(v), dir_name(d)), monitor.peak_held[d][v]);
        if (monitor.peak_held[d][v] < vc_credits(v))
          $display("note: %s %s never filled its %0d receive slots (peak %0d)", dir_name(d), vc_name(v),
                   vc_credits(v), monitor.peak_held[d][v]);
      end
    end
    drain(5000);
    finish();
  endtask

  task automatic test_clean();
    real throughput[2];
    real flits[2];
    longint count_start[2][VCS];
    int window = 30000;
    cfg_replay_timeout = 200;
    check_drop_events = 1;
    start();
    traffic_all(100);
    consumer_all(100, 1);
    run(2000);
    for (int d = 0; d < 2; d++) for (int v = 0; v < VCS; v++) count_start[d][v] = board.delivered[d][v];
    measure(window, throughput, flits);
    for (int d = 0; d < 2; d++) begin
      measured($sformatf("clean_units_per_cycle_%s", dir_name(d)), throughput[d]);
      measured($sformatf("clean_new_flits_per_cycle_%s", dir_name(d)), flits[d]);
      for (int v = 0; v < VCS; v++)
        measured($sformatf("clean_%s_per_cycle_%s", vc_name(v), dir_name(d)),
                 real'(board.delivered[d][v] - count_start[d][v]) / real'(window));
      if (monitor.replayed[d] != 0) fail($sformatf("%0d flits replayed on a clean link", monitor.replayed[d]));
    end
    drain(5000);
    check_latency("clean", 0);
    finish();
  endtask

  task automatic test_corrupt();
    real clean[2];
    real dirty[2];
    real flits[2];
    real loss;
    cfg_replay_timeout = 200;
    check_drop_events = 1;
    start();
    traffic_all(100);
    consumer_all(100, 1);
    run(2000);
    measure(20000, clean, flits);
    for (int d = 0; d < 2; d++) u_phy.set_corrupt_rate(0, d, 1000);
    run(1000);
    measure(60000, dirty, flits);
    for (int d = 0; d < 2; d++) u_phy.set_corrupt_rate(0, d, 0);
    for (int d = 0; d < 2; d++) begin
      loss = 100.0 * (1.0 - dirty[d] / clean[d]);
      measured($sformatf("corrupt_clean_units_per_cycle_%s", dir_name(d)), clean[d]);
      measured($sformatf("corrupt_units_per_cycle_%s", dir_name(d)), dirty[d]);
      measured($sformatf("corrupt_loss_percent_%s", dir_name(d)), loss);
      measured($sformatf("corrupt_flits_corrupted_%s", dir_name(d)), real'(u_phy.corrupted_total(0, d)));
      if (loss > 5.0) fail($sformatf("throughput loss %0.2f%% from %s, the limit is 5%%", loss, dir_name(d)));
    end
    if (u_phy.corrupted_beat[0][A][0] + u_phy.corrupted_beat[0][B][0] == 0 ||
        u_phy.corrupted_beat[0][A][1] + u_phy.corrupted_beat[0][B][1] == 0)
      fail("no data flit of each beat was corrupted, so errors inside a line were not tried");
    if (retrain_requests[A] + retrain_requests[B] != 0)
      fail("a retrain was requested at one corrupted flit in 1000");
    drain(5000);
    check_latency("corrupt", 0);
    finish();
  endtask

  function automatic int replay_timeout();
    return cfg_replay_timeout == 0 ? 1024 : int'(cfg_replay_timeout);
  endfunction

  task automatic lost_nak_case(int d, int kind, int beat, string label);
    longint corrupted_before = u_phy.corrupted_total(0, d);
    longint dropped_before = u_phy.dropped[0][1-d];
    longint runs_before = monitor.replay_runs[d];
    longint replays_before = evt_count[d][EVT_REPLAY];
    longint naks_before = monitor.naks[1-d];
    longint corrupt_cycle;
    int waited = 0;
    u_phy.corrupt_next(0, d, kind, beat);
    u_phy.drop_next(0, 1 - d, int'(`KMR_FLIT_NAK), 1);
    while (u_phy.corrupted_total(0, d) == corrupted_before) tick(waited, 5000, "the flit to corrupt");
    corrupt_cycle = cycle;
    waited = 0;
    while (u_phy.dropped[0][1-d] == dropped_before)
      tick(waited, 1000, $sformatf("a NAK from end %s after a corrupted flit", end_name(1 - d)));
    waited = 0;
    while (monitor.replay_runs[d] == runs_before)
      tick(waited, replay_timeout() + 2000, $sformatf("a replay by end %s after its NAK was lost", end_name(d)));
    measured($sformatf("lost_nak_recovery_cycles_%s_%s", dir_name(d), label), real'(cycle - corrupt_cycle));
    if (cycle - corrupt_cycle < longint'(replay_timeout()) || cycle - corrupt_cycle > longint'(replay_timeout()) + 64)
      fail($sformatf("end %s replayed %0d cycles after the flit whose NAK was lost, the replay timeout is %0d",
                     end_name(d), cycle - corrupt_cycle, replay_timeout()));
    if (monitor.naks[1-d] - naks_before > 1)
      $display("note: end %s sent %0d NAKs before the replay", end_name(1 - d), monitor.naks[1-d] - naks_before);
    run(2);
    if (evt_count[d][EVT_REPLAY] == replays_before)
      fail($sformatf("end %s replayed without an evt_replay pulse", end_name(d)));
    u_phy.drop_next(0, 1 - d, int'(`KMR_FLIT_NAK), 0);
  endtask

  // drops of direction d seen at its receiver against the events it pulsed since the marks
  function automatic void check_drops(int d, longint events_from, longint drops_from, string label);
    longint events = evt_count[1-d][EVT_DROP] - events_from;
    longint drops = received_drops(d) - drops_from;
    measured($sformatf("drop_events_%s_%s", dir_name(d), label), real'(events));
    if (events != drops)
      fail($sformatf("end %s pulsed evt_crc_error %0d times for %0d flits from %s dropped (%s)", end_name(1 - d),
                     events, drops, end_name(d), label));
  endfunction

  // one corrupted flit under full load, whose successors arrive out of sequence until the replay
  task automatic gap_case(int d);
    longint events_from = evt_count[1-d][EVT_DROP];
    longint drops_from = received_drops(d);
    longint sequence_from = monitor.out_of_order[d];
    longint corrupted_before = u_phy.corrupted_total(0, d);
    int waited = 0;
    u_phy.corrupt_next(0, d, ANY_SEQUENCED, -1);
    while (u_phy.corrupted_total(0, d) == corrupted_before) tick(waited, 5000, "the flit to corrupt");
    run(500);
    if (monitor.out_of_order[d] == sequence_from)
      fail($sformatf("no flit from %s arrived out of sequence after the corrupted one", end_name(d)));
    check_drops(d, events_from, drops_from, "gap");
  endtask

  // The flits toward end d are corrupted past the replay timeout, so end d replays flits that its
  // partner already holds and they arrive as duplicates.
  task automatic duplicate_case(int d);
    longint events_from[2];
    longint drops_from[2];
    longint sequence_from = monitor.out_of_order[d];
    for (int k = 0; k < 2; k++) begin
      events_from[k] = evt_count[1-k][EVT_DROP];
      drops_from[k] = received_drops(k);
    end
    u_phy.set_corrupt_all(0, 1 - d, 1, 0);
    run(replay_timeout() + 150);
    u_phy.set_corrupt_all(0, 1 - d, 0, 0);
    run(1000);
    if (monitor.out_of_order[d] == sequence_from)
      fail($sformatf("no replayed flit from %s arrived as a duplicate", end_name(d)));
    check_drops(d, events_from[d], drops_from[d], "duplicate");
    check_drops(1 - d, events_from[1-d], drops_from[1-d], "blackout");
  endtask

  task automatic test_drop_count();
    cfg_replay_timeout = 200;
    check_drop_events = 1;
    start();
    traffic_all(100);
    consumer_all(100, 1);
    run(1000);
    for (int round = 0; round < 4; round++) begin
      gap_case(round % 2);
      run(200 + $urandom % 300);
    end
    duplicate_case(A);
    run(500);
    duplicate_case(B);
    run(500);
    if (retrain_requests[A] + retrain_requests[B] != 0) fail("a retrain was requested in a drop count case");
    drain(5000);
    finish();
  endtask

  task automatic test_lost_nak();
    cfg_replay_timeout = 300;
    check_drop_events = 1;
    start();
    traffic_all(60);
    consumer_all(100, 1);
    run(2000);
    lost_nak_case(A, ANY_SEQUENCED, -1, "any");
    run(1500);
    lost_nak_case(B, int'(`KMR_FLIT_DATA), 1, "data_beat1");
    run(1500);
    lost_nak_case(A, int'(`KMR_FLIT_DATA), 0, "data_beat0");
    run(1500);
    drain(5000);
    finish();
  endtask

  // the partner sends nothing while it gets no acknowledgement, so only end d has flits to replay
  task automatic retrain_case(int d);
    int rates[VCS];
    longint requests_before = retrain_requests[d];
    longint partner_before = retrain_requests[1-d];
    longint replays_before = evt_count[d][EVT_REPLAY];
    longint runs_before = monitor.replay_runs[d];
    longint start_cycle = cycle;
    longint units_before;
    longint replays;
    int waited = 0;
    for (int v = 0; v < VCS; v++) begin
      rates[v] = source[1-d][v].rate;
      traffic(1 - d, v, 0);
    end
    run(500);
    u_phy.set_corrupt_all(0, d, 1, 1);
    while (retrain_requests[d] == requests_before)
      tick(waited, 12 * (int'(cfg_replay_timeout) + 200) + 4000,
           $sformatf("a retrain request from end %s with every flit it sends corrupted", end_name(d)));
    replays = evt_count[d][EVT_REPLAY] - replays_before;
    measured($sformatf("retrain_replays_before_request_%s", dir_name(d)), real'(replays));
    measured($sformatf("retrain_request_cycles_%s", dir_name(d)), real'(cycle - start_cycle));
    $display("end %s: %0d replay runs seen on the phy before the request", end_name(d),
             monitor.replay_runs[d] - runs_before);
    if (replays != `KMR_REPLAY_RETRAIN_LIMIT)
      fail($sformatf("end %s asked for a retrain after %0d replays without progress, expected %0d", end_name(d),
                     replays, `KMR_REPLAY_RETRAIN_LIMIT));
    waited = 0;
    while (retrain_req[d]) tick(waited, 2000, $sformatf("the end of the retrain of end %s", end_name(d)));
    units_before = delivered_units(d);
    start_cycle = cycle;
    waited = 0;
    while (delivered_units(d) == units_before)
      tick(waited, 3000, $sformatf("traffic from end %s after its retrain", end_name(d)));
    measured($sformatf("retrain_resume_cycles_%s", dir_name(d)), real'(cycle - start_cycle));
    if (retrain_requests[1-d] != partner_before)
      fail($sformatf("end %s asked for a retrain with nothing to replay", end_name(1 - d)));
    for (int v = 0; v < VCS; v++) traffic(1 - d, v, rates[v]);
  endtask

  task automatic test_retrain();
    cfg_replay_timeout = 200;
    u_phy.set_retrain(0, 100, RESULT_OK, RESULT_OK);
    start();
    traffic_all(70);
    consumer_all(90, 3);
    run(2000);
    retrain_case(A);
    run(2000);
    retrain_case(B);
    run(2000);
    drain(5000);
    finish();
  endtask

  // every retrain fails, or never finishes when timeout_test is set
  task automatic retrain_loss(bit timeout_test, int timeout_cfg);
    longint mark;
    string kind;
    int timeout = timeout_cfg == 0 ? 4096 : timeout_cfg;
    cfg_replay_timeout = 200;
    cfg_retrain_timeout = 16'(timeout_cfg);
    u_phy.set_retrain(0, 100, timeout_test ? RESULT_NONE : RESULT_FAIL, timeout_test ? RESULT_NONE : RESULT_FAIL);
    start();
    traffic_all(70);
    consumer_all(90, 3);
    run(2000);
    u_phy.set_corrupt_all(0, A, 1, 1);
    wait_signal(A, 1, 20000 + timeout, "link_down at end a after its retrain failed");
    if (retrain_requests[A] == 0) fail("end a went down without a retrain request");
    $display("end a: retrain requested at %0d, down at %0d", request_cycle[A], down_cycle[A]);
    if (timeout_test) begin
      measured($sformatf("retrain_timeout_down_cycles_a_%0d", timeout_cfg), real'(down_cycle[A] - request_cycle[A]));
      if (down_cycle[A] - request_cycle[A] < longint'(timeout) ||
          down_cycle[A] - request_cycle[A] > longint'(timeout) + 40)
        fail($sformatf("end a went down %0d cycles after its retrain request, the timeout is %0d",
                       down_cycle[A] - request_cycle[A], timeout));
    end else begin
      measured("retrain_fail_down_cycles_a", real'(cycle - u_phy.retrain_done_cycle[0][A]));
      if (cycle - u_phy.retrain_done_cycle[0][A] > 16)
        fail($sformatf("end a went down %0d cycles after the failed retrain", cycle - u_phy.retrain_done_cycle[0][A]));
    end
    mark = cycle;
    wait_signal(B, 1, 40000 + timeout, "link_down at end b after its partner went down");
    kind = timeout_test ? "timeout" : "fail";
    measured($sformatf("retrain_%s_partner_down_cycles", kind), real'(cycle - mark));
    mark = delivered_units(A) + delivered_units(B);
    run(3000);
    if (delivered_units(A) + delivered_units(B) != mark) fail("messages delivered after both ends went down");
    for (int e = 0; e < 2; e++)
      if (accepted_while_down[e] < 100)
        fail($sformatf("end %s accepted only %0d messages while down", end_name(e), accepted_while_down[e]));
    finish();
  endtask

  // the bridge contains end a: it goes down at once and its partner follows once it hears nothing
  task automatic test_contain();
    longint mark;
    cfg_replay_timeout = 200;
    cfg_retrain_timeout = 16'd600;
    start();
    traffic_all(70);
    consumer_all(90, 3);
    run(2000);
    mark = cycle;
    contain[A] <= 1'b1;
    wait_signal(A, 1, 4, "link_down at end a after containment");
    measured("contain_down_cycles_a", real'(cycle - mark));
    mark = cycle;
    wait_signal(B, 1, 18 * 200 + 2 * 600 + 200, "link_down at end b after its partner was contained");
    measured("contain_partner_down_cycles", real'(cycle - mark));
    mark = delivered_units(A) + delivered_units(B);
    run(3000);
    if (delivered_units(A) + delivered_units(B) != mark) fail("messages delivered after both ends went down");
    finish();
  endtask

  task automatic hold_case(int d);
    longint sent_before = monitor.sent_total[d];
    bit [`KMR_SEQ_W-1:0] seq_before = monitor.next_new[d];
    longint replays_before = monitor.replayed[d];
    for (int v = 0; v < VCS; v++) begin
      traffic(d, v, 100);
      traffic(1 - d, v, 40);
    end
    run(300);
    monitor.peak_outstanding[d] = 0;
    u_phy.set_ack_hold(0, 1 - d, 1);
    run(1500);
    measured($sformatf("replay_peak_outstanding_%s", dir_name(d)), real'(monitor.peak_outstanding[d]));
    $display("end %s sent %0d new flits from sequence %0d during the hold, %0d replayed", end_name(d),
             monitor.sent_total[d] - sent_before, seq_before, monitor.replayed[d] - replays_before);
    if (monitor.peak_outstanding[d] != `KMR_REPLAY_MAX_OUTSTANDING)
      fail($sformatf("end %s stopped at %0d unacknowledged flits, the limit is %0d", end_name(d),
                     monitor.peak_outstanding[d], `KMR_REPLAY_MAX_OUTSTANDING));
    u_phy.set_ack_hold(0, 1 - d, 0);
    run(1500);
  endtask

  task automatic test_replay_limit();
    cfg_replay_timeout = 16'hffff;
    start();
    consumer_all(100, 1);
    run(500);
    hold_case(A);
    run(333);
    hold_case(B);
    run(171);
    hold_case(A);
    if (monitor.sent_total[A] < 3 * SEQ_SPACE) fail("end a sent too few flits to wrap its sequence numbers");
    drain(5000);
    finish();
  endtask

  task automatic partner_reset_case(int e);
    longint released;
    rst[e] <= 1;
    run(10);
    rst[e] <= 0;
    @(negedge clk);
    released = cycle;
    wait_signal(1 - e, 1, 2000, $sformatf("link_down at end %s after end %s reset", end_name(1 - e), end_name(e)));
    measured($sformatf("partner_reset_down_cycles_%s", end_name(1 - e)), real'(cycle - released));
    $display("end %s reset released at cycle %0d, end %s link_down from cycle %0d", end_name(e), released,
             end_name(1 - e), down_cycle[1-e]);
    run(3000);
    $display("end %s after its reset: up %0d down %0d", end_name(e), link_up[e], link_down[e]);
  endtask

  task automatic test_partner_reset();
    cfg_replay_timeout = 200;
    start();
    traffic_all(70);
    consumer_all(90, 3);
    run(3000);
    partner_reset_case(B);

    // both ends reset bring the link back
    reset_ends(1, 1, 20);
    wait_up(2000);
    traffic_all(70);
    consumer_all(90, 3);
    run(3000);
    drain(5000);
    for (int d = 0; d < 2; d++)
      if (board.pending(d) != 0) fail($sformatf("%0d messages from %s lost after a reset of both ends",
                                                board.pending(d), end_name(d)));
    traffic_all(70);
    consumer_all(90, 3);
    run(2000);
    partner_reset_case(A);
    finish();
  endtask

  task automatic check_first_accept();
    longint delay;
    longint worst = 0;
    for (int e = 0; e < 2; e++) begin
      for (int v = 0; v < VCS; v++) begin
        if (first_accept[e][v] < 0) fail($sformatf("end %s accepted no %s after reset", end_name(e), vc_name(v)));
        delay = first_accept[e][v] - up_cycle[e];
        if (delay > worst) worst = delay;
      end
    end
    measured("reset_first_accept_cycles", real'(worst));
  endtask

  task automatic test_reset_both();
    cfg_replay_timeout = 200;
    for (int e = 0; e < 2; e++) for (int v = 0; v < VCS; v++) source[e][v].hold_in_reset = 1;
    start();
    traffic_all(80);
    consumer_all(90, 3);
    run(3000);
    reset_ends(1, 1, 10);
    wait_up(2000);
    run(200);
    check_first_accept();
    run(3000);
    rst[A] <= 1;
    run(4);
    rst[B] <= 1;
    run(6);
    rst[A] <= 0;
    run(4);
    rst[B] <= 0;
    wait_up(2000);
    run(200);
    check_first_accept();
    run(3000);
    drain(5000);
    finish();
  endtask

  task automatic test_dat_rate();
    longint beats_start[2];
    longint messages_start[2];
    longint ctrl_start[2];
    real lines;
    real messages;
    int window = 20000;
    cfg_replay_timeout = 200;
    check_drop_events = 1;
    start();
    for (int e = 0; e < 2; e++) begin
      traffic(e, VC_DAT, 100);
      traffic(e, VC_REQ, 50);
      traffic(e, VC_RSP, 50);
      traffic(e, VC_SNP, 0);
    end
    consumer_all(100, 1);
    run(2000);
    for (int d = 0; d < 2; d++) begin
      beats_start[d] = board.delivered[d][VC_DAT];
      messages_start[d] = board.delivered[d][VC_REQ] + board.delivered[d][VC_RSP];
      ctrl_start[d] = phy_kind(d, `KMR_FLIT_CTRL);
    end
    run(window);
    for (int d = 0; d < 2; d++) begin
      lines = real'(board.delivered[d][VC_DAT] - beats_start[d]) / 2.0 / real'(window);
      messages = real'(board.delivered[d][VC_REQ] + board.delivered[d][VC_RSP] - messages_start[d]) / real'(window);
      measured($sformatf("dat_lines_per_cycle_%s", dir_name(d)), lines);
      measured($sformatf("dat_riding_messages_per_cycle_%s", dir_name(d)), messages);
      measured($sformatf("dat_ctrl_flits_per_cycle_%s", dir_name(d)),
               real'(phy_kind(d, `KMR_FLIT_CTRL) - ctrl_start[d]) / real'(window));
      if (lines < 0.495) fail($sformatf("%0.4f lines per cycle from %s, the target is 0.5", lines, end_name(d)));
      if (messages < 0.95)
        fail($sformatf("%0.4f REQ and RSP messages per cycle from %s beside the data, 1.0 offered", messages,
                       end_name(d)));
    end
    drain(5000);
    check_latency("dat", 1);
    finish();
  endtask

  task automatic test_blackout();
    cfg_replay_timeout = 200;
    u_phy.set_retrain(0, 100, RESULT_OK, RESULT_OK);
    start();
    traffic_all(70);
    consumer_all(90, 3);
    run(2000);
    for (int d = 0; d < 2; d++) u_phy.set_corrupt_all(0, d, 1, 0);
    run(500);
    for (int d = 0; d < 2; d++) u_phy.set_corrupt_all(0, d, 0, 0);
    run(2000);
    u_phy.set_corrupt_all(0, B, 1, 0);
    run(700);
    u_phy.set_corrupt_all(0, B, 0, 0);
    run(2000);
    measured("blackout_retrains", real'(retrain_requests[A] + retrain_requests[B]));
    check_drop_events = retrain_requests[A] + retrain_requests[B] == 0;
    drain(5000);
    finish();
  endtask

  task automatic test_corrupt_heavy();
    cfg_replay_timeout = 150;
    u_phy.set_retrain(0, 80, RESULT_OK, RESULT_OK);
    start();
    for (int e = 0; e < 2; e++) for (int v = 0; v < VCS; v++) traffic(e, v, 30 + $urandom % 61);
    consumer_all(75, 8);
    for (int d = 0; d < 2; d++) u_phy.set_corrupt_rate(0, d, 100);
    run(40000);
    for (int d = 0; d < 2; d++) u_phy.set_corrupt_rate(0, d, 0);
    measured("corrupt_heavy_retrains", real'(retrain_requests[A] + retrain_requests[B]));
    check_drop_events = retrain_requests[A] + retrain_requests[B] == 0;
    drain(10000);
    finish();
  endtask

  task automatic test_default_replay_timeout();
    cfg_replay_timeout = 0;
    check_drop_events = 1;
    start();
    traffic_all(60);
    consumer_all(100, 1);
    run(2000);
    lost_nak_case(B, ANY_SEQUENCED, -1, "default");
    run(1500);
    drain(5000);
    finish();
  endtask

  // every virtual channel offered on every cycle, so none may wait past the bound
  task automatic test_full_load_latency();
    cfg_replay_timeout = 200;
    start();
    traffic_all(100);
    consumer_all(100, 1);
    run(20000);
    drain(5000);
    check_latency("full_load", 1);
    finish();
  endtask

  // one direction corrupted while both ends have traffic, so both may run out of replays
  task automatic test_retrain_both();
    int waited = 0;
    cfg_replay_timeout = 200;
    u_phy.set_retrain(0, 100, RESULT_OK, RESULT_OK);
    start();
    traffic_all(70);
    consumer_all(90, 3);
    run(2000);
    for (int d = 0; d < 2; d++) begin
      u_phy.set_corrupt_all(0, d, 1, 1);
      waited = 0;
      while (retrain_requests[d] == 0) tick(waited, 8000, $sformatf("a retrain request from end %s", end_name(d)));
      run(3000);
    end
    measured("retrain_both_requests_a", real'(retrain_requests[A]));
    measured("retrain_both_requests_b", real'(retrain_requests[B]));
    drain(5000);
    finish();
  endtask

  task automatic test_reset_in_retrain();
    int waited = 0;
    cfg_replay_timeout = 200;
    u_phy.set_retrain(0, 400, RESULT_OK, RESULT_OK);
    for (int e = 0; e < 2; e++) for (int v = 0; v < VCS; v++) source[e][v].hold_in_reset = 1;
    start();
    traffic_all(70);
    consumer_all(90, 3);
    run(2000);
    u_phy.set_corrupt_all(0, A, 1, 1);
    while (retrain_requests[A] == 0) tick(waited, 8000, "a retrain request from end a");
    run(50);
    reset_ends(1, 1, 10);
    wait_up(2000);
    run(200);
    check_first_accept();
    run(3000);
    drain(5000);
    finish();
  endtask

  // flits corrupted while the ends initialize, the handshake must still finish
  task automatic test_init_corrupt();
    longint released;
    longint hit = 0;
    cfg_replay_timeout = 200;
    for (int round = 0; round < 6; round++) begin
      for (int d = 0; d < 2; d++) u_phy.set_corrupt_rate(0, d, 3);
      reset_ends(1, 1, 20);
      released = cycle;
      wait_up(20000);
      for (int d = 0; d < 2; d++) u_phy.set_corrupt_rate(0, d, 0);
      measured($sformatf("init_corrupt_up_cycles_%0d", round), real'(cycle - released));
      traffic_all(60);
      consumer_all(90, 3);
      run(1500);
      drain(5000);
      if (board.lossy[A] || board.lossy[B]) fail("a link went down after an initialization with corrupted flits");
    end
    for (int d = 0; d < 2; d++)
      hit += phy_corrupted(d, `KMR_FLIT_INIT) + phy_corrupted(d, `KMR_FLIT_INIT_ACK);
    measured("init_corrupt_handshake_flits_corrupted", real'(hit));
    if (hit == 0) fail("no INIT or INIT_ACK flit was corrupted");
    finish();
  endtask

  // end A never receives an INIT_ACK, so it must come up on the first other flit of end B
  task automatic test_init_ack_lost();
    u_phy.drop_next(0, B, int'(`KMR_FLIT_INIT_ACK), 1 << 20);
    reset_ends(1, 1, 20);
    wait_up(2000);
    if (u_phy.dropped[0][B] == 0) fail("no INIT_ACK of end B was dropped");
    if (u_phy.carried[0][B][int'(`KMR_FLIT_INIT_ACK)] != u_phy.dropped[0][B])
      fail("an INIT_ACK of end B reached end A");
    u_phy.drop_next(0, B, int'(`KMR_FLIT_INIT_ACK), 0);
    measured("init_ack_lost_dropped", real'(u_phy.dropped[0][B]));
    traffic_all(60);
    consumer_all(90, 3);
    run(1500);
    drain(5000);
    if (board.lossy[A] || board.lossy[B]) fail("a link went down after an initialization without INIT_ACK");
    finish();
  endtask

  // a replay timeout shorter than the round trip replays flits that are on their way to be acknowledged
  task automatic test_short_timeout();
    cfg_replay_timeout = 24;
    u_phy.set_retrain(0, 64, RESULT_OK, RESULT_OK);
    start();
    consumer_all(75, 8);
    for (int d = 0; d < 2; d++) u_phy.set_corrupt_rate(0, d, 500);
    for (int burst = 0; burst < 20; burst++) begin
      traffic_all(burst % 2 == 0 ? 60 : 0);
      run(500 + $urandom % 500);
    end
    for (int d = 0; d < 2; d++) u_phy.set_corrupt_rate(0, d, 0);
    measured("short_timeout_replayed_flits_ab", real'(monitor.replayed[A]));
    measured("short_timeout_replayed_flits_ba", real'(monitor.replayed[B]));
    measured("short_timeout_retrains", real'(retrain_requests[A] + retrain_requests[B]));
    drain(5000);
    finish();
  endtask

  // random phases of load, stalls, error rates, lost NAKs, held acknowledgements and error bursts
  task automatic test_chaos();
    int phase_cycles;
    int choice;
    int phases;
    if (!$value$plusargs("phases=%d", phases)) phases = 40;
    cfg_replay_timeout = 16'(16 + $urandom % 400);
    u_phy.set_retrain(0, 20 + $urandom % 200, RESULT_OK, RESULT_OK);
    $display("chaos: replay timeout %0d", cfg_replay_timeout);
    start();
    for (int phase = 0; phase < phases; phase++) begin
      phase_cycles = 300 + $urandom % 1200;
      for (int e = 0; e < 2; e++) begin
        for (int v = 0; v < VCS; v++) begin
          traffic(e, v, $urandom % 4 == 0 ? 0 : 10 + $urandom % 91);
          consumer(e, v, 40 + $urandom % 61, 1 + $urandom % 20);
          sink[e][v].hold = v < VC_RSP && $urandom % 8 == 0;
        end
      end
      for (int d = 0; d < 2; d++) begin
        u_phy.set_ack_hold(0, d, 0);
        u_phy.set_corrupt_all(0, d, 0, 0);
        u_phy.set_corrupt_rate(0, d, $urandom % 3 == 0 ? 0 : 10 + $urandom % 3000);
      end
      choice = $urandom % 6;
      case (choice)
        0: u_phy.drop_next(0, $urandom % 2, int'(`KMR_FLIT_NAK), 1 + $urandom % 3);
        1: u_phy.corrupt_next(0, $urandom % 2, int'(`KMR_FLIT_DATA), $urandom % 2);
        2: u_phy.set_ack_hold(0, $urandom % 2, 1);
        3: u_phy.set_corrupt_all(0, $urandom % 2, 1, 1'($urandom % 2));
        default: ;
      endcase
      if (choice == 3) begin
        run(50 + $urandom % 600);
        for (int d = 0; d < 2; d++) u_phy.set_corrupt_all(0, d, 0, 0);
        run(phase_cycles);
      end else run(phase_cycles);
    end
    for (int d = 0; d < 2; d++) begin
      u_phy.set_ack_hold(0, d, 0);
      u_phy.set_corrupt_all(0, d, 0, 0);
      u_phy.set_corrupt_rate(0, d, 0);
      u_phy.drop_next(0, d, -1, 0);
    end
    measured("chaos_retrains", real'(retrain_requests[A] + retrain_requests[B]));
    measured("chaos_replayed_flits", real'(monitor.replayed[A] + monitor.replayed[B]));
    drain(20000);
    finish();
  endtask

  // flit toward end e that it takes ahead cycles after the next rising edge, read from the phy pipe
  function automatic bit arriving_valid(int e, int ahead);
    if (ahead == 0) return phy_rx_valid[e];
    return u_phy.pipe_valid[0][1-e][LATENCY-1-ahead];
  endfunction

  function automatic flit_t arriving_flit(int e, int ahead);
    if (ahead == 0) return phy_rx_flit[e];
    return u_phy.pipe_flit[0][1-e][LATENCY-1-ahead];
  endfunction

  // an IDLE flit arriving next, then only unsequenced flits, then the flit that end e expects
  function automatic bit late_nak_chance(int e, int gap);
    flit_t flit;
    if (!arriving_valid(e, 0)) return 0;
    flit = arriving_flit(e, 0);
    if (!flit_crc_good(flit) || flit_type(flit) != `KMR_FLIT_IDLE) return 0;
    for (int ahead = 1; ahead < gap; ahead++) begin
      if (!arriving_valid(e, ahead)) return 0;
      if (flit_sequenced(arriving_flit(e, ahead))) return 0;
    end
    if (!arriving_valid(e, gap)) return 0;
    flit = arriving_flit(e, gap);
    return flit_crc_good(flit) && flit_sequenced(flit) && flit[`KMR_FLIT_SEQ] == monitor.expected[1-e];
  endfunction

  // The IDLE flit opens an error episode at end e, and the flit that ends it arrives gap cycles
  // later. The monitor fails a NAK that leaves in a flit already acknowledging the flit it names.
  task automatic late_nak_case(int e, int gap);
    flit_t flit;
    longint naks_before;
    bit [`KMR_SEQ_W-1:0] seq;
    int waited = 0;
    while (!late_nak_chance(e, gap))
      tick(waited, 20000, $sformatf("an IDLE flit toward end %s %0d cycles before a new flit", end_name(e), gap));
    flit = arriving_flit(e, gap);
    seq = flit[`KMR_FLIT_SEQ];
    naks_before = monitor.naks[e];
    rx_inject_flit[e] = arriving_flit(e, 0) ^ `KMR_FLIT_W'(1);
    rx_inject[e] = 1;
    @(negedge clk);
    rx_inject[e] = 0;
    run(40);
    $display("end %s: IDLE corrupted %0d cycles before flit %0d, %0d NAKs sent", end_name(e), gap, seq,
             monitor.naks[e] - naks_before);
    measured($sformatf("late_nak_naks_%s_gap%0d", end_name(e), gap), real'(monitor.naks[e] - naks_before));
  endtask

  task automatic test_late_nak();
    cfg_replay_timeout = 200;
    check_drop_events = 1;
    start();
    consumer_all(100, 1);
    traffic(A, VC_REQ, 3);
    traffic(B, VC_REQ, 3);
    run(500);
    for (int round = 0; round < 3; round++) begin
      for (int gap = 1; gap <= 6; gap++) begin
        late_nak_case(A, gap);
        run(200);
        late_nak_case(B, gap);
        run(200);
      end
    end
    drain(5000);
    finish();
  endtask

  // the IDLE flit about to reach end e turned into a NAK of its partner naming seq
  task automatic inject_nak(int e, bit [`KMR_SEQ_W-1:0] seq);
    flit_t flit;
    int waited = 0;
    while (!(arriving_valid(e, 0) && flit_crc_good(arriving_flit(e, 0)) &&
             flit_type(arriving_flit(e, 0)) == `KMR_FLIT_IDLE))
      tick(waited, 1000, $sformatf("an IDLE flit toward end %s", end_name(e)));
    flit = arriving_flit(e, 0);
    flit[`KMR_FLIT_TYPE] = `KMR_FLIT_NAK;
    flit[`KMR_NAK_SEQ] = seq;
    rx_inject_flit[e] = flit_seal(flit);
    rx_inject[e] = 1;
    @(negedge clk);
    rx_inject[e] = 0;
  endtask

  // NAKs naming a flit already acknowledged (up to 20 behind) or one 60 to 120 past the next new one
  task automatic ignored_naks(int e, int count, string window);
    bit [`KMR_SEQ_W-1:0] acked = monitor.last_ack[e];
    bit [`KMR_SEQ_W-1:0] next = monitor.next_new[e];
    bit [`KMR_SEQ_W-1:0] seq;
    longint runs_before = monitor.replay_runs[e];
    longint replays_before = evt_count[e][EVT_REPLAY];
    longint requests_before = retrain_requests[e];
    for (int i = 0; i < count; i++) begin
      if (i % 2 == 0) seq = acked - `KMR_SEQ_W'($urandom % 21);
      else seq = next + `KMR_SEQ_W'(60 + $urandom % 61);
      inject_nak(e, seq);
      run(40);
      if (monitor.replay_runs[e] != runs_before || evt_count[e][EVT_REPLAY] != replays_before)
        fail($sformatf("end %s replayed after NAK %0d with %s, acknowledged to %0d and next new flit %0d",
                       end_name(e), seq, window, acked, next));
    end
    if (retrain_requests[e] != requests_before)
      fail($sformatf("end %s asked for a retrain after NAKs outside its window", end_name(e)));
  endtask

  // end e holds unacknowledged DATA flits while its partner's acknowledgement is held on the phy
  task automatic nak_window_case(int e);
    bit [`KMR_SEQ_W-1:0] acked;
    longint runs_before;
    longint replays_before;
    u_phy.set_ack_hold(0, 1 - e, 1);
    traffic(e, VC_DAT, 100);
    run(12);
    traffic(e, VC_DAT, 0);
    run(100);
    if (monitor.outstanding(e) < 4)
      fail($sformatf("end %s holds only %0d unacknowledged flits", end_name(e), monitor.outstanding(e)));
    $display("end %s: acknowledged to %0d, next new flit %0d", end_name(e), monitor.last_ack[e],
             monitor.next_new[e]);
    ignored_naks(e, 12, "flits unacknowledged");

    // the oldest unacknowledged flit is in the window
    acked = monitor.last_ack[e];
    runs_before = monitor.replay_runs[e];
    replays_before = evt_count[e][EVT_REPLAY];
    inject_nak(e, acked + 1'b1);
    run(40);
    if (monitor.replay_runs[e] == runs_before || monitor.last_replay_seq[e] != monitor.next_new[e] - 1'b1)
      fail($sformatf("end %s did not replay its flits after NAK %0d", end_name(e), acked + 1'b1));
    if (evt_count[e][EVT_REPLAY] != replays_before + 1)
      fail($sformatf("end %s pulsed evt_replay %0d times for one NAK", end_name(e),
                     evt_count[e][EVT_REPLAY] - replays_before));

    u_phy.set_ack_hold(0, 1 - e, 0);
    run(300);
    if (monitor.outstanding(e) != 0)
      fail($sformatf("end %s holds %0d unacknowledged flits after the hold", end_name(e), monitor.outstanding(e)));
    ignored_naks(e, 6, "nothing unacknowledged");
  endtask

  task automatic test_nak_window();
    cfg_replay_timeout = 16'hffff;
    start();
    consumer_all(100, 1);
    run(500);
    nak_window_case(A);
    run(300);
    nak_window_case(B);
    drain(5000);
    finish();
  endtask

  // zlib crc32 of the bytes "123456789" followed by 51 zero bytes
  localparam bit [31:0] CRC_CHECK = 32'h285969db;

  initial begin
    int unsigned seed;
    flit_t probe;

    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($urandom(seed));

    board = new();
    monitor = new(LATENCY);
    for (int e = 0; e < 2; e++) begin
      rst[e] = 1;
      rx_inject[e] = 0;
      rx_inject_flit[e] = '0;
      last_rst[e] = 0;
      last_up[e] = 0;
      last_down[e] = 0;
      last_request[e] = 0;
      retrain_requests[e] = 0;
      request_cycle[e] = -1;
      awaiting_done[e] = 0;
      down_run[e] = 0;
      up_cycle[e] = -1;
      down_cycle[e] = -1;
      accepted_while_down[e] = 0;
      for (int k = 0; k < 3; k++) evt_count[e][k] = 0;
      for (int v = 0; v < VCS; v++) begin
        source[e][v] = new(e, v);
        sink[e][v] = new();
        first_accept[e][v] = -1;
        blocked[e][v] = 0;
        s_valid[e][v] = 0;
        m_ready[e][v] = 0;
      end
      for (int v = 0; v < MSG_VCS; v++) s_msg[e][v] = '0;
      s_dat_hdr[e] = '0;
      s_dat_beat[e] = '0;
    end
    cfg_replay_timeout = 200;
    cfg_retrain_timeout = 2000;
    check_drop_events = 0;

    probe = '0;
    for (int i = 0; i < 9; i++) probe[8*i+:8] = 8'h31 + 8'(i);
    if (flit_crc(probe) != CRC_CHECK)
      fail($sformatf("zlib crc32 over DPI gives %h, expected %h", flit_crc(probe), CRC_CHECK));

    case (test_name)
      "credits": test_credits();
      "clean": test_clean();
      "corrupt": test_corrupt();
      "lost_nak": test_lost_nak();
      "drop_count": test_drop_count();
      "retrain": test_retrain();
      "retrain_fail": retrain_loss(0, 2000);
      "retrain_timeout": retrain_loss(1, 600);
      "default_retrain_timeout": retrain_loss(1, 0);
      "default_replay_timeout": test_default_replay_timeout();
      "full_load_latency": test_full_load_latency();
      "retrain_both": test_retrain_both();
      "reset_in_retrain": test_reset_in_retrain();
      "init_corrupt": test_init_corrupt();
      "init_ack_lost": test_init_ack_lost();
      "short_timeout": test_short_timeout();
      "chaos": test_chaos();
      "replay_limit": test_replay_limit();
      "partner_reset": test_partner_reset();
      "reset_both": test_reset_both();
      "dat_rate": test_dat_rate();
      "blackout": test_blackout();
      "corrupt_heavy": test_corrupt_heavy();
      "contain": test_contain();
      "late_nak": test_late_nak();
      "nak_window": test_nak_window();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  end

endmodule
