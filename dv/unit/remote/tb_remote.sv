`include "kmr_defs.vh"

module tb_remote;

  localparam int SLICE = 1;
  localparam int LTTS = `KMR_LTT_REQ_ENTRIES;
  localparam int RTS = `KMR_RT_ENTRIES;
  localparam int WBS = `KMR_WB_ENTRIES;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int BEAT_W = `KMR_BEAT_W;
  localparam int MSG_W = `KMR_LMSG_W;
  localparam int HDR_W = `KMR_LDAT_HDR_W;
  localparam int WB_INDEX_W = $clog2(WBS);
  localparam int DESTS = 4;
  localparam int LOCAL = 3;
  localparam longint DRAIN_LIMIT = 20000;
  // cycles after a link goes down by which its entries have failed and its messages have left
  localparam longint FAIL_LIMIT = 4 * RTS + 32;
  localparam longint SEARCH_LIMIT = 16;
  localparam longint SILENT_LIMIT = 200;
  // first cycle in which the model sees a link down that the test takes down at down_at
  localparam longint DOWN_SEEN = 2;

  localparam int OP_RD_SHARED = int'(`KMR_LOP_RD_SHARED);
  localparam int OP_RD_UNIQUE = int'(`KMR_LOP_RD_UNIQUE);
  localparam int OP_WRITE_BACK = int'(`KMR_LOP_WRITE_BACK);
  localparam int OP_EVICT = int'(`KMR_LOP_EVICT);
  localparam int OP_WB_GO = int'(`KMR_LOP_WB_GO);
  localparam int OP_COMP_ACK = int'(`KMR_LOP_COMP_ACK);
  localparam int OP_DATA = int'(`KMR_LOP_DATA);
  localparam int OP_SNP_RESP_DATA = int'(`KMR_LOP_SNP_RESP_DATA);
  localparam int OP_WB_DATA = int'(`KMR_LOP_WB_DATA);

  // engine view of an LTT request entry
  localparam int LTT_IDLE = 0;
  localparam int LTT_OFFERED = 1;
  localparam int LTT_WAITING = 2;
  localparam int LTT_GRANTED = 3;
  localparam int LTT_PROBED = 4;

  // home view of a writeback
  localparam int WB_ACCEPTED = 0;
  localparam int WB_AT_HOME = 1;
  localparam int WB_SNOOPED = 2;
  localparam int WB_GO_SENT = 3;
  localparam int WB_DONE = 4;

  typedef logic [BEAT_W-1:0] beat_t;

  typedef struct {
    int op;
    logic [LINE_W-1:0] line;
    int owner;
  } order_t;

  typedef struct {
    int ltt;
    logic [LINE_W-1:0] line;
    int link;
    int rt;
    int ht;
    int state;
    bit err;
    beat_t data[2];
    bit poison[2];
    bit acked;
    bit done;
  } read_t;

  typedef struct {
    logic [LINE_W-1:0] line;
    int link;
    int wb;
    int ht;
    int state;
    bit cancelled;
    beat_t data[2];
    bit poison[2];
    int snoop_link;
    int snoop_tag;
    int snoop_src_tag;
    int snoop_beats;
    int wbdata_beats;
    longint since;
  } writeback_t;

  typedef struct {
    int link;
    logic [HDR_W-1:0] hdr;
    beat_t beat;
  } dat_beat_t;

  logic clk = 1'b0;
  logic rst;
  always #2 clk = ~clk;

  string mode;
  int seed;
  longint cycles_limit;
  longint cycle;
  logic [1:0] socket_id;
  logic [2:0] link_down;

  // dut ports
  logic s_esc_valid;
  logic s_esc_ready;
  logic [5:0] s_esc_index;
  logic [LINE_W-1:0] s_esc_line;
  logic s_esc_unique;
  logic s_upgrade_valid;
  logic [5:0] s_upgrade_index;
  logic s_upgrade_unique;
  logic m_grant_valid;
  logic m_grant_ready;
  logic [5:0] m_grant_index;
  logic [1:0] m_grant_state;
  logic m_grant_err;
  logic m_grant_beat;
  beat_t m_grant_data;
  logic m_grant_poison;
  logic s_ack_valid;
  logic s_ack_ready;
  logic [5:0] s_ack_index;
  logic s_wb_valid;
  logic s_wb_ready;
  logic [LINE_W-1:0] s_wb_line;
  logic s_wb_beat;
  beat_t s_wb_data;
  logic s_wb_poison;
  logic m_wb_room;
  logic s_evict_valid;
  logic s_evict_ready;
  logic [LINE_W-1:0] s_evict_line;
  logic [LINE_W-1:0] s_wbq_line;
  logic m_wbq_hit;
  logic [WB_INDEX_W-1:0] m_wbq_index;
  logic s_wbsnp_valid;
  logic s_wbsnp_ready;
  logic [WB_INDEX_W-1:0] s_wbsnp_index;
  logic [1:0] s_wbsnp_link;
  logic [7:0] s_wbsnp_tag;
  logic [7:0] s_wbsnp_src_tag;
  logic [DESTS-1:0] m_ln_req_valid;
  logic [DESTS-1:0] m_ln_req_ready;
  logic [DESTS*MSG_W-1:0] m_ln_req_msg;
  logic m_ln_rsp_valid;
  logic m_ln_rsp_ready;
  logic [1:0] m_ln_rsp_link;
  logic [MSG_W-1:0] m_ln_rsp_msg;
  logic m_ln_dat_valid;
  logic m_ln_dat_ready;
  logic [1:0] m_ln_dat_link;
  logic [HDR_W-1:0] m_ln_dat_hdr;
  beat_t m_ln_dat_beat;
  logic s_ln_rsp_valid;
  logic s_ln_rsp_ready;
  logic [1:0] s_ln_rsp_link;
  logic [MSG_W-1:0] s_ln_rsp_msg;
  logic s_ln_dat_valid;
  logic s_ln_dat_ready;
  logic [1:0] s_ln_dat_link;
  logic [HDR_W-1:0] s_ln_dat_hdr;
  beat_t s_ln_dat_beat;
  logic [`KMR_REMOTE_ERR_SOURCES-1:0] m_err_protocol;
  logic [19:0] cfg_timeout_req;
  logic [2:0] m_contain_link;
  logic m_timeout_valid;
  logic m_timeout_ready;
  logic [1:0] m_timeout_link;
  logic [LINE_W-1:0] m_timeout_line;
  logic m_lost_valid;
  logic m_lost_ready;
  logic [LINE_W-1:0] m_lost_line;

  kmr_remote dut (
      .clk(clk),
      .rst(rst),
      .slice_id(2'(SLICE)),
      .socket_id(socket_id),
      .link_down(link_down),
      .cfg_timeout_req(cfg_timeout_req),
      .s_esc_valid(s_esc_valid),
      .s_esc_ready(s_esc_ready),
      .s_esc_index(s_esc_index),
      .s_esc_line(s_esc_line),
      .s_esc_unique(s_esc_unique),
      .s_upgrade_valid(s_upgrade_valid),
      .s_upgrade_index(s_upgrade_index),
      .s_upgrade_unique(s_upgrade_unique),
      .m_grant_valid(m_grant_valid),
      .m_grant_ready(m_grant_ready),
      .m_grant_index(m_grant_index),
      .m_grant_state(m_grant_state),
      .m_grant_err(m_grant_err),
      .m_grant_beat(m_grant_beat),
      .m_grant_data(m_grant_data),
      .m_grant_poison(m_grant_poison),
      .s_ack_valid(s_ack_valid),
      .s_ack_ready(s_ack_ready),
      .s_ack_index(s_ack_index),
      .s_wb_valid(s_wb_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_line(s_wb_line),
      .s_wb_beat(s_wb_beat),
      .s_wb_data(s_wb_data),
      .s_wb_poison(s_wb_poison),
      .m_wb_room(m_wb_room),
      .s_evict_valid(s_evict_valid),
      .s_evict_ready(s_evict_ready),
      .s_evict_line(s_evict_line),
      .s_wbq_line(s_wbq_line),
      .m_wbq_hit(m_wbq_hit),
      .m_wbq_index(m_wbq_index),
      .s_wbsnp_valid(s_wbsnp_valid),
      .s_wbsnp_ready(s_wbsnp_ready),
      .s_wbsnp_index(s_wbsnp_index),
      .s_wbsnp_link(s_wbsnp_link),
      .s_wbsnp_tag(s_wbsnp_tag),
      .s_wbsnp_src_tag(s_wbsnp_src_tag),
      .m_ln_req_valid(m_ln_req_valid),
      .m_ln_req_ready(m_ln_req_ready),
      .m_ln_req_msg(m_ln_req_msg),
      .m_ln_rsp_valid(m_ln_rsp_valid),
      .m_ln_rsp_ready(m_ln_rsp_ready),
      .m_ln_rsp_link(m_ln_rsp_link),
      .m_ln_rsp_msg(m_ln_rsp_msg),
      .m_ln_dat_valid(m_ln_dat_valid),
      .m_ln_dat_ready(m_ln_dat_ready),
      .m_ln_dat_link(m_ln_dat_link),
      .m_ln_dat_hdr(m_ln_dat_hdr),
      .m_ln_dat_beat(m_ln_dat_beat),
      .s_ln_rsp_valid(s_ln_rsp_valid),
      .s_ln_rsp_ready(s_ln_rsp_ready),
      .s_ln_rsp_link(s_ln_rsp_link),
      .s_ln_rsp_msg(s_ln_rsp_msg),
      .s_ln_dat_valid(s_ln_dat_valid),
      .s_ln_dat_ready(s_ln_dat_ready),
      .s_ln_dat_link(s_ln_dat_link),
      .s_ln_dat_hdr(s_ln_dat_hdr),
      .s_ln_dat_beat(s_ln_dat_beat),
      .m_contain_link(m_contain_link),
      .m_timeout_valid(m_timeout_valid),
      .m_timeout_ready(m_timeout_ready),
      .m_timeout_link(m_timeout_link),
      .m_timeout_line(m_timeout_line),
      .m_lost_valid(m_lost_valid),
      .m_lost_ready(m_lost_ready),
      .m_lost_line(m_lost_line),
      .m_err_protocol(m_err_protocol)
  );

  // traffic knobs, in percent per cycle
  int esc_rate;
  int upgrade_rate;
  int wb_rate;
  int evict_rate;
  int snoop_rate;
  int ready_rate;
  int local_share;
  int reuse_rate;
  logic [LINE_W-1:0] recent_lines[$];
  int protocol_rate;
  longint down_at;
  longint reset_every;
  // a home that stops answering before its link goes down, and beats still arriving from it after
  int hold_link;
  longint hold_at;
  longint hold_until;
  longint local_longest;
  bit stale_beats;
  // a held home is contained by its request timeout rather than at down_at
  bit contain_by_timeout;
  longint contained_at;
  longint n_timeouts;
  longint n_lost;
  longint n_lost_intake;
  longint n_lost_buffered;
  longint n_lost_expected;
  // the loss comes while the WbData of a writeback to that home leaves
  bit down_in_wbdata;
  longint dat_stall_until;
  int down_link;
  // One link takes no request for thousands of cycles, as in a retrain, while requests and
  // writebacks for the other homes keep completing. The engine model keeps the reads and
  // writebacks it has open for the held home below the counts that would fill the remote side.
  // Evicts go to the held home as well only when evict_hold is set, and those beyond its queue of
  // EVICT_QUEUE are dropped, while the Evicts of the other homes keep leaving.
  int req_hold_link;
  bit evict_hold;
  longint req_hold_at;
  longint req_hold_until;
  longint req_hold_windows;
  longint hold_requests[DESTS];
  longint hold_compacks[DESTS];
  longint hold_wbdata[DESTS];
  longint hold_evicts[DESTS];
  longint hold_dropped;
  // Evicts taken and not yet sent, per home, and those dropped because the queue was full
  localparam int EVICT_QUEUE = 8;
  int evicts_waiting[DESTS];
  longint n_evict_dropped;

  // engine model
  int ltt_state[LTTS];
  int ltt_link[LTTS];
  logic [LINE_W-1:0] ltt_line[LTTS];
  bit ltt_unique[LTTS];
  bit ltt_seen[LTTS][2];
  int ltt_read[LTTS];
  longint ltt_since[LTTS];
  // cycle of the first request for RdUnique after allocation, -1 without one
  longint ltt_upgraded[LTTS];
  // cycle in which each home's current request was first offered, and whether it is still offered
  longint offer_start[DESTS];
  bit offer_held[DESTS];
  longint ltt_wait_start[LTTS];
  int ack_queue[$];
  longint ack_due[$];
  order_t expected[DESTS][$];
  bit wb_second;
  int wb_owner;

  // home model
  read_t reads[int];
  writeback_t wbs[int];
  int read_count;
  int wb_count;
  int ht_next;
  dat_beat_t dat_pending[$];
  longint dat_due[$];
  logic [MSG_W-1:0] go_queue[$];
  int go_link_queue[$];
  longint go_due[int];
  int wb_of_tag[int];

  // Protocol injections, each bogus transfer one error however many meet in a cycle. The remote side
  // reports a bad CompAck a cycle later than a bad WbGo or Data beat, and the counts allow for it.
  int errors_expected;
  int errors_seen;
  int n_errors_together;
  bit ack_bogus;
  bit go_bogus;
  bit dat_bogus;

  // counters
  longint n_esc;
  longint n_upgrade;
  longint n_upgraded_sent;
  longint n_wb;
  longint n_evict;
  longint n_grant_beats;
  longint n_error_beats;
  longint n_compack;
  longint n_wbdata;
  longint n_cancelled;
  longint n_snoops;
  logic [31:0] n_snoops_driven;
  longint n_wbq_checks;
  longint n_wbq_hits;
  longint n_resets;
  longint n_first_cycle;
  longint n_same_line;
  longint n_lost_waiting;
  longint n_lost_wbs;
  longint max_fail_wait;
  logic [LINE_W-1:0] last_line[DESTS];

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, "tb_remote");
  endtask

  function automatic int link_of(input logic [LINE_W-1:0] line);
    int home;
    home = int'(line[39:38]);
    if (home == int'(socket_id)) return LOCAL;
    return (home - int'(socket_id) - 1 + 4) % 4;
  endfunction

  // The remote side takes link_down through a register and acts on it one cycle later. The model's
  // view is link_down as the remote side saw it in the cycle whose transfers are being sampled.
  logic [2:0] link_down_seen;
  logic [2:0] link_down_last;

  function automatic bit down(input int link);
    return link != LOCAL && link_down_seen[link];
  endfunction

  // a home that has stopped answering, its link still up
  function automatic bit held(input int link);
    return hold_link >= 0 && link == hold_link && cycle >= hold_at && !down(link)
        && (hold_until == 0 || cycle < hold_until);
  endfunction

  // a down link on which nothing may leave any more
  function automatic bit silent(input int link);
    return down(link) && down_at != 0 && cycle > down_at + SILENT_LIMIT;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < BEAT_W / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    line = LINE_W'({$urandom, $urandom});
    if ($urandom_range(99) < local_share) line[39:38] = socket_id;
    return line;
  endfunction

  function automatic bit line_in_buffer(input logic [LINE_W-1:0] line);
    foreach (wbs[id]) if (wbs[id].line == line && wbs[id].state != WB_DONE) return 1;
    return 0;
  endfunction

  // clear every model and every driven input
  task automatic clear_models();
    for (int ltt = 0; ltt < LTTS; ltt++) begin
      ltt_state[ltt] = LTT_IDLE;
      ltt_seen[ltt][0] = 0;
      ltt_seen[ltt][1] = 0;
    end
    ack_queue.delete();
    ack_due.delete();
    recent_lines.delete();
    for (int dest = 0; dest < DESTS; dest++) expected[dest].delete();
    offer_held = '{default: 0};
    evicts_waiting = '{default: 0};
    reads.delete();
    wbs.delete();
    dat_pending.delete();
    dat_due.delete();
    go_queue.delete();
    go_link_queue.delete();
    go_due.delete();
    wb_of_tag.delete();
    wb_second = 0;
    search_due = 0;
    ack_bogus = 0;
    go_bogus = 0;
    dat_bogus = 0;
    errors_expected = 0;
    errors_seen = 0;
    s_esc_valid <= 1'b0;
    s_upgrade_valid <= 1'b0;
    s_upgrade_unique <= 1'b1;
    s_ack_valid <= 1'b0;
    s_wb_valid <= 1'b0;
    s_evict_valid <= 1'b0;
    s_wbsnp_valid <= 1'b0;
    s_ln_rsp_valid <= 1'b0;
    s_ln_dat_valid <= 1'b0;
  endtask

  // a line offered while the buffer reports room is taken within a few cycles
  int room_waits;

  // engine side handshakes, in the order the remote side queues them within a cycle
  task automatic engine_sample();
    if (s_wb_valid && !s_wb_beat && m_wb_room && !s_wb_ready && !down(link_of(s_wb_line))) begin
      room_waits++;
      if (room_waits > 8) fail("a line offered with room in the writeback buffer was not taken");
    end else begin
      room_waits = 0;
    end
    if (s_wb_valid && s_wb_ready) begin
      if (!s_wb_beat) begin
        int id;
        writeback_t record;
        recent_lines.push_back(s_wb_line);
        if (recent_lines.size() > 4) void'(recent_lines.pop_front());
        id = wb_count;
        wb_count++;
        record.line = s_wb_line;
        record.link = link_of(s_wb_line);
        record.wb = -1;
        record.ht = -1;
        record.state = down(record.link) ? WB_DONE : WB_ACCEPTED;
        if (down(record.link)) n_lost_intake++;
        record.cancelled = 0;
        record.data[0] = s_wb_data;
        record.poison[0] = s_wb_poison;
        record.snoop_beats = 0;
        record.wbdata_beats = 0;
        record.since = cycle;
        wbs[id] = record;
        wb_owner = id;
        if (!down(record.link)) expected[record.link].push_back('{OP_WRITE_BACK, s_wb_line, id});
        n_wb++;
      end else begin
        wbs[wb_owner].data[1] = s_wb_data;
        wbs[wb_owner].poison[1] = s_wb_poison;
      end
    end
    if (s_evict_valid && s_evict_ready) begin
      int link = link_of(s_evict_line);
      recent_lines.push_back(s_evict_line);
      if (recent_lines.size() > 4) void'(recent_lines.pop_front());
      if (!down(link)) begin
        if (evicts_waiting[link] >= EVICT_QUEUE) begin
          n_evict_dropped++;
          if (req_holding()) hold_dropped++;
        end else begin
          expected[link].push_back('{OP_EVICT, s_evict_line, -1});
          evicts_waiting[link]++;
        end
      end
      n_evict++;
    end
    // a message that leaves in the cycle of the request keeps its op
    if (s_upgrade_valid && ltt_state[s_upgrade_index] == LTT_WAITING
        && ltt_upgraded[s_upgrade_index] < 0) begin
      ltt_upgraded[s_upgrade_index] = cycle;
      n_upgrade++;
    end
    if (s_esc_valid && s_esc_ready) begin
      int ltt = int'(s_esc_index);
      ltt_state[ltt] = LTT_WAITING;
      ltt_seen[ltt][0] = 0;
      ltt_seen[ltt][1] = 0;
      ltt_read[ltt] = -1;
      ltt_since[ltt] = cycle;
      ltt_wait_start[ltt] = cycle;
      ltt_upgraded[ltt] = -1;
      if (!down(ltt_link[ltt])) begin
        expected[ltt_link[ltt]].push_back('{s_esc_unique ? OP_RD_UNIQUE : OP_RD_SHARED, s_esc_line, ltt});
      end
      n_esc++;
    end

    // grants, each beat exactly once, beat 0 first
    if (m_grant_valid && m_grant_ready) begin
      int ltt = int'(m_grant_index);
      int beat = int'(m_grant_beat);
      bit error_form;
      if (ltt_state[ltt] != LTT_WAITING) fail($sformatf("grant for LTT %0d that waits for none", ltt));
      if (ltt_seen[ltt][beat]) fail($sformatf("grant beat %0d of LTT %0d twice", beat, ltt));
      if (beat == 1 && !ltt_seen[ltt][0]) fail($sformatf("grant beat 1 of LTT %0d before beat 0", ltt));
      error_form = m_grant_err && m_grant_state == `KMR_LST_I && m_grant_poison && m_grant_data == '0;
      if (ltt_read[ltt] >= 0 && !(down(ltt_link[ltt]) && error_form)) begin
        read_t record = reads[ltt_read[ltt]];
        if (m_grant_state != 2'(record.state) || m_grant_err != record.err
            || m_grant_data != record.data[beat] || m_grant_poison != record.poison[beat]) begin
          fail($sformatf("grant beat %0d of LTT %0d differs from the Data sent", beat, ltt));
        end
      end else if (!error_form || !down(ltt_link[ltt])) begin
        fail($sformatf("grant for LTT %0d without Data and with its link up", ltt));
      end else begin
        n_error_beats++;
      end
      ltt_seen[ltt][beat] = 1;
      n_grant_beats++;
      if (ltt_seen[ltt][0] && ltt_seen[ltt][1]) begin
        ltt_state[ltt] = LTT_GRANTED;
        ack_queue.push_back(ltt);
        ack_due.push_back(cycle + $urandom_range(12));
      end
    end

    // core CompAck
    if (s_ack_valid && s_ack_ready) begin
      int ltt = int'(s_ack_index);
      if (ltt_state[ltt] == LTT_GRANTED) begin
        if (ltt_read[ltt] >= 0) begin
          if (down(ltt_link[ltt])) reads[ltt_read[ltt]].done = 1;
          else reads[ltt_read[ltt]].acked = 1;
        end
        ltt_state[ltt] = LTT_IDLE;
      end else if (ltt_state[ltt] == LTT_PROBED) begin
        ltt_state[ltt] = LTT_IDLE;
      end
    end

    if (s_wbsnp_valid && s_wbsnp_ready) begin
      n_snoops++;
    end
  endtask

  // home side of every link and of the loopback
  task automatic home_sample();
    // Requests leave on the stream of their home. Reads, WriteBacks and Evicts each leave in
    // decision order, and a message never leaves ahead of an earlier message of its own line,
    // except a WriteBack or Evict ahead of a read, a pair that the engine never hands over.
    for (int link = 0; link < DESTS; link++) begin
      if (m_ln_req_valid[link] && !offer_held[link]) offer_start[link] = cycle;
      offer_held[link] = m_ln_req_valid[link] && !m_ln_req_ready[link];
      if (!(m_ln_req_valid[link] && m_ln_req_ready[link])) continue;
      begin
      logic [MSG_W-1:0] msg = m_ln_req_msg[link*MSG_W+:MSG_W];
      int op = int'(msg[`KMR_LMSG_OP]);
      int src_tag = int'(msg[`KMR_LMSG_SRC_TAG]);
      int kind = op == OP_RD_UNIQUE ? OP_RD_SHARED : op;
      if (link_of(msg[`KMR_LMSG_LINE]) != link) fail($sformatf("request for another home on link %0d", link));
      if (silent(link)) fail($sformatf("request on link %0d long after it went down", link));
      if (!down(link)) begin
        order_t head;
        int pick = -1;
        foreach (expected[link][index]) begin
          int decided = expected[link][index].op == OP_RD_UNIQUE ? OP_RD_SHARED : expected[link][index].op;
          if (pick < 0 && decided == kind) pick = index;
        end
        if (pick < 0) fail($sformatf("request on link %0d that was never decided", link));
        head = expected[link][pick];
        for (int index = 0; index < pick; index++) begin
          if (expected[link][index].line == head.line && (kind == OP_RD_SHARED
              || !(expected[link][index].op inside {OP_RD_SHARED, OP_RD_UNIQUE})))
            fail($sformatf("link %0d: op %0d of line %h ahead of an earlier message of its line", link, op, head.line));
        end
        expected[link].delete(pick);
        if (head.op == OP_RD_SHARED && head.owner >= 0 && ltt_upgraded[head.owner] >= 0
            && ltt_upgraded[head.owner] < offer_start[link]) begin
          head.op = OP_RD_UNIQUE;
          n_upgraded_sent++;
        end
        if (head.op != op || head.line != msg[`KMR_LMSG_LINE]) begin
          fail($sformatf("link %0d: op %0d line %h where op %0d line %h was decided first", link, op,
                         msg[`KMR_LMSG_LINE], head.op, head.line));
        end
        if (msg[`KMR_LMSG_TAG] != 0 || msg[63:60] != 0) fail("request with a TAG, STATE, ERR or HIT");
        if ((op == OP_RD_SHARED || op == OP_RD_UNIQUE) && last_line[link] == head.line) n_same_line++;
        last_line[link] = head.line;
        if (op == OP_RD_SHARED || op == OP_RD_UNIQUE) begin
          int id;
          read_t record;
          id = read_count;
          read_count++;
          if (src_tag >> 6 != SLICE || (src_tag & 63) >= RTS) fail($sformatf("request SRC_TAG %h", src_tag));
          record.ltt = head.owner;
          record.line = head.line;
          record.link = link;
          record.rt = src_tag;
          record.ht = ht_next & 255;
          ht_next++;
          record.err = $urandom_range(9) == 0;
          record.state = record.err ? int'(`KMR_LST_I) : ($urandom_range(1) ? int'(`KMR_LST_S) : int'(`KMR_LST_O));
          for (int beat = 0; beat < 2; beat++) begin
            dat_beat_t item;
            record.data[beat] = random_beat();
            record.poison[beat] = record.err || $urandom_range(15) == 0;
            item.link = link;
            item.hdr = '0;
            item.hdr[`KMR_LDAT_TAG] = 8'(src_tag);
            item.hdr[`KMR_LDAT_SRC_TAG] = 8'(record.ht);
            item.hdr[`KMR_LDAT_OP] = `KMR_LOP_DATA;
            item.hdr[`KMR_LDAT_STATE] = 2'(record.state);
            item.hdr[`KMR_LDAT_ERR] = record.err;
            item.hdr[`KMR_LDAT_BEAT] = 1'(beat);
            item.hdr[`KMR_LDAT_POISON] = record.poison[beat];
            item.beat = record.data[beat];
            dat_pending.push_back(item);
            dat_due.push_back(cycle + 4 + $urandom_range(40) + beat);
          end
          record.acked = 0;
          record.done = 0;
          reads[id] = record;
          ltt_read[head.owner] = id;
        end else if (op == OP_WRITE_BACK) begin
          int id = head.owner;
          if (src_tag >> 6 != SLICE || (src_tag & 63) >= WBS) fail($sformatf("WriteBack SRC_TAG %h", src_tag));
          wbs[id].wb = src_tag & 63;
          // a home never gives a tag that an unfinished WriteBack still holds
          while (wb_of_tag.exists(ht_next & 255)) ht_next++;
          wbs[id].ht = ht_next & 255;
          ht_next++;
          wbs[id].state = WB_AT_HOME;
          wb_of_tag[wbs[id].ht] = id;
          go_due[id] = cycle + 2 + $urandom_range(60);
        end else if (op == OP_EVICT) begin
          if (src_tag != 0) fail("Evict with a SRC_TAG");
          evicts_waiting[link]--;
        end else begin
          fail($sformatf("opcode %0d on REQ", op));
        end
      end
      end
    end

    // CompAck, exactly once and only after the core's
    if (m_ln_rsp_valid && m_ln_rsp_ready) begin
      int link = int'(m_ln_rsp_link);
      logic [MSG_W-1:0] msg = m_ln_rsp_msg;
      int found = -1;
      if (int'(msg[`KMR_LMSG_OP]) != OP_COMP_ACK) fail("RSP other than CompAck");
      if (silent(link)) fail($sformatf("CompAck on link %0d long after it went down", link));
      if (!down(link)) begin
        foreach (reads[id]) begin
          if (found < 0 && reads[id].acked && !reads[id].done && !down(reads[id].link)
              && reads[id].rt == int'(msg[`KMR_LMSG_SRC_TAG])) found = id;
        end
        if (found < 0) fail($sformatf("CompAck from RT %h that owes none", msg[`KMR_LMSG_SRC_TAG]));
        if (reads[found].link != link || int'(msg[`KMR_LMSG_TAG]) != reads[found].ht) begin
          fail("CompAck on the wrong link or with the wrong TAG");
        end
        if (msg[`KMR_LMSG_LINE] != reads[found].line) fail("CompAck with the wrong line");
        reads[found].done = 1;
        n_compack++;
      end
    end

    // WbData and SnpRespData
    if (m_ln_dat_valid && m_ln_dat_ready) begin
      int link = int'(m_ln_dat_link);
      logic [HDR_W-1:0] hdr = m_ln_dat_hdr;
      int op = int'(hdr[`KMR_LDAT_OP]);
      int beat = int'(hdr[`KMR_LDAT_BEAT]);
      if (silent(link)) fail($sformatf("data on link %0d long after it went down", link));
      if (op == OP_SNP_RESP_DATA) begin
        int found = -1;
        foreach (wbs[id]) begin
          if (found < 0 && wbs[id].state == WB_SNOOPED && wbs[id].snoop_tag == int'(hdr[`KMR_LDAT_TAG])
              && wbs[id].snoop_src_tag == int'(hdr[`KMR_LDAT_SRC_TAG])) found = id;
        end
        if (found < 0) fail("SnpRespData nobody asked for");
        if (wbs[found].snoop_link != link || hdr[`KMR_LDAT_STATE] != `KMR_LST_I
            || m_ln_dat_beat != wbs[found].data[beat] || hdr[`KMR_LDAT_POISON] != wbs[found].poison[beat]) begin
          fail($sformatf("SnpRespData with the wrong link, state or data: link %0d/%0d beat %0d data %0d poison %0d/%0d wb %0d",
                         link, wbs[found].snoop_link, beat, m_ln_dat_beat == wbs[found].data[beat],
                         hdr[`KMR_LDAT_POISON], wbs[found].poison[beat], wbs[found].wb));
        end
        wbs[found].snoop_beats++;
        if (wbs[found].snoop_beats == 2) begin
          wbs[found].state = WB_AT_HOME;
          go_due[found] = cycle + 1 + $urandom_range(20);
        end
      end else if (op == OP_WB_DATA) begin
        int ht = int'(hdr[`KMR_LDAT_TAG]);
        int id;
        if (!down(link)) begin
          if (!wb_of_tag.exists(ht)) fail("WbData for an unknown home entry");
          id = wb_of_tag[ht];
          if (int'(hdr[`KMR_LDAT_SRC_TAG]) != ((SLICE << 6) | wbs[id].wb)) fail("WbData from the wrong entry");
          if (wbs[id].state != WB_GO_SENT) fail("WbData before WbGo");
          if (wbs[id].link != link || int'(hdr[`KMR_LDAT_TAG]) != wbs[id].ht) fail("WbData on the wrong link or TAG");
          if (down_in_wbdata && down_at == 0 && !wbs[id].cancelled && beat == 0 && cycle > cycles_limit / 3) begin
            down_at = cycle;
            down_link = link;
            // beat 1 waits until the remote side sees the loss
            dat_stall_until = cycle + DOWN_SEEN;
          end
          if (wbs[id].cancelled) begin
            if (!hdr[`KMR_LDAT_CANCEL] || beat != 0 || m_ln_dat_beat != '0) fail("snooped writeback sent uncancelled");
            wbs[id].state = WB_DONE;
            n_cancelled++;
          end else begin
            if (hdr[`KMR_LDAT_CANCEL]) fail("writeback cancelled without a snoop");
            if (m_ln_dat_beat != wbs[id].data[beat] || hdr[`KMR_LDAT_POISON] != wbs[id].poison[beat]) fail("WbData differs");
            wbs[id].wbdata_beats++;
            if (wbs[id].wbdata_beats == 2) wbs[id].state = WB_DONE;
          end
          if (wbs[id].state == WB_DONE) begin
            wb_of_tag.delete(ht);
            n_wbdata++;
          end
        end
      end else begin
        fail($sformatf("opcode %0d on DAT", op));
      end
    end
  endtask

  // Search port, where the model knows the answer. The buffer answers in the next cycle, as of the
  // cycle of the search.
  bit search_due;
  bit search_must_miss;
  bit search_hit_expected;
  int search_index_expected;
  logic [LINE_W-1:0] search_line;

  task automatic search_check();
    int hits = 0;
    int known = -1;
    bit unsure = 0;
    if (search_due) begin
      n_wbq_checks++;
      if (search_must_miss && m_wbq_hit) fail($sformatf("search of line %h of a lost home hits", search_line));
      if (!search_must_miss && m_wbq_hit != search_hit_expected) begin
        fail($sformatf("search of line %h answers %0d", search_line, m_wbq_hit));
      end
      if (!search_must_miss && search_hit_expected) begin
        n_wbq_hits++;
        if (search_index_expected >= 0 && int'(m_wbq_index) != search_index_expected) fail("search names the wrong entry");
      end
    end
    search_due = 0;
    search_line = s_wbq_line;
    if (down_at != 0 && down(link_of(s_wbq_line)) && cycle > down_at + SEARCH_LIMIT) begin
      search_due = 1;
      search_must_miss = 1;
      return;
    end
    foreach (wbs[id]) begin
      if (wbs[id].line == s_wbq_line && wbs[id].state != WB_DONE) begin
        if ((wbs[id].state == WB_ACCEPTED || wbs[id].state == WB_AT_HOME) && !down(wbs[id].link)) begin
          // a snooped line that waits for WbGo is still buffered but must not hit
          if (!wbs[id].cancelled) begin
            hits++;
            known = wbs[id].wb;
          end
        end else begin
          unsure = 1;
        end
      end
    end
    if (unsure) return;
    search_due = 1;
    search_must_miss = 0;
    search_hit_expected = hits != 0;
    search_index_expected = known;
  endtask

  // drivers, values for the next cycle
  task automatic drive();
    // escalation
    if (!s_esc_valid || s_esc_ready) begin
      s_esc_valid <= 1'b0;
      s_upgrade_valid <= 1'b0;
      if (generating() && $urandom_range(99) < upgrade_rate) begin
        int ltt = $urandom_range(LTTS - 1);
        s_upgrade_valid <= 1'b1;
        s_upgrade_index <= 6'(ltt);
      end
      if (generating() && $urandom_range(99) < esc_rate) begin
        int ltt = $urandom_range(LTTS - 1);
        logic [LINE_W-1:0] line = random_line();
        // a request right behind the WriteBack or Evict of its own line
        if (recent_lines.size() != 0 && $urandom_range(99) < reuse_rate) line = recent_lines.pop_front();
        if (req_holding() && link_of(line) == req_hold_link && open_reads(req_hold_link) >= 16) begin
          ltt = -1;
        end
        if (ltt >= 0 && ltt_state[ltt] == LTT_IDLE) begin
          ltt_state[ltt] = LTT_OFFERED;
          ltt_line[ltt] = line;
          ltt_link[ltt] = link_of(line);
          s_esc_valid <= 1'b1;
          s_esc_index <= 6'(ltt);
          s_esc_line <= line;
          s_esc_unique <= 1'($urandom_range(1));
        end
      end
    end

    // core CompAck after the fill
    if (!s_ack_valid || s_ack_ready) begin
      s_ack_valid <= 1'b0;
      if (ack_queue.size() != 0 && ack_due[0] <= cycle) begin
        s_ack_valid <= 1'b1;
        s_ack_index <= 6'(ack_queue.pop_front());
        void'(ack_due.pop_front());
      end else if (protocol_rate != 0 && $urandom_range(999) < protocol_rate) begin
        int ltt = $urandom_range(LTTS - 1);
        if (ltt_state[ltt] == LTT_IDLE) begin
          ltt_state[ltt] = LTT_PROBED;
          s_ack_valid <= 1'b1;
          s_ack_index <= 6'(ltt);
          ack_bogus = 1;
        end
      end
    end

    // dirty line, beat 1 right behind beat 0
    if (!s_wb_valid || s_wb_ready) begin
      s_wb_valid <= 1'b0;
      if (wb_second) begin
        s_wb_valid <= 1'b1;
        s_wb_beat <= 1'b1;
        s_wb_data <= random_beat();
        s_wb_poison <= 1'($urandom_range(15) == 0);
        wb_second = 0;
      end else if (generating() && $urandom_range(99) < wb_rate) begin
        logic [LINE_W-1:0] line = random_line();
        bit held_full = req_holding() && link_of(line) == req_hold_link && open_wbs(req_hold_link) >= 12;
        if (!line_in_buffer(line) && !held_full) begin
          s_wb_valid <= 1'b1;
          s_wb_beat <= 1'b0;
          s_wb_line <= line;
          s_wb_data <= random_beat();
          s_wb_poison <= 1'($urandom_range(15) == 0);
          wb_second = 1;
        end
      end
    end

    if (!s_evict_valid || s_evict_ready) begin
      s_evict_valid <= 1'b0;
      if (generating() && $urandom_range(99) < evict_rate) begin
        logic [LINE_W-1:0] line = random_line();
        if (evict_hold || !(req_hold_link >= 0 && link_of(line) == req_hold_link
            && cycle + 64 >= req_hold_at && cycle < req_hold_until)) begin
          s_evict_valid <= 1'b1;
          s_evict_line <= line;
        end
      end
    end

    // snoop answered from the buffer, only before WbGo
    if (!s_wbsnp_valid || s_wbsnp_ready) begin
      s_wbsnp_valid <= 1'b0;
      if ($urandom_range(99) < snoop_rate) begin
        foreach (wbs[id]) begin
          if (wbs[id].state == WB_AT_HOME && !wbs[id].cancelled && !down(wbs[id].link)
              && $urandom_range(3) == 0) begin
            wbs[id].state = WB_SNOOPED;
            wbs[id].cancelled = 1;
            wbs[id].snoop_link = wbs[id].link;
            wbs[id].snoop_tag = $urandom_range(255);
            // a running count keeps the tags of outstanding answers apart
            wbs[id].snoop_src_tag = int'(n_snoops_driven[7:0]);
            n_snoops_driven++;
            go_due.delete(id);
            s_wbsnp_valid <= 1'b1;
            s_wbsnp_index <= WB_INDEX_W'(wbs[id].wb);
            s_wbsnp_link <= 2'(wbs[id].snoop_link);
            s_wbsnp_tag <= 8'(wbs[id].snoop_tag);
            s_wbsnp_src_tag <= 8'(wbs[id].snoop_src_tag);
            break;
          end
        end
      end
    end

    // search probe, a buffered line or a fresh one
    if ($urandom_range(1) == 0 && wbs.size() != 0) begin
      int pick = $urandom_range(wbs.size() - 1);
      foreach (wbs[id]) begin
        if (pick == 0) s_wbq_line <= wbs[id].line;
        pick--;
      end
    end else begin
      s_wbq_line <= random_line();
    end

    // WbGo when due
    foreach (go_due[id]) begin
      if (go_due[id] <= cycle && wbs[id].state == WB_AT_HOME && !held(wbs[id].link)) begin
        logic [MSG_W-1:0] msg = '0;
        msg[`KMR_LMSG_TAG] = 8'((SLICE << 6) | wbs[id].wb);
        msg[`KMR_LMSG_SRC_TAG] = 8'(wbs[id].ht);
        msg[`KMR_LMSG_OP] = `KMR_LOP_WB_GO;
        if (!down(wbs[id].link)) begin
          go_queue.push_back(msg);
          go_link_queue.push_back(wbs[id].link);
        end
        wbs[id].state = WB_GO_SENT;
        go_due.delete(id);
        break;
      end
    end
    if (!s_ln_rsp_valid || s_ln_rsp_ready) begin
      s_ln_rsp_valid <= 1'b0;
      if (go_queue.size() != 0 && $urandom_range(99) < ready_rate) begin
        s_ln_rsp_valid <= 1'b1;
        s_ln_rsp_msg <= go_queue.pop_front();
        s_ln_rsp_link <= 2'(go_link_queue.pop_front());
      end else if (protocol_rate != 0 && $urandom_range(999) < protocol_rate) begin
        logic [MSG_W-1:0] msg = '0;
        msg[`KMR_LMSG_TAG] = 8'(((SLICE + 1) % 4) << 6);
        msg[`KMR_LMSG_OP] = `KMR_LOP_WB_GO;
        s_ln_rsp_valid <= 1'b1;
        s_ln_rsp_msg <= msg;
        s_ln_rsp_link <= 2'd0;
        go_bogus = 1;
      end
    end

    // Data beats, any message whose time has come, beat 0 of a message ahead of its beat 1
    if (!s_ln_dat_valid || s_ln_dat_ready) begin
      s_ln_dat_valid <= 1'b0;
      for (int index = 0; index < dat_pending.size(); index++) begin
        if (down(dat_pending[index].link) && !stale_beats) begin
          dat_pending.delete(index);
          dat_due.delete(index);
          index--;
        end
      end
      if (dat_pending.size() != 0 && $urandom_range(99) < ready_rate) begin
        int ready_beats[$];
        int pick;
        for (int index = 0; index < dat_pending.size(); index++) begin
          if (dat_due[index] <= cycle && !held(dat_pending[index].link)) ready_beats.push_back(index);
        end
        pick = ready_beats.size() != 0 ? ready_beats[$urandom_range(ready_beats.size() - 1)] : 0;
        if (ready_beats.size() != 0) begin
          // never overtake the beat 0 of the same message
          for (int index = 0; index < pick; index++) begin
            if (dat_pending[index].hdr[`KMR_LDAT_TAG] == dat_pending[pick].hdr[`KMR_LDAT_TAG]) pick = index;
          end
          s_ln_dat_valid <= 1'b1;
          s_ln_dat_link <= 2'(dat_pending[pick].link);
          s_ln_dat_hdr <= dat_pending[pick].hdr;
          s_ln_dat_beat <= dat_pending[pick].beat;
          dat_pending.delete(pick);
          dat_due.delete(pick);
        end
      end else if (protocol_rate != 0 && $urandom_range(999) < protocol_rate) begin
        logic [HDR_W-1:0] hdr = '0;
        hdr[`KMR_LDAT_TAG] = 8'((SLICE << 6) | (RTS + $urandom_range(63 - RTS)));
        hdr[`KMR_LDAT_OP] = `KMR_LOP_DATA;
        s_ln_dat_valid <= 1'b1;
        s_ln_dat_link <= 2'd0;
        s_ln_dat_hdr <= hdr;
        s_ln_dat_beat <= '0;
        dat_bogus = 1;
      end
    end

    m_grant_ready <= 1'($urandom_range(99) < ready_rate);
    for (int link = 0; link < DESTS; link++) begin
      // the ready driven now is sampled by the hold window's count in the next cycle
      m_ln_req_ready[link] <= !(req_holding_next() && link == req_hold_link) && $urandom_range(99) < ready_rate;
    end
    m_ln_rsp_ready <= 1'($urandom_range(99) < ready_rate);
    m_ln_dat_ready <= cycle >= dat_stall_until && $urandom_range(99) < ready_rate;
    m_lost_ready <= 1'($urandom_range(99) < ready_rate);
    m_timeout_ready <= 1'($urandom_range(99) < 50);
  endtask

  function automatic bit req_holding();
    return req_hold_link >= 0 && cycle >= req_hold_at && cycle < req_hold_until;
  endfunction

  function automatic bit req_holding_next();
    return req_hold_link >= 0 && cycle + 1 >= req_hold_at && cycle + 1 < req_hold_until;
  endfunction

  function automatic int open_reads(input int link);
    int count = 0;
    for (int ltt = 0; ltt < LTTS; ltt++) if (ltt_state[ltt] != LTT_IDLE && ltt_link[ltt] == link) count++;
    return count;
  endfunction

  function automatic int open_wbs(input int link);
    int count = 0;
    foreach (wbs[id]) if (wbs[id].link == link && wbs[id].state != WB_DONE) count++;
    return count;
  endfunction

  // every other home and the loopback keep taking requests and finishing reads and writebacks
  task automatic req_hold_check();
    if (req_hold_link < 0) return;
    if (cycle == req_hold_at) begin
      for (int link = 0; link < DESTS; link++) begin
        hold_requests[link] = 0;
        hold_compacks[link] = 0;
        hold_wbdata[link] = 0;
        hold_evicts[link] = 0;
      end
      hold_dropped = 0;
    end
    if (cycle >= req_hold_at && cycle < req_hold_until) begin
      for (int link = 0; link < DESTS; link++) begin
        if (m_ln_req_valid[link] && m_ln_req_ready[link]) begin
          hold_requests[link]++;
          if (int'(m_ln_req_msg[link*MSG_W+56+:4]) == OP_EVICT) hold_evicts[link]++;
        end
      end
      if (m_ln_rsp_valid && m_ln_rsp_ready) hold_compacks[int'(m_ln_rsp_link)]++;
      if (m_ln_dat_valid && m_ln_dat_ready && m_ln_dat_hdr[`KMR_LDAT_OP] == `KMR_LOP_WB_DATA
          && m_ln_dat_hdr[`KMR_LDAT_BEAT]) hold_wbdata[int'(m_ln_dat_link)]++;
    end
    if (cycle == req_hold_until) begin
      $display("request hold of link %0d for %0d cycles: requests %0d %0d %0d %0d, CompAcks %0d %0d %0d %0d, WbData %0d %0d %0d %0d",
               req_hold_link, req_hold_until - req_hold_at, hold_requests[0], hold_requests[1],
               hold_requests[2], hold_requests[3], hold_compacks[0], hold_compacks[1],
               hold_compacks[2], hold_compacks[3], hold_wbdata[0], hold_wbdata[1], hold_wbdata[2],
               hold_wbdata[3]);
      if (evict_hold) begin
        $display("Evicts sent %0d %0d %0d %0d, dropped for the held home %0d", hold_evicts[0], hold_evicts[1],
                 hold_evicts[2], hold_evicts[3], hold_dropped);
      end
      for (int link = 0; link < DESTS; link++) begin
        if (link == req_hold_link) begin
          if (hold_requests[link] != 0) fail("a request left on the held link");
        end else if (hold_requests[link] < 200 || hold_compacks[link] < 100 || hold_wbdata[link] < 10) begin
          fail($sformatf("home %0d stopped while link %0d took no request", link, req_hold_link));
        end else if (evict_hold && hold_evicts[link] < 100) begin
          fail($sformatf("Evicts for home %0d stopped while link %0d took no request", link, req_hold_link));
        end
      end
      if (evict_hold && hold_dropped == 0) fail("no Evict for the held home was dropped");
      req_hold_windows++;
      req_hold_link = (req_hold_link + 1) % 3;
      req_hold_at = cycle + 1000;
      req_hold_until = req_hold_at + 6000;
      if (req_hold_until > cycles_limit) req_hold_link = -1;
    end
  endtask

  // the longest wait of a read for Data from this socket's own home
  task automatic local_wait_check();
    for (int ltt = 0; ltt < LTTS; ltt++) begin
      if (ltt_state[ltt] == LTT_WAITING && ltt_link[ltt] == LOCAL && cycle - ltt_since[ltt] > local_longest)
        local_longest = cycle - ltt_since[ltt];
    end
  endtask

  // every read of a lost home completes within FAIL_LIMIT of the loss or of its escalation
  task automatic fail_check();
    for (int ltt = 0; ltt < LTTS; ltt++) begin
      if (ltt_state[ltt] == LTT_WAITING && down(ltt_link[ltt])) begin
        longint since = ltt_since[ltt] > down_at ? ltt_since[ltt] : down_at;
        if (cycle == down_at + DOWN_SEEN) n_lost_waiting++;
        if (cycle - since > max_fail_wait) max_fail_wait = cycle - since;
        if (cycle - since > FAIL_LIMIT) fail($sformatf("LTT %0d of a lost home still waits for its fill", ltt));
      end
    end
    if (cycle == down_at + DOWN_SEEN) begin
      foreach (wbs[id]) begin
        if (wbs[id].state != WB_DONE && down(wbs[id].link)) begin
          n_lost_wbs++;
          if (!wbs[id].cancelled) n_lost_expected++;
        end
      end
      n_lost_buffered = n_lost_wbs;
    end
  endtask

  // The oldest wait on the held home must time out no earlier than TO_REQ and no later than TO_REQ +
  // 512 cycles after it began. A wait begins when the request or WriteBack is taken from the engine
  // and begins again with every Data beat of the request.
  task automatic wait_sample();
    if (s_ln_dat_valid && s_ln_dat_ready) begin
      for (int ltt = 0; ltt < LTTS; ltt++) begin
        if (ltt_state[ltt] == LTT_WAITING && ltt_read[ltt] >= 0
            && reads[ltt_read[ltt]].rt == int'(s_ln_dat_hdr[`KMR_LDAT_TAG]))
          ltt_wait_start[ltt] = cycle;
      end
    end
  endtask

  function automatic longint oldest_wait(input int link);
    longint oldest = cycle;
    for (int ltt = 0; ltt < LTTS; ltt++) begin
      if (ltt_state[ltt] == LTT_WAITING && ltt_link[ltt] == link
          && !(ltt_seen[ltt][0] && ltt_seen[ltt][1]) && ltt_wait_start[ltt] < oldest)
        oldest = ltt_wait_start[ltt];
    end
    foreach (wbs[id]) begin
      if (wbs[id].link == link && (wbs[id].state == WB_ACCEPTED || wbs[id].state == WB_AT_HOME
          || wbs[id].state == WB_SNOOPED) && wbs[id].since < oldest)
        oldest = wbs[id].since;
    end
    return oldest;
  endfunction

  // request timeouts only for a held home, and lost lines only of a lost home
  task automatic timeout_check();
    if (m_contain_link != 0) begin
      if (!contain_by_timeout || m_contain_link != 3'(1 << hold_link)) begin
        fail($sformatf("link containment %b requested", m_contain_link));
      end
      if (contained_at == 0) begin
        // the containment request follows the expiry by one cycle
        longint waited = cycle - 1 - oldest_wait(hold_link);
        $display("held home contained %0d cycles after the oldest wait began, TO_REQ %0d", waited,
                 cfg_timeout_req);
        if (waited < longint'(cfg_timeout_req) || waited > longint'(cfg_timeout_req) + 512)
          fail($sformatf("a wait timed out after %0d cycles, limit %0d", waited, cfg_timeout_req));
        contained_at = cycle;
        down_at = cycle + 3;
      end
    end
    if (m_timeout_valid && m_timeout_ready) begin
      if (!contain_by_timeout || int'(m_timeout_link) != hold_link) begin
        fail($sformatf("timeout event on link %0d", m_timeout_link));
      end
      if (link_of(m_timeout_line) != hold_link) fail("timeout event names a line of another home");
      n_timeouts++;
    end
    if (m_lost_valid && m_lost_ready) begin
      if (!down(link_of(m_lost_line))) fail($sformatf("line %h of a live home reported lost", m_lost_line));
      n_lost++;
    end
  endtask

  // finished records leave the model, so its scans stay short
  task automatic cleanup();
    int finished[$];
    foreach (reads[id]) if (reads[id].done) finished.push_back(id);
    foreach (finished[index]) reads.delete(finished[index]);
    finished.delete();
    foreach (wbs[id]) if (wbs[id].state == WB_DONE && id != wb_owner) finished.push_back(id);
    foreach (finished[index]) wbs.delete(finished[index]);
  endtask

  function automatic bit generating();
    return cycle < cycles_limit;
  endfunction

  function automatic bit drained();
    foreach (reads[id]) if (!reads[id].done && !down(reads[id].link)) return 0;
    for (int ltt = 0; ltt < LTTS; ltt++) if (ltt_state[ltt] != LTT_IDLE) return 0;
    foreach (wbs[id]) if (wbs[id].state != WB_DONE && !down(wbs[id].link)) return 0;
    return !s_esc_valid && !s_wb_valid && !s_evict_valid && !s_wbsnp_valid && dut.u_tracker.valid_reg == '0
        && dut.u_wb.valid_reg == '0 && m_ln_req_valid == '0 && !m_ln_rsp_valid && !m_ln_dat_valid;
  endfunction

  // main loop
  longint reset_until;
  bit first_after_reset;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    link_down_seen = link_down_last;
    link_down_last = link_down;
    if (rst) begin
      clear_models();
      if (cycle >= reset_until) begin
        rst <= 1'b0;
        first_after_reset = 1;
        // an escalation in the first cycle after reset
        s_esc_valid <= 1'b1;
        s_esc_index <= 6'd5;
        s_esc_line <= {socket_id ^ 2'd1, 38'h12345};
        s_esc_unique <= 1'b0;
        ltt_state[5] = LTT_OFFERED;
        ltt_line[5] = {socket_id ^ 2'd1, 38'h12345};
        ltt_link[5] = link_of({socket_id ^ 2'd1, 38'h12345});
      end
    end else begin
      if (first_after_reset) begin
        if (!s_esc_ready) fail("escalation refused in the first cycle after reset");
        n_first_cycle++;
        first_after_reset = 0;
      end
      errors_seen += $countones(m_err_protocol);
      begin
        int bogus;
        bogus = int'(s_ack_valid && s_ack_ready && ack_bogus)
            + int'(s_ln_rsp_valid && s_ln_rsp_ready && go_bogus)
            + int'(s_ln_dat_valid && s_ln_dat_ready && dat_bogus);
        errors_expected += bogus;
        if (bogus > 1) n_errors_together++;
      end
      if (s_ack_valid && s_ack_ready) ack_bogus = 0;
      if (s_ln_rsp_valid && s_ln_rsp_ready) go_bogus = 0;
      if (s_ln_dat_valid && s_ln_dat_ready) dat_bogus = 0;
      if (cycle % 256 == 0) cleanup();
      if (errors_seen > errors_expected) fail("protocol error reported for legal traffic");
      wait_sample();
      timeout_check();
      search_check();
      req_hold_check();
      engine_sample();
      home_sample();
      drive();
      if (down_at != 0 && cycle == down_at) begin
        link_down <= 3'(1 << (hold_link >= 0 ? hold_link : down_link >= 0 ? down_link : $urandom_range(2)));
      end
      if (down_at != 0) fail_check();
      if (hold_link == LOCAL) local_wait_check();
      if (reset_every != 0 && generating() && cycle % reset_every == reset_every - 1) begin
        rst <= 1'b1;
        reset_until = cycle + 2 + $urandom_range(6);
        n_resets++;
      end
      if (!generating() && drained() && errors_seen == errors_expected) begin
        $display("cycles %0d esc %0d wb %0d evict %0d grant beats %0d error beats %0d compack %0d wbdata %0d cancelled %0d snoops %0d",
                 cycle, n_esc, n_wb, n_evict, n_grant_beats, n_error_beats, n_compack, n_wbdata, n_cancelled, n_snoops);
        $display("search checks %0d hits %0d resets %0d first-cycle %0d protocol errors %0d same-line orders %0d",
                 n_wbq_checks, n_wbq_hits, n_resets, n_first_cycle, errors_seen, n_same_line);
        $display("RdUnique requests %0d, reads sent as RdUnique after one %0d", n_upgrade,
                 n_upgraded_sent);
        if (protocol_rate != 0)
          $display("cycles with more than one bogus transfer %0d", n_errors_together);
        if (protocol_rate >= 100 && n_errors_together == 0) fail("no two bogus transfers in one cycle");
        if (down_at != 0) begin
          $display("reads waiting at the loss %0d writebacks waiting %0d longest wait for an error fill %0d",
                   n_lost_waiting, n_lost_wbs, max_fail_wait);
        end
        if (hold_link >= 0 && hold_link != LOCAL && (n_lost_waiting == 0 || n_lost_wbs == 0)) fail("nothing waited for the lost home");
        // entries bound for the loopback wait on this socket's own home and have no request timeout
        if (hold_link == LOCAL) begin
          $display("longest wait for Data from the own home %0d, request timeout %0d", local_longest, cfg_timeout_req);
          if (local_longest <= longint'(cfg_timeout_req) + 512) fail("no read waited past the request timeout");
        end
        if (down_at != 0) begin
          $display("timeouts %0d contained at %0d lost lines %0d (dropped at intake %0d, buffered at the loss %0d)",
                   n_timeouts, contained_at - hold_at, n_lost, n_lost_intake, n_lost_buffered);
        end
        if (contain_by_timeout && (contained_at == 0 || n_timeouts == 0)) fail("held home never timed out");
        // every dirty line of the lost home that had not reached it is reported, a snooped one not
        if (n_lost != n_lost_intake + n_lost_expected) begin
          fail($sformatf("%0d lines reported lost, %0d expected", n_lost, n_lost_intake + n_lost_expected));
        end
        if (down_in_wbdata && down_at == 0) fail("no WbData left when the loss was due");
        if (reuse_rate != 0 && n_same_line == 0) fail("no request right behind a message of its line");
        if (n_esc == 0 || n_compack == 0 || n_wbdata == 0) fail("no traffic");
        if (snoop_rate != 0 && n_cancelled == 0) fail("no snooped writeback");
        if ((mode == "req_hold" || mode == "evict_hold") && req_hold_windows < 2) fail("fewer than two request hold windows");
        $display("Evicts dropped for a full queue %0d", n_evict_dropped);
        if (contain_by_timeout && snoop_rate == 0 && n_lost == n_lost_intake) fail("no buffered line reported lost");
        $display("TEST PASSED");
        $finish;
      end
      if (cycle > cycles_limit + DRAIN_LIMIT) begin
        if (errors_seen != errors_expected) fail($sformatf("%0d protocol errors injected, %0d reported", errors_expected, errors_seen));
        fail("traffic did not drain");
      end
    end
  end

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_limit)) cycles_limit = 20000;
    void'($urandom(seed));
    esc_rate = 30;
    upgrade_rate = 10;
    wb_rate = 10;
    evict_rate = 10;
    snoop_rate = 20;
    ready_rate = 80;
    local_share = 25;
    reuse_rate = 0;
    protocol_rate = 0;
    down_at = 0;
    reset_every = 0;
    hold_link = -1;
    hold_until = 0;
    req_hold_link = -1;
    evict_hold = 0;
    n_evict_dropped = 0;
    req_hold_windows = 0;
    local_longest = 0;
    down_link = -1;
    down_in_wbdata = 0;
    dat_stall_until = 0;
    hold_at = 0;
    stale_beats = 0;
    contain_by_timeout = 0;
    contained_at = 0;
    cfg_timeout_req = 20'd2000;
    socket_id = 2'd2;
    case (mode)
      "random": ;
      "stall": ready_rate = 30;
      "burst": begin
        esc_rate = 90;
        wb_rate = 40;
        evict_rate = 40;
        ready_rate = 95;
      end
      "local": local_share = 100;
      "same_line": begin
        reuse_rate = 70;
        esc_rate = 50;
        wb_rate = 25;
        evict_rate = 25;
      end
      "snoop": begin
        snoop_rate = 80;
        wb_rate = 30;
      end
      "down": down_at = cycles_limit / 3;
      "down_wbdata": begin
        wb_rate = 30;
        snoop_rate = 10;
        down_in_wbdata = 1;
      end
      "down_wait": begin
        // the home stops answering, then its link goes down while Data from other homes and stale
        // beats of the lost one keep the DAT input busy
        esc_rate = 60;
        wb_rate = 30;
        ready_rate = 100;
        hold_link = $urandom_range(2);
        hold_at = cycles_limit / 4;
        down_at = cycles_limit / 2;
        stale_beats = 1;
        cfg_timeout_req = 20'd0;
      end
      "timeout": begin
        // the held home is found by the request timeout, and the test takes its link down
        esc_rate = 60;
        wb_rate = 30;
        ready_rate = 100;
        hold_link = $urandom_range(2);
        hold_at = cycles_limit / 4;
        cfg_timeout_req = 20'd3000 + 20'($urandom_range(255));
        contain_by_timeout = 1;
      end
      "hold_local": begin
        // the own home stops answering for longer than the request timeout, which must not fire
        local_share = 60;
        hold_link = LOCAL;
        hold_at = cycles_limit / 4;
        hold_until = hold_at + 4000;
        cfg_timeout_req = 20'd2000;
      end
      "reset": reset_every = 3001;
      "req_hold": begin
        // the local share is raised so that the loopback carries as much as a link, and the
        // request timeout lies beyond the hold
        local_share = 40;
        cfg_timeout_req = 20'd12000;
        req_hold_link = $urandom_range(2);
        req_hold_at = 2000;
        req_hold_until = req_hold_at + 6000;
      end
      "evict_hold": begin
        // as req_hold, with Evicts for every home including the held one
        local_share = 40;
        evict_rate = 30;
        cfg_timeout_req = 20'd12000;
        req_hold_link = $urandom_range(2);
        req_hold_at = 2000;
        req_hold_until = req_hold_at + 6000;
        evict_hold = 1;
      end
      "protocol": protocol_rate = 20;
      default: fail({"unknown mode ", mode});
    endcase
    void'($value$plusargs("protocol_rate=%d", protocol_rate));
    void'($value$plusargs("snoop_rate=%d", snoop_rate));
    link_down = 3'b000;
    link_down_seen = 3'b000;
    link_down_last = 3'b000;
    cycle = 0;
    reset_until = 8;
    rst = 1'b1;
    m_grant_ready = 1'b0;
    m_ln_req_ready = '0;
    m_ln_rsp_ready = 1'b0;
    m_ln_dat_ready = 1'b0;
    m_lost_ready = 1'b0;
    m_timeout_ready = 1'b0;
    s_wbq_line = '0;
    read_count = 0;
    wb_count = 0;
    ht_next = 0;
    n_snoops_driven = 0;
  end

endmodule
