`include "kmr_defs.vh"

// Both directions of one PHY pair, seen at the PHY model. A flit counts as sent when the lane
// carries it, and as accepted when it arrives with a good crc and the sequence number that the
// specification's receiver expects.
module kmr_sys_link_monitor
  import kmr_sys_pkg::*;
  import kmr_link_pkg::*;
#(
    parameter int PAIR = 0,
    parameter int A_SOCKET = 0,
    parameter int B_SOCKET = 1
) (
    input logic                   clk,
    input logic                   a_ready,
    input logic                   b_ready,
    input logic                   a_tx_valid,
    input logic [`KMR_FLIT_W-1:0] a_tx_flit,
    input logic                   b_tx_valid,
    input logic [`KMR_FLIT_W-1:0] b_tx_flit,
    input logic                   a_rx_valid,
    input logic [`KMR_FLIT_W-1:0] a_rx_flit,
    input logic                   b_rx_valid,
    input logic [`KMR_FLIT_W-1:0] b_rx_flit
);

  localparam int WINDOW = `KMR_REPLAY_DEPTH;

  flit_t original[2][WINDOW];
  bit original_valid[2][WINDOW];
  int next_new[2];
  int expected[2];

  function automatic longint cycle_now();
    return longint'(($time + 1) / 2);
  endfunction

  function automatic void fail(string text);
    $display("TEST FAILED: link pair %0d (socket %0d and %0d) cycle %0d: %s", PAIR, A_SOCKET,
             B_SOCKET, cycle_now(), text);
    $fatal(1);
  endfunction

  // the part of a flit that a replay must repeat
  function automatic flit_t body(flit_t flit);
    flit[`KMR_FLIT_CRC] = '0;
    flit[`KMR_FLIT_ACK] = '0;
    flit[`KMR_FLIT_CREDIT_REQ] = '0;
    flit[`KMR_FLIT_CREDIT_SNP] = '0;
    flit[`KMR_FLIT_CREDIT_RSP] = '0;
    flit[`KMR_FLIT_CREDIT_DAT] = '0;
    return flit;
  endfunction

  function automatic void restart(int d);
    next_new[d] = 0;
    expected[d] = 0;
    for (int seq = 0; seq < WINDOW; seq++) original_valid[d][seq] = 1'b0;
    link_stats[PAIR][d].initializations++;
  endfunction

  function automatic void log_message(int d, lmsg_t msg);
    link_event_t entry;
    entry = '{default: 0};
    entry.cycle = cycle_now();
    entry.from_socket = d == 0 ? A_SOCKET : B_SOCKET;
    entry.to_socket = d == 0 ? B_SOCKET : A_SOCKET;
    entry.op = int'(msg[`KMR_LMSG_OP]);
    entry.line = msg[`KMR_LMSG_LINE];
    entry.tag = int'(msg[`KMR_LMSG_TAG]);
    entry.src_tag = int'(msg[`KMR_LMSG_SRC_TAG]);
    entry.state = int'(msg[`KMR_LMSG_STATE]);
    entry.error = msg[`KMR_LMSG_ERR];
    entry.hit = msg[`KMR_LMSG_HIT];
    link_log.push_back(entry);
  endfunction

  function automatic void log_data(int d, ldat_hdr_t header);
    link_event_t entry;
    entry = '{default: 0};
    entry.cycle = cycle_now();
    entry.from_socket = d == 0 ? A_SOCKET : B_SOCKET;
    entry.to_socket = d == 0 ? B_SOCKET : A_SOCKET;
    entry.op = int'(header[`KMR_LDAT_OP]);
    entry.tag = int'(header[`KMR_LDAT_TAG]);
    entry.src_tag = int'(header[`KMR_LDAT_SRC_TAG]);
    entry.state = int'(header[`KMR_LDAT_STATE]);
    entry.error = header[`KMR_LDAT_ERR];
    entry.data = 1'b1;
    entry.beat = header[`KMR_LDAT_BEAT];
    entry.cancel = header[`KMR_LDAT_CANCEL];
    entry.poison = header[`KMR_LDAT_POISON];
    link_log.push_back(entry);
  endfunction

  // slots fill from slot 0, and one channel takes at most two consecutive slots
  function automatic string slot_error(flit_t flit);
    bit [`KMR_SLOT_W-1:0] slot;
    int count[VCS];
    int last[VCS];
    bit gap = 1'b0;
    int vc;
    for (int v = 0; v < VCS; v++) begin
      count[v] = 0;
      last[v]  = -2;
    end
    for (int index = 0; index < flit_slots(flit); index++) begin
      slot = flit_slot(flit, index);
      if (!slot[`KMR_SLOT_VALID]) begin
        gap = 1'b1;
        continue;
      end
      if (gap) return $sformatf("slot %0d is used after an empty slot", index);
      vc = op_vc(slot[`KMR_LMSG_OP]);
      if (count[vc] != 0 && last[vc] != index - 1)
        return $sformatf("channel %s is not in consecutive slots", vc_name(vc));
      count[vc]++;
      last[vc] = index;
      if (count[vc] > 2) return $sformatf("channel %s takes more than two slots", vc_name(vc));
    end
    return "";
  endfunction

  // Flit leaving the sender. A flit sent while the far end is not ready is lost on the lane but
  // still takes its sequence number, and the sender replays it later.
  function automatic void on_send(int d, flit_t flit, bit lane_up);
    string problem = flit_format_error(flit);
    int seq = int'(flit[`KMR_FLIT_SEQ]);
    int kind = int'(flit[`KMR_FLIT_TYPE]);
    if (problem != "")
      fail($sformatf("direction %0d sent a malformed flit (%s): %s", d, problem, flit_text(flit)));
    if (lane_up) link_stats[PAIR][d].carried++;
    if (kind == int'(`KMR_FLIT_INIT) || kind == int'(`KMR_FLIT_INIT_ACK)) begin
      if (flit[`KMR_FLIT_SEQ] != 0 || flit[`KMR_FLIT_ACK] != 8'hff ||
          int'(flit[`KMR_FLIT_CREDIT_REQ]) != `KMR_LINK_REQ_CREDITS ||
          int'(flit[`KMR_FLIT_CREDIT_SNP]) != `KMR_LINK_SNP_CREDITS ||
          int'(flit[`KMR_FLIT_CREDIT_RSP]) != `KMR_LINK_RSP_CREDITS ||
          int'(flit[`KMR_FLIT_CREDIT_DAT]) != `KMR_LINK_DAT_CREDITS || flit[`KMR_FLIT_PAYLOAD] != '0)
        fail($sformatf("direction %0d sent an initialization flit with other fields than SEQ 0, ACK 255, the initial credits and a zero payload: %s",
                       d, flit_text(flit)));
      restart(d);
      return;
    end
    if (!flit_sequenced(flit)) return;
    problem = slot_error(flit);
    if (problem != "")
      fail($sformatf(
           "direction %0d sent a flit whose slots break the placement rule (%s): %s",
           d,
           problem,
           flit_text(
               flit
           )
           ));
    if (seq == next_new[d]) begin
      original[d][seq] = body(flit);
      original_valid[d][seq] = 1'b1;
      next_new[d] = (next_new[d] + 1) % WINDOW;
      link_stats[PAIR][d].new_flits++;
    end else begin
      if (!original_valid[d][seq])
        fail($sformatf(
             "direction %0d sent sequence %0d, neither new (next is %0d) nor sent before",
             d,
             seq,
             next_new[d]
             ));
      if (body(flit) != original[d][seq])
        fail($sformatf(
             "direction %0d replayed sequence %0d with other content: %s, first sent %s",
             d,
             seq,
             flit_text(
                 flit
             ),
             flit_text(
                 original[d][seq]
             )
             ));
      if (lane_up) link_stats[PAIR][d].replayed++;
    end
  endfunction

  // flit reaching the receiver
  function automatic void on_receive(int d, flit_t flit);
    int seq = int'(flit[`KMR_FLIT_SEQ]);
    bit [`KMR_SLOT_W-1:0] slot;
    if (!flit_crc_good(flit)) begin
      link_stats[PAIR][d].bad_crc++;
      return;
    end
    if (!flit_sequenced(flit)) return;
    if (seq != expected[d]) begin
      link_stats[PAIR][d].out_of_sequence++;
      return;
    end
    if (!original_valid[d][seq])
      fail($sformatf("direction %0d delivered sequence %0d, which was never sent", d, seq));
    if (body(flit) != original[d][seq])
      fail($sformatf(
           "direction %0d delivered sequence %0d with content that differs from the flit sent: %s, sent %s",
           d,
           seq,
           flit_text(
               flit
           ),
           flit_text(
               original[d][seq]
           )
           ));
    expected[d] = (expected[d] + 1) % WINDOW;
    link_stats[PAIR][d].accepted++;
    for (int index = 0; index < flit_slots(flit); index++) begin
      slot = flit_slot(flit, index);
      if (!slot[`KMR_SLOT_VALID]) continue;
      link_stats[PAIR][d].messages++;
      if (log_enable) log_message(d, slot[`KMR_SLOT_MSG]);
    end
    if (flit[`KMR_FLIT_TYPE] == `KMR_FLIT_DATA) begin
      link_stats[PAIR][d].messages++;
      link_stats[PAIR][d].data_beats++;
      if (log_enable) log_data(d, flit_dat_hdr(flit));
    end
  endfunction

  // every flit sent since the last initialization has been delivered once
  function automatic string drained(int d);
    if (next_new[d] != expected[d])
      return $sformatf(
          "direction %0d of pair %0d: %0d flits sent, %0d delivered in sequence",
          d,
          PAIR,
          link_stats[PAIR][d].new_flits,
          link_stats[PAIR][d].accepted
      );
    return "";
  endfunction

  initial begin
    for (int d = 0; d < 2; d++) begin
      link_stats[PAIR][d] = '{default: 0};
      next_new[d] = 0;
      expected[d] = 0;
      for (int seq = 0; seq < WINDOW; seq++) original_valid[d][seq] = 1'b0;
    end
    link_lost[PAIR] = 1'b0;
  end

  always @(posedge clk) begin
    bit lane_up;
    lane_up = a_ready === 1'b1 && b_ready === 1'b1;
    if (a_ready === 1'b1 && a_tx_valid === 1'b1) on_send(0, a_tx_flit, lane_up);
    if (b_ready === 1'b1 && b_tx_valid === 1'b1) on_send(1, b_tx_flit, lane_up);
    if (b_rx_valid === 1'b1) on_receive(0, b_rx_flit);
    if (a_rx_valid === 1'b1) on_receive(1, a_rx_flit);
  end

endmodule
