`include "kmr_defs.vh"

package tb_link_pkg;

  import kmr_link_pkg::*;

  // a REQ, SNP or RSP message in bits 63:0, or a DAT beat as header and data
  localparam int ITEM_W = `KMR_LDAT_HDR_W + `KMR_BEAT_W;
  typedef bit [ITEM_W-1:0] item_t;

  localparam int SEQ_SPACE = 1 << `KMR_SEQ_W;
  localparam int HISTORY = 48;

  // sequenced flits may leave for this many cycles after link_down rises
  localparam int DOWN_DRAIN = 1;

  function automatic item_t dat_item(ldat_hdr_t header, beat_t beat);
    return {header, beat};
  endfunction

  function automatic string item_text(int vc, item_t item);
    ldat_hdr_t header = item[ITEM_W-1:`KMR_BEAT_W];
    if (vc != VC_DAT) return $sformatf("msg %h", item[`KMR_LMSG_W-1:0]);
    return $sformatf("hdr %h (beat %0d poison %0d) data %h", header, header[`KMR_LDAT_BEAT],
                     header[`KMR_LDAT_POISON], item[`KMR_BEAT_W-1:0]);
  endfunction

  class link_source;
    int end_id;
    int vc;
    int rate;
    bit enabled;
    bit hold_in_reset;
    bit valid;
    item_t item;
    bit beat_one;
    ldat_hdr_t line_header;
    int serial;
    longint offer_cycle;

    function new(int end_id, int vc);
      this.end_id = end_id;
      this.vc = vc;
      rate = 0;
      enabled = 0;
      hold_in_reset = 0;
      valid = 0;
      item = '0;
      beat_one = 0;
      line_header = '0;
      serial = 0;
      offer_cycle = 0;
    endfunction

    function bit [`KMR_LOP_W-1:0] pick_op();
      case (vc)
        VC_REQ:  return `KMR_LOP_W'($urandom % 4);
        VC_SNP:  return `KMR_LOP_SNP_SHARED + `KMR_LOP_W'($urandom % 3);
        VC_RSP:  return `KMR_LOP_COMP + `KMR_LOP_W'($urandom % 4);
        default: return `KMR_LOP_DATA + `KMR_LOP_W'($urandom % 3);
      endcase
    endfunction

    // random payload with a running number in the low bits to find a message in a log
    function item_t make_item();
      lmsg_t message;
      beat_t beat;
      ldat_hdr_t header;
      serial++;
      if (vc != VC_DAT) begin
        message = {$urandom, $urandom};
        message[`KMR_LMSG_OP] = pick_op();
        message[19:0] = 20'(serial);
        return item_t'(message);
      end
      for (int i = 0; i < `KMR_BEAT_W / 32; i++) beat[32*i+:32] = $urandom;
      beat[23:0] = 24'(serial);
      beat[31:24] = 8'(end_id);
      if (!beat_one) begin
        line_header = `KMR_LDAT_HDR_W'($urandom);
        line_header[`KMR_LDAT_OP] = pick_op();
      end
      header = line_header;
      header[`KMR_LDAT_BEAT] = beat_one;
      header[`KMR_LDAT_POISON] = ($urandom % 4 == 0);
      return dat_item(header, beat);
    endfunction

    // a line that has sent beat 0 always finishes with beat 1
    function void step(bit accepted, longint cycle);
      if (accepted) begin
        valid = 0;
        if (vc == VC_DAT) beat_one = !beat_one;
      end
      if (!valid) begin
        if (beat_one ? (!enabled || $urandom % 100 < rate) : (enabled && $urandom % 100 < rate)) begin
          item = make_item();
          valid = 1;
          offer_cycle = cycle;
        end
      end
    endfunction

    function void restart(longint cycle);
      beat_one = 0;
      valid = 0;
      if (hold_in_reset && enabled) begin
        item = make_item();
        valid = 1;
        offer_cycle = cycle;
      end
    endfunction

    function bit idle();
      return !valid && !beat_one;
    endfunction
  endclass

  class link_sink;
    int ready_pct;
    int stall_max;
    bit hold;
    int stall_left;
    bit ready;
    bit last_valid;
    bit last_ready;
    item_t last_item;

    function new();
      ready_pct = 100;
      stall_max = 1;
      hold = 0;
      stall_left = 0;
      ready = 0;
      last_valid = 0;
      last_ready = 0;
      last_item = '0;
    endfunction

    function bit next_ready();
      if (hold) ready = 0;
      else if (stall_left > 0) begin
        stall_left--;
        ready = 0;
      end else if ($urandom % 100 >= ready_pct) begin
        stall_left = (stall_max > 1) ? $urandom % stall_max : 0;
        ready = 0;
      end else ready = 1;
      return ready;
    endfunction
  endclass

  // expected messages per sending end and virtual channel, delivered in order and once
  class link_scoreboard;
    item_t queue[2][VCS][$];
    longint offered[2][VCS][$];
    longint worst_latency[2][VCS];
    longint pushed[2][VCS];
    longint delivered[2][VCS];
    longint dropped[2][VCS];
    longint cleared[2][VCS];
    bit lossy[2];

    function new();
      for (int d = 0; d < 2; d++) begin
        lossy[d] = 0;
        for (int v = 0; v < VCS; v++) begin
          pushed[d][v] = 0;
          delivered[d][v] = 0;
          dropped[d][v] = 0;
          cleared[d][v] = 0;
          worst_latency[d][v] = 0;
        end
      end
    endfunction

    function void push(int direction, int vc, item_t item, longint offer_cycle);
      queue[direction][vc].push_back(item);
      offered[direction][vc].push_back(offer_cycle);
      pushed[direction][vc]++;
    endfunction

    // latency runs from the cycle the message was first offered to its delivery
    function string check(int direction, int vc, item_t item, longint cycle);
      item_t expected;
      longint latency;
      if (queue[direction][vc].size() == 0)
        return $sformatf("end %s delivered %s %s, nothing was outstanding", direction == 0 ? "b" : "a",
                         vc_name(vc), item_text(vc, item));
      expected = queue[direction][vc].pop_front();
      latency = cycle - offered[direction][vc].pop_front();
      if (latency > worst_latency[direction][vc]) worst_latency[direction][vc] = latency;
      delivered[direction][vc]++;
      if (expected != item)
        return $sformatf("end %s delivered %s number %0d as %s, expected %s", direction == 0 ? "b" : "a",
                         vc_name(vc), delivered[direction][vc], item_text(vc, item), item_text(vc, expected));
      return "";
    endfunction

    function void clear(int direction);
      for (int v = 0; v < VCS; v++) begin
        cleared[direction][v] += longint'(queue[direction][v].size());
        queue[direction][v].delete();
        offered[direction][v].delete();
      end
    endfunction

    function int pending(int direction);
      int total = 0;
      for (int v = 0; v < VCS; v++) total += queue[direction][v].size();
      return total;
    endfunction
  endclass

  // flit checks on both directions, direction d is sent by end d
  class link_flit_monitor;
    // transmit side
    bit [`KMR_SEQ_W-1:0] next_new[2];
    longint sent_total[2];
    longint acked_total[2];
    bit [`KMR_SEQ_W-1:0] last_ack[2];
    bit [`KMR_FLIT_TYPE_W-1:0] copy_type[2][SEQ_SPACE];
    bit [`KMR_FLIT_PAYLOAD] copy_payload[2][SEQ_SPACE];
    int peak_outstanding[2];
    longint replayed[2];
    longint replay_runs[2];
    bit last_was_replay[2];
    bit [`KMR_SEQ_W-1:0] last_replay_seq[2];
    longint naks[2];

    // receive side, direction d arrives at end 1-d
    bit [`KMR_SEQ_W-1:0] expected[2];
    longint accepted_total[2];
    longint accepted[2][VCS];
    longint bad_crc[2];
    longint bad_crc_up[2];
    longint out_of_order[2];
    int peak_held[2][VCS];

    // consumer transfers at end e
    longint taken[2][VCS];

    // sender state by cycle, to judge a flit on arrival
    int latency;
    bit sent_up[2][16];

    // recent flits for a failure report
    flit_t history_flit[$];
    string history_tag[$];

    function new(int latency);
      this.latency = latency;
      for (int d = 0; d < 2; d++) begin
        for (int c = 0; c < 16; c++) sent_up[d][c] = 0;
        reset_direction_tx(d);
        reset_direction_rx(d);
        for (int v = 0; v < VCS; v++) begin
          taken[d][v] = 0;
          peak_held[d][v] = 0;
        end
        peak_outstanding[d] = 0;
        replayed[d] = 0;
        replay_runs[d] = 0;
        naks[d] = 0;
        bad_crc[d] = 0;
        bad_crc_up[d] = 0;
        out_of_order[d] = 0;
      end
    endfunction

    function void reset_direction_tx(int d);
      next_new[d] = 0;
      sent_total[d] = 0;
      acked_total[d] = 0;
      last_ack[d] = '1;
      last_was_replay[d] = 0;
    endfunction

    function void reset_direction_rx(int d);
      expected[d] = 0;
      accepted_total[d] = 0;
      for (int v = 0; v < VCS; v++) accepted[d][v] = 0;
    endfunction

    // end e in reset: its transmit numbering, its receiver and its consumers start again
    function void reset_end(int e);
      reset_direction_tx(e);
      reset_direction_rx(1 - e);
      for (int v = 0; v < VCS; v++) taken[e][v] = 0;
    endfunction

    function void note(string tag, flit_t flit);
      history_tag.push_back(tag);
      history_flit.push_back(flit);
      if (history_tag.size() > HISTORY) begin
        void'(history_tag.pop_front());
        void'(history_flit.pop_front());
      end
    endfunction

    function void dump();
      $display("last %0d flits on the phy:", history_tag.size());
      foreach (history_tag[i]) $display("  %s %s", history_tag[i], flit_text(history_flit[i]));
    endfunction

    function void on_taken(int e, int vc);
      taken[e][vc]++;
    endfunction

    function int outstanding(int d);
      return int'(sent_total[d] - acked_total[d]);
    endfunction

    function void sender_state(int d, bit up, longint cycle);
      sent_up[d][4'(cycle%16)] = up;
    endfunction

    // a flit as its sender put it on the phy
    function string on_tx(int d, flit_t flit, bit up, longint down_cycles, longint cycle);
      string problem;
      bit [`KMR_SEQ_W-1:0] seq = flit[`KMR_FLIT_SEQ];
      bit [`KMR_SEQ_W-1:0] ack = flit[`KMR_FLIT_ACK];
      bit [`KMR_SEQ_W-1:0] lag;
      bit [`KMR_SEQ_W-1:0] credit;
      int kind = int'(flit[`KMR_FLIT_TYPE]);
      int distance;
      bit [`KMR_SEQ_W-1:0] gap;
      bit [`KMR_SEQ_W-1:0] last;
      string who = d == 0 ? "a" : "b";

      note($sformatf("%0d tx %s", cycle, who), flit);
      problem = flit_format_error(flit);
      if (problem != "") return $sformatf("end %s sent a malformed flit (%s)", who, problem);

      if (flit_sequenced(flit)) begin
        if (down_cycles > longint'(DOWN_DRAIN))
          return $sformatf("end %s sent sequenced flit %0d after %0d cycles of link_down", who, seq, down_cycles);
        if (seq == next_new[d]) begin
          sent_total[d]++;
          if (outstanding(d) > `KMR_REPLAY_MAX_OUTSTANDING)
            return $sformatf("end %s sent new flit %0d with %0d flits unacknowledged", who, seq, outstanding(d));
          if (outstanding(d) > peak_outstanding[d]) peak_outstanding[d] = outstanding(d);
          copy_type[d][seq] = flit[`KMR_FLIT_TYPE];
          copy_payload[d][seq] = flit[`KMR_FLIT_PAYLOAD];
          next_new[d]++;
          last_was_replay[d] = 0;
        end else begin
          gap = next_new[d] - seq;
          distance = int'(gap);
          if (longint'(distance) > sent_total[d])
            return $sformatf("end %s sent flit %0d, which is neither new (%0d) nor sent before", who, seq,
                             next_new[d]);
          if (copy_type[d][seq] != flit[`KMR_FLIT_TYPE] || copy_payload[d][seq] != flit[`KMR_FLIT_PAYLOAD])
            return $sformatf("end %s replayed flit %0d with a payload other than its first one (%s %h)", who,
                             seq, type_name(copy_type[d][seq]), copy_payload[d][seq]);
          replayed[d]++;
          if (!last_was_replay[d] || seq != last_replay_seq[d] + 1'b1) replay_runs[d]++;
          last_was_replay[d] = 1;
          last_replay_seq[d] = seq;
        end
      end

      if (flit_carries_state(flit) && up) begin
        lag = 8'(accepted_total[1-d] - 1) - ack;
        if (lag[`KMR_SEQ_W-1]) begin
          last = 8'(accepted_total[1-d] - 1);
          return $sformatf("end %s acknowledged flit %0d, but its last flit received in order is %0d", who, ack, last);
        end
        for (int v = 0; v < VCS; v++) begin
          case (v)
            VC_REQ:  credit = flit[`KMR_FLIT_CREDIT_REQ];
            VC_SNP:  credit = flit[`KMR_FLIT_CREDIT_SNP];
            VC_RSP:  credit = flit[`KMR_FLIT_CREDIT_RSP];
            default: credit = flit[`KMR_FLIT_CREDIT_DAT];
          endcase
          lag = 8'(taken[d][v]) - (credit - 8'(vc_credits(v)));
          if (lag[`KMR_SEQ_W-1])
            return $sformatf("end %s advertised %s count %0d, ahead of the %0d slots freed after %0d initial",
                             who, vc_name(v), credit, taken[d][v], vc_credits(v));
        end
      end

      if (kind == int'(`KMR_FLIT_NAK)) begin
        naks[d]++;
        lag = expected[1-d] - flit[NAK_SEQ_W-1:0];
        if (lag[`KMR_SEQ_W-1])
          return $sformatf("end %s sent NAK %0d, ahead of the flit %0d it expects", who, flit[NAK_SEQ_W-1:0],
                           expected[1-d]);
        if (flit[NAK_SEQ_W-1:0] != ack + 1'b1)
          return $sformatf("end %s sent NAK %0d in a flit that acknowledges %0d, after its error episode ended", who,
                           flit[NAK_SEQ_W-1:0], ack);
      end
      return "";
    endfunction

    // a flit arriving at end 1-d
    function string on_rx(int d, flit_t flit, bit up, longint cycle);
      bit [`KMR_SEQ_W-1:0] ack = flit[`KMR_FLIT_ACK];
      bit [`KMR_SEQ_W-1:0] step;
      string who = d == 0 ? "b" : "a";
      int count;
      string mark = "";

      if (!flit_crc_good(flit)) mark = " (bad crc)";
      note($sformatf("%0d rx %s%s", cycle, who, mark), flit);
      if (!flit_crc_good(flit)) begin
        bad_crc[d]++;
        if (up) bad_crc_up[d]++;
        return "";
      end
      if (!up) return "";

      // acknowledgement of the flits that end 1-d sent, from a sender that was up
      if (flit_carries_state(flit) && sent_up[d][4'((cycle-longint'(latency))%16)]) begin
        step = ack - last_ack[1-d];
        if (int'(step) > outstanding(1 - d))
          return $sformatf("end %s received acknowledgement %0d for flits it has not sent (last %0d, %0d outstanding)",
                           who, ack, last_ack[1-d], outstanding(1 - d));
        acked_total[1-d] += longint'(step);
        last_ack[1-d] = ack;
      end

      if (flit_sequenced(flit)) begin
        if (flit[`KMR_FLIT_SEQ] != expected[d]) begin
          out_of_order[d]++;
          return "";
        end
        expected[d]++;
        accepted_total[d]++;
        for (int v = 0; v < VCS; v++) begin
          count = flit_vc_count(flit, v);
          if (count < 0) return $sformatf("end %s received flit %0d with an unused opcode", who, flit[`KMR_FLIT_SEQ]);
          accepted[d][v] += longint'(count);
          if (accepted[d][v] - taken[1-d][v] > longint'(vc_credits(v)))
            return $sformatf("end %s receive buffer for %s overrun: %0d messages held, %0d credits", who,
                             vc_name(v), accepted[d][v] - taken[1-d][v], vc_credits(v));
          if (accepted[d][v] - taken[1-d][v] > longint'(peak_held[d][v]))
            peak_held[d][v] = int'(accepted[d][v] - taken[1-d][v]);
        end
      end
      return "";
    endfunction
  endclass

endpackage
