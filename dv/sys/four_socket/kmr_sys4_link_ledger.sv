`include "kmr_defs.vh"

// Delivered messages are also paired into transactions, so that a message that the far bridge
// duplicates or drops after the link shows up as an answer too many or one missing.
module kmr_sys4_link_ledger
  import kmr_sys_pkg::*;
  import kmr_link_pkg::*;
#(
    parameter int PAIRS = 6
) (
    input logic                              clk,
    input logic [PAIRS-1:0]                  a_ready,
    input logic [PAIRS-1:0]                  b_ready,
    input logic [PAIRS-1:0]                  a_tx_valid,
    input logic [PAIRS-1:0][`KMR_FLIT_W-1:0] a_tx_flit,
    input logic [PAIRS-1:0]                  b_tx_valid,
    input logic [PAIRS-1:0][`KMR_FLIT_W-1:0] b_tx_flit,
    input logic [PAIRS-1:0]                  a_rx_valid,
    input logic [PAIRS-1:0][`KMR_FLIT_W-1:0] a_rx_flit,
    input logic [PAIRS-1:0]                  b_rx_valid,
    input logic [PAIRS-1:0][`KMR_FLIT_W-1:0] b_rx_flit
);

  localparam int WINDOW = `KMR_REPLAY_DEPTH;
  localparam int TAGS = 256;

  typedef struct {
    bit data;
    lmsg_t msg;
    ldat_hdr_t header;
    beat_t beat;
  } message_t;

  typedef struct {
    int pair;
    int beats;
    bit go;
    longint opened;
  } open_t;

  // a failure stops the test at once when strict is set, and is only reported otherwise
  bit strict = 1'b0;
  string problems[$];

  message_t in_flight[PAIRS][2][$];
  longint sent[PAIRS][2][VCS];
  longint delivered[PAIRS][2][VCS];
  int next_new[PAIRS][2];
  int expected[PAIRS][2];

  // replay episodes and resumption after a lane outage, per sending direction
  bit last_was_new[PAIRS][2];
  int last_seq[PAIRS][2];
  longint replay_starts[PAIRS][2];
  longint replay_cycles[PAIRS][2][$];
  int ack_seen[PAIRS][2];
  longint ack_changed[PAIRS][2];
  bit lane_was_up[PAIRS];
  bit outage[PAIRS][2];
  longint resumes[PAIRS][2];
  int resume_seq[PAIRS][2];
  int resume_oldest[PAIRS][2];
  bit resume_replayed[PAIRS][2];

  // Open transactions, keyed by the requesting socket, the home and the tag that the answer names.
  // A requester may reuse its entry once it has sent its last message, which a message of another
  // channel can then overtake, so one key can hold a transaction that waits only for that message
  // and a newer one.
  open_t reads[int][$];
  open_t writebacks[int][$];
  open_t snoops[int];
  longint closed;

  function automatic longint cycle_now();
    return longint'(($time + 1) / 2);
  endfunction

  function automatic int from_socket(int p, int d);
    int a_socket = p < 4 ? p : p - 4;
    int b_socket = p < 4 ? (p + 1) % 4 : p - 2;
    return d == 0 ? a_socket : b_socket;
  endfunction

  function automatic int to_socket(int p, int d);
    return from_socket(p, 1 - d);
  endfunction

  function automatic void problem(int p, string text);
    string line = $sformatf("pair %0d cycle %0d: %s", p, cycle_now(), text);
    problems.push_back(line);
    if (strict) begin
      $display("TEST FAILED: message ledger, %s", line);
      $fatal(1);
    end
    $display("LEDGER problem: %s", line);
  endfunction

  function automatic string message_text(message_t m);
    if (m.data)
      return $sformatf(
          "DAT op %0d tag %h src %h beat %0d cancel %0d",
          m.header[`KMR_LDAT_OP],
          m.header[`KMR_LDAT_TAG],
          m.header[`KMR_LDAT_SRC_TAG],
          m.header[`KMR_LDAT_BEAT],
          m.header[`KMR_LDAT_CANCEL]
      );
    return $sformatf(
        "op %0d line %h tag %h src %h",
        m.msg[`KMR_LMSG_OP],
        m.msg[`KMR_LMSG_LINE],
        m.msg[`KMR_LMSG_TAG],
        m.msg[`KMR_LMSG_SRC_TAG]
    );
  endfunction

  function automatic void messages_of(flit_t flit, output message_t list[$]);
    bit [`KMR_SLOT_W-1:0] slot;
    message_t m;
    list.delete();
    for (int index = 0; index < flit_slots(flit); index++) begin
      slot = flit_slot(flit, index);
      if (!slot[`KMR_SLOT_VALID]) continue;
      m = '{data: 1'b0, msg: slot[`KMR_SLOT_MSG], header: '0, beat: '0};
      list.push_back(m);
    end
    if (flit[`KMR_FLIT_TYPE] == `KMR_FLIT_DATA) begin
      m = '{data: 1'b1, msg: '0, header: flit_dat_hdr(flit), beat: flit_dat_beat(flit)};
      list.push_back(m);
    end
  endfunction

  function automatic int vc_of(message_t m);
    return m.data ? VC_DAT : op_vc(m.msg[`KMR_LMSG_OP]);
  endfunction

  // transactions
  function automatic int request_key(int requester, int home, int tag);
    return (requester * 4 + home) * TAGS + tag;
  endfunction

  function automatic open_t new_entry(int p);
    return '{pair: p, beats: 0, go: 1'b0, opened: cycle_now()};
  endfunction

  // first read of a key still short of Data beats, or waiting for CompAck, or -1
  function automatic int read_waiting(int key, bit for_compack);
    if (!reads.exists(key)) return -1;
    foreach (reads[key][index])
    if ((reads[key][index].beats == 2) == for_compack) return index;
    return -1;
  endfunction

  // first WriteBack of a key still waiting for WbGo, or for WbData, or -1
  function automatic int writeback_waiting(int key, bit for_data);
    if (!writebacks.exists(key)) return -1;
    foreach (writebacks[key][index]) if (writebacks[key][index].go == for_data) return index;
    return -1;
  endfunction

  function automatic void close_read(int key, int index);
    reads[key].delete(index);
    if (reads[key].size() == 0) reads.delete(key);
    closed++;
  endfunction

  function automatic void close_writeback(int key, int index);
    writebacks[key].delete(index);
    if (writebacks[key].size() == 0) writebacks.delete(key);
    closed++;
  endfunction

  function automatic void pair_message(int p, int d, message_t m);
    int f = from_socket(p, d);
    int t = to_socket(p, d);
    int key;
    int index;
    if (!m.data) begin
      int op = int'(m.msg[`KMR_LMSG_OP]);
      int tag = int'(m.msg[`KMR_LMSG_TAG]);
      int source = int'(m.msg[`KMR_LMSG_SRC_TAG]);
      case (op)
        LOP_RD_SHARED, LOP_RD_UNIQUE: begin
          key = request_key(f, t, source);
          if (read_waiting(key, 1'b0) >= 0)
            problem(p, $sformatf(
                    "read of socket %0d tag %h sent again before the Data of the last one", f, source));
          reads[key].push_back(new_entry(p));
        end
        LOP_WRITE_BACK: begin
          key = request_key(f, t, source);
          if (writeback_waiting(key, 1'b0) >= 0)
            problem(p, $sformatf(
                    "WriteBack of socket %0d tag %h sent again before the WbGo of the last one",
                    f,
                    source
                    ));
          writebacks[key].push_back(new_entry(p));
        end
        LOP_SNP_SHARED, LOP_SNP_UNIQUE, LOP_SNP_INV: begin
          key = (f * TAGS + source) * 4 + t;
          if (snoops.exists(key))
            problem(p, $sformatf("snoop of home %0d tag %h sent again while open", f, source));
          snoops[key] = new_entry(p);
        end
        LOP_COMP_ACK: begin
          key = request_key(f, t, source);
          index = read_waiting(key, 1'b1);
          if (index < 0)
            problem(p, $sformatf(
                    "CompAck from socket %0d for tag %h without a complete Data", f, source));
          else close_read(key, index);
        end
        LOP_WB_GO: begin
          key = request_key(t, f, tag);
          index = writeback_waiting(key, 1'b0);
          if (index < 0)
            problem(p, $sformatf("WbGo to socket %0d tag %h without a waiting WriteBack", t, tag));
          else writebacks[key][index].go = 1'b1;
        end
        LOP_SNP_RESP: begin
          key = (t * TAGS + tag) * 4 + f;
          if (!snoops.exists(key) || snoops[key].beats != 0)
            problem(p, $sformatf(
                    "SnpResp from socket %0d for tag %h without a waiting snoop", f, tag));
          else begin
            snoops.delete(key);
            closed++;
          end
        end
        default: ;
      endcase
    end else begin
      int op = int'(m.header[`KMR_LDAT_OP]);
      int tag = int'(m.header[`KMR_LDAT_TAG]);
      int source = int'(m.header[`KMR_LDAT_SRC_TAG]);
      case (op)
        LOP_DATA: begin
          key = request_key(t, f, tag);
          index = read_waiting(key, 1'b0);
          if (index < 0)
            problem(p, $sformatf(
                    "Data beat %0d to socket %0d tag %h without a waiting read",
                    m.header[`KMR_LDAT_BEAT],
                    t,
                    tag
                    ));
          else reads[key][index].beats++;
        end
        LOP_SNP_RESP_DATA: begin
          key = (t * TAGS + tag) * 4 + f;
          if (!snoops.exists(key) || snoops[key].beats >= 2)
            problem(p, $sformatf(
                    "SnpRespData beat from socket %0d tag %h without a waiting snoop", f, tag));
          else begin
            snoops[key].beats++;
            if (snoops[key].beats == 2) begin
              snoops.delete(key);
              closed++;
            end
          end
        end
        LOP_WB_DATA: begin
          key = request_key(f, t, source);
          index = writeback_waiting(key, 1'b1);
          if (index < 0)
            problem(p, $sformatf("WbData from socket %0d tag %h before its WbGo", f, source));
          else begin
            writebacks[key][index].beats++;
            if (m.header[`KMR_LDAT_CANCEL] || writebacks[key][index].beats == 2)
              close_writeback(key, index);
          end
        end
        default: ;
      endcase
    end
  endfunction

  // Flit sent on direction d. New flits are queued even while the lane is down, because the sender
  // replays them later.
  function automatic void on_send(int p, int d, flit_t flit, bit lane_up);
    message_t list[$];
    int seq = int'(flit[`KMR_FLIT_SEQ]);
    int kind = int'(flit[`KMR_FLIT_TYPE]);
    if (kind == int'(`KMR_FLIT_INIT) || kind == int'(`KMR_FLIT_INIT_ACK)) begin
      next_new[p][d] = 0;
      expected[p][d] = 0;
      in_flight[p][d].delete();
      last_was_new[p][d] = 1'b1;
      outage[p][d] = 1'b0;
      return;
    end
    if (!flit_sequenced(flit)) return;
    if (outage[p][d] && lane_up) begin
      outage[p][d] = 1'b0;
      resumes[p][d]++;
      resume_seq[p][d] = seq;
      resume_oldest[p][d] = (ack_seen[p][d] + 1) % WINDOW;
      resume_replayed[p][d] = seq != next_new[p][d];
    end
    if (seq == next_new[p][d]) begin
      messages_of(flit, list);
      foreach (list[i]) begin
        in_flight[p][d].push_back(list[i]);
        if (vc_of(list[i]) >= 0) sent[p][d][vc_of(list[i])]++;
      end
      next_new[p][d] = (next_new[p][d] + 1) % WINDOW;
      last_was_new[p][d] = 1'b1;
    end else begin
      if (last_was_new[p][d] || seq != (last_seq[p][d] + 1) % WINDOW) begin
        replay_starts[p][d]++;
        replay_cycles[p][d].push_back(cycle_now());
      end
      last_was_new[p][d] = 1'b0;
    end
    last_seq[p][d] = seq;
  endfunction

  // flit reaching the receiver of direction d
  function automatic void on_receive(int p, int d, flit_t flit);
    message_t list[$];
    message_t head;
    int seq = int'(flit[`KMR_FLIT_SEQ]);
    if (!flit_crc_good(flit)) return;
    if (ack_seen[p][1-d] != int'(flit[`KMR_FLIT_ACK])) ack_changed[p][1-d] = cycle_now();
    ack_seen[p][1-d] = int'(flit[`KMR_FLIT_ACK]);
    if (!flit_sequenced(flit) || seq != expected[p][d]) return;
    expected[p][d] = (expected[p][d] + 1) % WINDOW;
    messages_of(flit, list);
    foreach (list[i]) begin
      if (in_flight[p][d].size() == 0) begin
        problem(p, $sformatf(
                "direction %0d delivered %s, which was never sent", d, message_text(list[i])));
        continue;
      end
      head = in_flight[p][d].pop_front();
      if (head != list[i])
        problem(p, $sformatf(
                "direction %0d delivered %s where %s was sent next",
                d,
                message_text(
                    list[i]
                ),
                message_text(
                    head
                )
                ));
      if (vc_of(list[i]) >= 0) delivered[p][d][vc_of(list[i])]++;
      pair_message(p, d, list[i]);
    end
  endfunction

  // messages and transactions still open on the pairs that were not lost
  function automatic int open_count(bit report);
    int count = 0;
    for (int p = 0; p < PAIRS; p++) begin
      if (link_lost[p]) continue;
      for (int d = 0; d < 2; d++) begin
        count += in_flight[p][d].size();
        if (report && in_flight[p][d].size() != 0)
          $display(
              "LEDGER open: pair %0d direction %0d holds %0d undelivered messages",
              p,
              d,
              in_flight[p][d].size()
          );
      end
    end
    foreach (reads[key])
    foreach (reads[key][index])
    if (!link_lost[reads[key][index].pair]) begin
      count++;
      if (report)
        $display(
            "LEDGER open: read of socket %0d tag %h to home %0d since cycle %0d, %0d Data beats",
            key / (4 * TAGS),
            key % TAGS,
            (key / TAGS) % 4,
            reads[key][index].opened,
            reads[key][index].beats
        );
    end
    foreach (writebacks[key])
    foreach (writebacks[key][index])
    if (!link_lost[writebacks[key][index].pair]) begin
      count++;
      if (report)
        $display(
            "LEDGER open: WriteBack of socket %0d tag %h to home %0d since cycle %0d",
            key / (4 * TAGS),
            key % TAGS,
            (key / TAGS) % 4,
            writebacks[key][index].opened
        );
    end
    foreach (snoops[key])
    if (!link_lost[snoops[key].pair]) begin
      count++;
      if (report)
        $display(
            "LEDGER open: snoop of home %0d tag %h to socket %0d since cycle %0d",
            key / (4 * TAGS),
            (key / 4) % TAGS,
            key % 4,
            snoops[key].opened
        );
    end
    return count;
  endfunction

  // with the system idle, every message sent has been delivered once and answered
  function automatic string check();
    int open = open_count(1'b1);
    for (int p = 0; p < PAIRS; p++) begin
      if (link_lost[p]) continue;
      for (int d = 0; d < 2; d++)
      for (int vc = 0; vc < VCS; vc++)
      if (sent[p][d][vc] != delivered[p][d][vc])
        return $sformatf(
            "pair %0d direction %0d sent %0d %s messages and delivered %0d",
            p,
            d,
            sent[p][d][vc],
            vc_name(
                vc
            ),
            delivered[p][d][vc]
        );
    end
    if (problems.size() != 0) return problems[0];
    if (open != 0) return $sformatf("%0d messages or transactions are still open", open);
    return "";
  endfunction

  // a reset of the whole system drops every flit in flight and every open transaction
  function automatic void restart();
    for (int p = 0; p < PAIRS; p++) begin
      lane_was_up[p] = 1'b0;
      for (int d = 0; d < 2; d++) begin
        in_flight[p][d].delete();
        next_new[p][d] = 0;
        expected[p][d] = 0;
        last_was_new[p][d] = 1'b1;
        outage[p][d] = 1'b0;
        ack_seen[p][d] = WINDOW - 1;
        for (int vc = 0; vc < VCS; vc++) sent[p][d][vc] = delivered[p][d][vc];
      end
    end
    reads.delete();
    writebacks.delete();
    snoops.delete();
  endfunction

  function automatic void summary();
    longint total = 0;
    for (int p = 0; p < PAIRS; p++)
    for (int d = 0; d < 2; d++) for (int vc = 0; vc < VCS; vc++) total += delivered[p][d][vc];
    $display("message ledger: %0d messages delivered, %0d transactions closed, %0d problems",
             total, closed, problems.size());
  endfunction

  initial begin
    closed = 0;
    for (int p = 0; p < PAIRS; p++) begin
      lane_was_up[p] = 1'b0;
      for (int d = 0; d < 2; d++) begin
        next_new[p][d] = 0;
        expected[p][d] = 0;
        last_was_new[p][d] = 1'b1;
        last_seq[p][d] = 0;
        replay_starts[p][d] = 0;
        ack_seen[p][d] = WINDOW - 1;
        ack_changed[p][d] = 0;
        outage[p][d] = 1'b0;
        resumes[p][d] = 0;
        resume_seq[p][d] = -1;
        resume_oldest[p][d] = -1;
        resume_replayed[p][d] = 1'b0;
        for (int vc = 0; vc < VCS; vc++) begin
          sent[p][d][vc] = 0;
          delivered[p][d][vc] = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    bit lane_up;
    for (int p = 0; p < PAIRS; p++) begin
      lane_up = a_ready[p] === 1'b1 && b_ready[p] === 1'b1;
      if (lane_up) lane_was_up[p] = 1'b1;
      else if (lane_was_up[p]) begin
        outage[p][0] = 1'b1;
        outage[p][1] = 1'b1;
      end
      if (a_tx_valid[p] === 1'b1) on_send(p, 0, a_tx_flit[p], lane_up);
      if (b_tx_valid[p] === 1'b1) on_send(p, 1, b_tx_flit[p], lane_up);
      if (b_rx_valid[p] === 1'b1) on_receive(p, 0, b_rx_flit[p]);
      if (a_rx_valid[p] === 1'b1) on_receive(p, 1, a_rx_flit[p]);
    end
  end

endmodule
