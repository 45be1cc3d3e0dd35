`include "kmr_defs.vh"

module tb_link_switch;

  localparam int SLICES = `KMR_SLICES;
  localparam int LINKS = `KMR_LINKS;
  localparam int VCS = 4;
  localparam int REQ = 0;
  localparam int SNP = 1;
  localparam int RSP = 2;
  localparam int DAT = 3;
  localparam int MSG_W = `KMR_LMSG_W;
  localparam int HDR_W = `KMR_LDAT_HDR_W;
  localparam int BEAT_W = `KMR_BEAT_W;
  localparam int PAY_W = HDR_W + BEAT_W;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int BEAT_BIT = `KMR_LDAT_BEAT;
  localparam int CANCEL_BIT = `KMR_LDAT_CANCEL;
  localparam int TAG_LSB = 40;
  localparam longint WATCHDOG = 1000000;

  // requests for one slice that the switch holds per link without stopping the other slices
  localparam int REQ_QUEUE = `KMR_LINK_REQ_CREDITS;

  // a slice sends its requests on one stream per link, stream s*LINKS + k for link k
  localparam int STREAMS = SLICES * LINKS;

  // message payloads sit in the low bits, a dat transfer is {beat, header}
  typedef logic [PAY_W-1:0] payload_t;

  logic clk = 1'b0;
  logic rst;
  string mode;
  int seed;
  longint cycles_limit;
  longint cycle;

  always #2 clk = ~clk;

  // dut side of every channel, per vc
  logic [LINKS-1:0] link_down;
  logic [LINKS-1:0] slice_down;
  logic [STREAMS-1:0] tx_valid[VCS];
  logic [STREAMS-1:0] tx_ready[VCS];
  logic [STREAMS*2-1:0] tx_link[VCS];
  payload_t tx_data[VCS][STREAMS];
  logic [SLICES-1:0] rx_valid[VCS];
  logic [SLICES-1:0] rx_ready[VCS];
  logic [SLICES*2-1:0] rx_link[VCS];
  payload_t rx_data[VCS][SLICES];
  logic [LINKS-1:0] out_valid[VCS];
  logic [LINKS-1:0] out_ready[VCS];
  payload_t out_data[VCS][LINKS];
  logic [LINKS-1:0] in_valid[VCS];
  logic [LINKS-1:0] in_ready[VCS];
  payload_t in_data[VCS][LINKS];

  logic [STREAMS*MSG_W-1:0] tx_msg_flat[3];
  logic [SLICES*MSG_W-1:0] rx_msg_flat[3];
  logic [LINKS*MSG_W-1:0] out_msg_flat[3];
  logic [LINKS*MSG_W-1:0] in_msg_flat[3];
  logic [SLICES*HDR_W-1:0] tx_hdr_flat;
  logic [SLICES*BEAT_W-1:0] tx_beat_flat;
  logic [SLICES*HDR_W-1:0] rx_hdr_flat;
  logic [SLICES*BEAT_W-1:0] rx_beat_flat;
  logic [LINKS*HDR_W-1:0] out_hdr_flat;
  logic [LINKS*BEAT_W-1:0] out_beat_flat;
  logic [LINKS*HDR_W-1:0] in_hdr_flat;
  logic [LINKS*BEAT_W-1:0] in_beat_flat;

  always_comb begin
    for (int vc = 0; vc < 3; vc++) begin
      for (int stream = 0; stream < STREAMS; stream++) begin
        tx_msg_flat[vc][stream*MSG_W+:MSG_W] = tx_data[vc][stream][MSG_W-1:0];
      end
      for (int slice = 0; slice < SLICES; slice++) begin
        rx_data[vc][slice] = PAY_W'(rx_msg_flat[vc][slice*MSG_W+:MSG_W]);
      end
      for (int link = 0; link < LINKS; link++) begin
        in_msg_flat[vc][link*MSG_W+:MSG_W] = in_data[vc][link][MSG_W-1:0];
        out_data[vc][link] = PAY_W'(out_msg_flat[vc][link*MSG_W+:MSG_W]);
      end
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      tx_hdr_flat[slice*HDR_W+:HDR_W] = tx_data[DAT][slice][HDR_W-1:0];
      tx_beat_flat[slice*BEAT_W+:BEAT_W] = tx_data[DAT][slice][PAY_W-1:HDR_W];
      rx_data[DAT][slice] = {rx_beat_flat[slice*BEAT_W+:BEAT_W], rx_hdr_flat[slice*HDR_W+:HDR_W]};
    end
    for (int link = 0; link < LINKS; link++) begin
      in_hdr_flat[link*HDR_W+:HDR_W] = in_data[DAT][link][HDR_W-1:0];
      in_beat_flat[link*BEAT_W+:BEAT_W] = in_data[DAT][link][PAY_W-1:HDR_W];
      out_data[DAT][link] = {out_beat_flat[link*BEAT_W+:BEAT_W], out_hdr_flat[link*HDR_W+:HDR_W]};
    end
  end

  kmr_link_switch dut (
      .clk(clk),
      .rst(rst),
      .link_down(link_down),
      .l2s_link_down(slice_down),
      .s2l_req_valid(tx_valid[REQ]),
      .s2l_req_ready(tx_ready[REQ]),
      .s2l_req_msg(tx_msg_flat[REQ]),
      .s2l_snp_valid(tx_valid[SNP][SLICES-1:0]),
      .s2l_snp_ready(tx_ready[SNP][SLICES-1:0]),
      .s2l_snp_link(tx_link[SNP][SLICES*2-1:0]),
      .s2l_snp_msg(tx_msg_flat[SNP][SLICES*MSG_W-1:0]),
      .s2l_rsp_valid(tx_valid[RSP][SLICES-1:0]),
      .s2l_rsp_ready(tx_ready[RSP][SLICES-1:0]),
      .s2l_rsp_link(tx_link[RSP][SLICES*2-1:0]),
      .s2l_rsp_msg(tx_msg_flat[RSP][SLICES*MSG_W-1:0]),
      .s2l_dat_valid(tx_valid[DAT][SLICES-1:0]),
      .s2l_dat_ready(tx_ready[DAT][SLICES-1:0]),
      .s2l_dat_link(tx_link[DAT][SLICES*2-1:0]),
      .s2l_dat_hdr(tx_hdr_flat),
      .s2l_dat_beat(tx_beat_flat),
      .l2s_req_valid(rx_valid[REQ]),
      .l2s_req_ready(rx_ready[REQ]),
      .l2s_req_link(rx_link[REQ]),
      .l2s_req_msg(rx_msg_flat[REQ]),
      .l2s_snp_valid(rx_valid[SNP]),
      .l2s_snp_ready(rx_ready[SNP]),
      .l2s_snp_link(rx_link[SNP]),
      .l2s_snp_msg(rx_msg_flat[SNP]),
      .l2s_rsp_valid(rx_valid[RSP]),
      .l2s_rsp_ready(rx_ready[RSP]),
      .l2s_rsp_link(rx_link[RSP]),
      .l2s_rsp_msg(rx_msg_flat[RSP]),
      .l2s_dat_valid(rx_valid[DAT]),
      .l2s_dat_ready(rx_ready[DAT]),
      .l2s_dat_link(rx_link[DAT]),
      .l2s_dat_hdr(rx_hdr_flat),
      .l2s_dat_beat(rx_beat_flat),
      .m_link_req_valid(out_valid[REQ]),
      .m_link_req_ready(out_ready[REQ]),
      .m_link_req_msg(out_msg_flat[REQ]),
      .m_link_snp_valid(out_valid[SNP]),
      .m_link_snp_ready(out_ready[SNP]),
      .m_link_snp_msg(out_msg_flat[SNP]),
      .m_link_rsp_valid(out_valid[RSP]),
      .m_link_rsp_ready(out_ready[RSP]),
      .m_link_rsp_msg(out_msg_flat[RSP]),
      .m_link_dat_valid(out_valid[DAT]),
      .m_link_dat_ready(out_ready[DAT]),
      .m_link_dat_hdr(out_hdr_flat),
      .m_link_dat_beat(out_beat_flat),
      .s_link_req_valid(in_valid[REQ]),
      .s_link_req_ready(in_ready[REQ]),
      .s_link_req_msg(in_msg_flat[REQ]),
      .s_link_snp_valid(in_valid[SNP]),
      .s_link_snp_ready(in_ready[SNP]),
      .s_link_snp_msg(in_msg_flat[SNP]),
      .s_link_rsp_valid(in_valid[RSP]),
      .s_link_rsp_ready(in_ready[RSP]),
      .s_link_rsp_msg(in_msg_flat[RSP]),
      .s_link_dat_valid(in_valid[DAT]),
      .s_link_dat_ready(in_ready[DAT]),
      .s_link_dat_hdr(in_hdr_flat),
      .s_link_dat_beat(in_beat_flat)
  );

  // expected transfers per (source, vc, destination) in order
  payload_t to_link[SLICES][VCS][LINKS][$];
  payload_t to_slice[LINKS][VCS][SLICES][$];

  // driver state: the second beat of a pair is owed to this link
  bit slice_pair_open[SLICES];
  int slice_pair_link[SLICES];
  payload_t slice_pair_beat[SLICES];
  int slice_gap[SLICES];
  bit link_pair_open[LINKS];
  payload_t link_pair_beat[LINKS];
  int link_gap[LINKS];

  // stall windows
  bit generating;
  int stalled_slice;
  longint stall_until;
  int stalled_link;
  longint link_stall_until;
  longint window_delivered[SLICES][VCS];
  longint window_sent[LINKS][VCS];
  longint hold_sent[SLICES][LINKS];
  longint next_hold;
  longint next_down;

  // home-full windows: one slice takes no request while the others must keep receiving theirs
  int held_slice;
  longint held_until;
  longint held_quiet_from;
  int held_budget[LINKS];
  longint held_windows;
  longint held_filled;
  longint held_offered;
  longint held_delivered;
  longint next_reset;
  bit first_cycle_after_reset;

  // counters
  longint sent_by_slice[VCS];
  longint taken_by_link[VCS];
  longint sent_by_link[VCS];
  longint taken_by_slice[VCS];
  longint dropped;
  longint pairs_out;
  longint pairs_in;
  longint stall_windows;
  longint link_stall_windows;
  longint downs;
  longint resets;
  longint first_cycle_checks;

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, "tb_link_switch");
  endtask

  // routing, written from the interface tables
  function automatic int slice_of_line(input logic [LINE_W-1:0] line);
    logic [1:0] folded = '0;
    for (int group = 0; group < LINE_W / 2; group++) folded ^= line[2*group+:2];
    return int'(folded);
  endfunction

  function automatic int route(input int vc, input payload_t data);
    case (vc)
      REQ, SNP: return slice_of_line(data[LINE_W-1:0]);
      RSP: return int'(data[TAG_LSB+6+:2]);
      default: return int'(data[6+:2]);
    endcase
  endfunction

  function automatic payload_t random_payload();
    payload_t data;
    for (int word = 0; word < (PAY_W + 31) / 32; word++) begin
      data[word*32+:32] = $urandom();
    end
    return data;
  endfunction

  // streams of a vc at the slices, and the slice that sends on a stream
  function automatic int tx_streams(input int vc);
    return vc == REQ ? STREAMS : SLICES;
  endfunction

  function automatic int tx_slice(input int vc, input int stream);
    return vc == REQ ? stream / LINKS : stream;
  endfunction

  // the sending slice sits in the top bits, of the message or of the beat
  function automatic int source_of(input int vc, input payload_t data);
    return vc == DAT ? int'(data[PAY_W-2+:2]) : int'(data[MSG_W-2+:2]);
  endfunction

  function automatic payload_t slice_message(input int vc, input int slice);
    payload_t data = random_payload();
    if (vc == DAT) begin
      data[PAY_W-2+:2] = 2'(slice);
    end else begin
      data[PAY_W-1:MSG_W] = '0;
      data[MSG_W-2+:2] = 2'(slice);
    end
    return data;
  endfunction

  // a message from a link for slice `target`
  function automatic payload_t link_message(input int vc, input int target);
    payload_t data = random_payload();
    if (vc != DAT) data[PAY_W-1:MSG_W] = '0;
    case (vc)
      REQ, SNP: begin
        data[1:0] = 2'b00;
        data[1:0] = 2'(target ^ slice_of_line(data[LINE_W-1:0]));
      end
      RSP: data[TAG_LSB+6+:2] = 2'(target);
      default: data[6+:2] = 2'(target);
    endcase
    return data;
  endfunction

  task automatic clear_all();
    for (int source = 0; source < SLICES; source++) begin
      for (int vc = 0; vc < VCS; vc++) begin
        for (int link = 0; link < LINKS; link++) begin
          to_link[source][vc][link].delete();
          to_slice[link][vc][source].delete();
        end
      end
      slice_pair_open[source] = 0;
      slice_gap[source] = 0;
    end
    for (int link = 0; link < LINKS; link++) begin
      link_pair_open[link] = 0;
      link_gap[link] = 0;
    end
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_limit)) cycles_limit = 30000;
    $display("tb_link_switch: mode %s seed %0d cycles %0d", mode, seed, cycles_limit);
    rst = 1'b1;
    link_down = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      tx_valid[vc]  = '0;
      tx_link[vc]   = '0;
      rx_ready[vc]  = '0;
      out_ready[vc] = '0;
      in_valid[vc]  = '0;
      for (int stream = 0; stream < STREAMS; stream++) tx_data[vc][stream] = '0;
      for (int link = 0; link < LINKS; link++) in_data[vc][link] = '0;
    end
    generating = 1;
    stalled_slice = -1;
    stalled_link = -1;
    held_slice = -1;
    next_down = 2000 + $urandom_range(4000);
    next_hold = 1000;
    next_reset = 3000 + $urandom_range(3000);
    clear_all();
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      step();
    end
  end

  task automatic step();
    longint now = cycle - 1;

    if (now > WATCHDOG) fail("watchdog");
    if (now == 3) begin
      rst <= 1'b0;
      first_cycle_after_reset = 1;
      drive();
      return;
    end
    if (rst) return;

    check_first_cycle();
    observe();

    // a link that goes down stays down, and its messages still in the switch are dropped
    if (mode == "down" && now >= next_down && generating) begin
      int link = $urandom_range(LINKS - 1);
      if (!link_down[link] && $countones(link_down) < 2) begin
        link_down[link] <= 1'b1;
        downs++;
      end
      next_down = now + 3000 + $urandom_range(5000);
    end
    for (int link = 0; link < LINKS; link++) begin
      if (slice_down[link]) begin
        for (int vc = 0; vc < VCS; vc++) begin
          for (int target = 0; target < SLICES; target++) begin
            dropped += to_slice[link][vc][target].size();
            to_slice[link][vc][target].delete();
          end
        end
      end
    end

    // reset in mid-traffic
    if (mode == "reset" && now >= next_reset && generating) begin
      rst <= 1'b1;
      resets++;
      next_reset = now + 2000 + $urandom_range(4000);
      clear_all();
      link_down <= '0;
      fork
        begin
          repeat (1 + $urandom_range(4)) @(posedge clk);
          rst <= 1'b0;
          first_cycle_after_reset = 1;
          drive();
        end
      join_none
      for (int vc = 0; vc < VCS; vc++) begin
        tx_valid[vc] <= '0;
        in_valid[vc] <= '0;
      end
      return;
    end

    drive();
  endtask

  // every transfer that happened in the cycle that just ended
  task automatic observe();
    for (int vc = 0; vc < VCS; vc++) begin
      for (int stream = 0; stream < tx_streams(vc); stream++) begin
        int slice = tx_slice(vc, stream);
        if (tx_valid[vc][stream] && tx_ready[vc][stream]) begin
          int link = int'(tx_link[vc][stream*2+:2]);
          if (vc == REQ && link != stream % LINKS) fail("a request on the stream of another link");
          to_link[slice][vc][link].push_back(tx_data[vc][stream]);
          sent_by_slice[vc]++;
          if (vc == DAT) begin
            if (!tx_data[vc][stream][BEAT_BIT] && !tx_data[vc][stream][CANCEL_BIT]) begin
              slice_pair_open[slice] = 1;
              slice_pair_link[slice] = link;
            end else begin
              slice_pair_open[slice] = 0;
            end
          end
        end
      end
      for (int slice = 0; slice < SLICES; slice++) begin
        if (rx_valid[vc][slice] && rx_ready[vc][slice]) begin
          int link = int'(rx_link[vc][slice*2+:2]);
          payload_t want;
          if (route(vc, rx_data[vc][slice]) != slice)
            fail($sformatf("vc %0d delivered to slice %0d", vc, slice));
          if (to_slice[link][vc][slice].size() == 0) begin
            fail($sformatf(
                 "vc %0d: slice %0d got a message from link %0d that was not sent", vc, slice, link
                 ));
          end
          want = to_slice[link][vc][slice].pop_front();
          if (want != rx_data[vc][slice]) begin
            fail($sformatf(
                 "vc %0d: slice %0d got a message from link %0d out of order", vc, slice, link));
          end
          taken_by_slice[vc]++;
          window_delivered[slice][vc]++;
          if (vc == REQ && held_slice >= 0) begin
            if (slice == held_slice) fail("a request reached the slice that holds them back");
            held_delivered++;
          end
          if (vc == DAT && rx_data[vc][slice][BEAT_BIT]) pairs_in++;
        end
      end
      for (int link = 0; link < LINKS; link++) begin
        if (out_valid[vc][link] && out_ready[vc][link]) begin
          int source = source_of(vc, out_data[vc][link]);
          payload_t want;
          if (to_link[source][vc][link].size() == 0) begin
            fail($sformatf(
                 "vc %0d: link %0d got a message from slice %0d that was not sent", vc, link, source
                 ));
          end
          want = to_link[source][vc][link].pop_front();
          if (want != out_data[vc][link]) begin
            fail($sformatf(
                 "vc %0d: link %0d got a message from slice %0d out of order", vc, link, source));
          end
          taken_by_link[vc]++;
          window_sent[link][vc]++;
          if (vc == REQ) hold_sent[source][link]++;
          if (vc == DAT && out_data[vc][link][BEAT_BIT]) pairs_out++;
        end
        if (in_valid[vc][link] && in_ready[vc][link]) begin
          to_slice[link][vc][route(vc, in_data[vc][link])].push_back(in_data[vc][link]);
          sent_by_link[vc]++;
          if (vc == DAT) begin
            link_pair_open[link] = !in_data[vc][link][BEAT_BIT] && !in_data[vc][link][CANCEL_BIT];
          end
        end
      end
    end
  endtask

  // the first cycle after reset takes a transfer per link and vc, and every link message
  task automatic check_first_cycle();
    if (!first_cycle_after_reset) return;
    first_cycle_after_reset = 0;
    for (int vc = 0; vc < VCS; vc++) begin
      for (int link = 0; link < LINKS; link++) begin
        int asked = 0;
        int taken = 0;
        for (int stream = 0; stream < tx_streams(vc); stream++) begin
          if (tx_valid[vc][stream] && int'(tx_link[vc][stream*2+:2]) == link) asked++;
          if (tx_valid[vc][stream] && tx_ready[vc][stream] && int'(tx_link[vc][stream*2+:2]) == link)
            taken++;
        end
        if (asked != 0 && taken == 0)
          fail("slice transfer not taken in the first cycle after reset");
        if (in_valid[vc][link] && !in_ready[vc][link])
          fail("link transfer not taken in the first cycle after reset");
        if (asked != 0 || in_valid[vc][link]) first_cycle_checks++;
      end
    end
  endtask

  // the slice that a new link message goes to
  function automatic int link_target(input int vc, input int link);
    int target;
    if (mode == "rate") return link;
    if (vc != REQ || held_slice < 0) return $urandom_range(SLICES - 1);
    if (held_budget[link] > 0 && $urandom_range(99) < 40) begin
      held_budget[link]--;
      held_offered++;
      if (held_budget[link] == 0) held_filled++;
      return held_slice;
    end
    target = $urandom_range(SLICES - 2);
    return target >= held_slice ? target + 1 : target;
  endfunction

  // a window opens with every link allowed as many requests for the held slice as fit its queue,
  // and closes once the other slices have had time to take every request sent to them
  task automatic home_full_window(input longint now);
    if (held_slice < 0) begin
      if (now < 500 || $urandom_range(499) != 0) return;
      held_slice = $urandom_range(SLICES - 1);
      held_until = now + 1500 + $urandom_range(1500);
      held_quiet_from = held_until - 150;
      held_delivered = 0;
      for (int link = 0; link < LINKS; link++) begin
        held_budget[link] = REQ_QUEUE - to_slice[link][REQ][held_slice].size();
        if (held_budget[link] < 0) held_budget[link] = 0;
      end
    end else if (now >= held_until) begin
      for (int link = 0; link < LINKS; link++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          if (slice != held_slice && to_slice[link][REQ][slice].size() != 0) begin
            fail($sformatf(
                 "%0d requests from link %0d for slice %0d waited behind slice %0d, whose home was full",
                 to_slice[link][REQ][slice].size(),
                 link,
                 slice,
                 held_slice
                 ));
          end
        end
      end
      if (held_delivered < 100) begin
        fail($sformatf(
             "only %0d requests delivered while slice %0d held its requests",
             held_delivered,
             held_slice
             ));
      end
      held_windows++;
      held_slice = -1;
    end
  endtask

  task automatic drive();
    longint now = cycle - 1;
    bit stalling;

    // stall windows: one slice stops taking requests, one link stops taking requests
    if (mode == "stall" && generating) begin
      if (stalled_slice < 0 && $urandom_range(999) == 0) begin
        stalled_slice = $urandom_range(SLICES - 1);
        stall_until   = now + 1000 + $urandom_range(2000);
        for (int slice = 0; slice < SLICES; slice++)
        for (int vc = 0; vc < VCS; vc++) window_delivered[slice][vc] = 0;
      end else if (stalled_slice >= 0 && now >= stall_until) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          for (int vc = SNP; vc < VCS; vc++) begin
            if (window_delivered[slice][vc] < 50) begin
              fail($sformatf(
                   "only %0d vc %0d deliveries to slice %0d while slice %0d held its requests",
                   window_delivered[slice][vc],
                   vc,
                   slice,
                   stalled_slice
                   ));
            end
          end
        end
        stall_windows++;
        stalled_slice = -1;
      end
      if (stalled_link < 0 && $urandom_range(999) == 0) begin
        stalled_link = $urandom_range(LINKS - 1);
        link_stall_until = now + 1000 + $urandom_range(2000);
        for (int link = 0; link < LINKS; link++)
        for (int vc = 0; vc < VCS; vc++) window_sent[link][vc] = 0;
      end else if (stalled_link >= 0 && now >= link_stall_until) begin
        for (int link = 0; link < LINKS; link++) begin
          for (int vc = REQ; vc < VCS; vc++) begin
            if (vc == REQ && link == stalled_link) continue;
            if (window_sent[link][vc] < 50) begin
              fail($sformatf(
                   "only %0d vc %0d transfers on link %0d while link %0d held its requests",
                   window_sent[link][vc],
                   vc,
                   link,
                   stalled_link
                   ));
            end
          end
        end
        link_stall_windows++;
        stalled_link = -1;
      end
    end

    // one link takes no request for thousands of cycles, as in a retrain, while every slice's
    // requests for the other links keep leaving
    if (mode == "req_hold" && generating) begin
      if (stalled_link < 0 && now >= next_hold) begin
        stalled_link = $urandom_range(LINKS - 1);
        link_stall_until = now + 5000 + $urandom_range(3000);
        for (int slice = 0; slice < SLICES; slice++)
        for (int link = 0; link < LINKS; link++) hold_sent[slice][link] = 0;
      end else if (stalled_link >= 0 && now >= link_stall_until) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          for (int link = 0; link < LINKS; link++) begin
            if (link != stalled_link && hold_sent[slice][link] < 200) begin
              fail($sformatf(
                   "only %0d requests of slice %0d left on link %0d while link %0d took none",
                   hold_sent[slice][link],
                   slice,
                   link,
                   stalled_link
                   ));
            end
          end
          if (hold_sent[slice][stalled_link] != 0) fail("a request left on the held link");
        end
        link_stall_windows++;
        stalled_link = -1;
        next_hold = now + 1000;
      end
    end

    if (mode == "home_full" && generating) home_full_window(now);

    // consumers: requests may wait, responses and data always drain soon
    for (int vc = 0; vc < VCS; vc++) begin
      logic [SLICES-1:0] slice_ready;
      logic [ LINKS-1:0] link_ready;
      for (int slice = 0; slice < SLICES; slice++) begin
        stalling = vc == REQ && (slice == stalled_slice || slice == held_slice);
        slice_ready[slice] = !stalling &&
            (!generating || mode == "rate" || $urandom_range(99) < (vc >= RSP ? 90 : 70));
      end
      for (int link = 0; link < LINKS; link++) begin
        stalling = vc == REQ && link == stalled_link;
        link_ready[link] = link_down[link] || (!stalling && (!generating || mode == "rate"
                                                             || $urandom_range(99) < 75));
      end
      rx_ready[vc]  <= slice_ready;
      out_ready[vc] <= link_ready;
    end

    // slice senders, on a request stream for its own link only
    for (int vc = 0; vc < VCS; vc++) begin
      for (int stream = 0; stream < tx_streams(vc); stream++) begin
        int slice = tx_slice(vc, stream);
        int fixed = vc == REQ ? stream % LINKS : -1;
        bit offer;
        if (tx_valid[vc][stream] && !tx_ready[vc][stream]) continue;
        if (mode == "rate") offer = slice < LINKS && (fixed < 0 || fixed == slice);
        else offer = $urandom_range(99) < (fixed < 0 ? 50 : 25);
        if (vc == DAT && slice_pair_open[slice]) begin
          // second beat, to the same link, after a short gap now and then
          if (slice_gap[slice] > 0) begin
            slice_gap[slice]--;
            tx_valid[vc][slice] <= 1'b0;
          end else begin
            payload_t data = slice_message(DAT, slice);
            data[BEAT_BIT]   = 1'b1;
            data[CANCEL_BIT] = 1'b0;
            tx_valid[vc][stream] <= 1'b1;
            tx_link[vc][stream*2+:2] <= 2'(slice_pair_link[slice]);
            tx_data[vc][stream] <= data;
          end
        end else if (generating && offer) begin
          payload_t data = slice_message(vc, slice);
          int link = mode == "rate" ? slice : $urandom_range(LINKS - 1);
          if (vc == DAT) begin
            data[BEAT_BIT]   = 1'b0;
            data[CANCEL_BIT] = $urandom_range(99) < 15;
            slice_gap[slice] = mode != "rate" && $urandom_range(99) < 20 ? $urandom_range(3) : 0;
          end
          tx_valid[vc][stream] <= 1'b1;
          tx_link[vc][stream*2+:2] <= 2'(fixed >= 0 ? fixed : link);
          tx_data[vc][stream] <= data;
        end else begin
          tx_valid[vc][stream] <= 1'b0;
          tx_link[vc][stream*2+:2] <= 2'(fixed >= 0 ? fixed : $urandom_range(3));
          tx_data[vc][stream] <= random_payload();
        end
      end
    end

    // link senders, silent while their link is down
    for (int vc = 0; vc < VCS; vc++) begin
      for (int link = 0; link < LINKS; link++) begin
        if (link_down[link]) begin
          in_valid[vc][link] <= 1'b0;
          link_pair_open[link] = 0;
          continue;
        end
        if (in_valid[vc][link] && !in_ready[vc][link]) continue;
        if (vc == DAT && link_pair_open[link]) begin
          if (link_gap[link] > 0) begin
            link_gap[link]--;
            in_valid[vc][link] <= 1'b0;
          end else begin
            payload_t data = link_message(DAT, int'(link_pair_beat[link][6+:2]));
            data[7:0] = link_pair_beat[link][7:0];
            data[BEAT_BIT] = 1'b1;
            data[CANCEL_BIT] = 1'b0;
            in_valid[vc][link] <= 1'b1;
            in_data[vc][link]  <= data;
          end
        end else if (generating && !(vc == REQ && held_slice >= 0 && now >= held_quiet_from)
                     && (mode == "rate" || $urandom_range(
                99
            ) < 50)) begin
          payload_t data = link_message(vc, link_target(vc, link));
          if (vc == DAT) begin
            data[BEAT_BIT] = 1'b0;
            data[CANCEL_BIT] = $urandom_range(99) < 15;
            link_pair_beat[link] = data;
            link_gap[link] = mode != "rate" && $urandom_range(99) < 20 ? $urandom_range(3) : 0;
          end
          in_valid[vc][link] <= 1'b1;
          in_data[vc][link]  <= data;
        end else begin
          in_valid[vc][link] <= 1'b0;
          in_data[vc][link]  <= random_payload();
        end
      end
    end
  endtask

  // end of test: stop sending, let everything drain
  initial begin
    wait (cycle >= cycles_limit);
    generating = 0;
    stalled_slice = -1;
    stalled_link = -1;
    held_slice = -1;
    repeat (400) @(posedge clk);
    for (int source = 0; source < SLICES; source++) begin
      for (int vc = 0; vc < VCS; vc++) begin
        for (int link = 0; link < LINKS; link++) begin
          if (to_link[source][vc][link].size() != 0) begin
            fail($sformatf(
                 "%0d vc %0d messages from slice %0d never reached link %0d",
                 to_link[source][vc][link].size(),
                 vc,
                 source,
                 link
                 ));
          end
          if (to_slice[link][vc][source].size() != 0) begin
            fail($sformatf(
                 "%0d vc %0d messages from link %0d never reached slice %0d",
                 to_slice[link][vc][source].size(),
                 vc,
                 link,
                 source
                 ));
          end
        end
      end
    end
    for (int vc = 0; vc < VCS; vc++) begin
      $display(
          "tb_link_switch: vc %0d: %0d sent by slices, %0d taken by links, %0d sent by links, %0d taken by slices",
          vc, sent_by_slice[vc], taken_by_link[vc], sent_by_link[vc], taken_by_slice[vc]);
    end
    $display(
        "tb_link_switch: %0d pairs out, %0d pairs in, %0d dropped after link down, %0d downs, %0d resets",
        pairs_out, pairs_in, dropped, downs, resets);
    $display(
        "tb_link_switch: %0d slice stall windows, %0d link stall windows, %0d first-cycle checks",
        stall_windows, link_stall_windows, first_cycle_checks);
    for (int vc = 0; vc < VCS; vc++) begin
      if (taken_by_link[vc] == 0 || taken_by_slice[vc] == 0) fail("a vc carried nothing");
    end
    if (mode == "stall" && (stall_windows == 0 || link_stall_windows == 0)) fail("no stall window");
    if (mode == "req_hold" && link_stall_windows < 2) fail("fewer than two request hold windows");
    if (mode == "rate") begin
      // slice k sends only to link k and link k only to slice k, every channel offered every cycle
      for (int vc = 0; vc < VCS; vc++) begin
        real link_rate;
        real slice_rate;
        link_rate  = real'(taken_by_link[vc]) / real'(LINKS * (cycles_limit - 4));
        slice_rate = real'(taken_by_slice[vc]) / real'(LINKS * (cycles_limit - 4));
        $display("tb_link_switch: vc %0d: %.3f transfers per cycle per link out, %.3f per slice in",
                 vc, link_rate, slice_rate);
        if (link_rate < 0.99 || slice_rate < 0.99)
          fail("a channel ran below one transfer per cycle");
      end
    end
    if (mode == "home_full") begin
      $display(
          "tb_link_switch: %0d home-full windows, %0d requests for the held slices, %0d queues filled",
          held_windows, held_offered, held_filled);
      if (held_windows < 3 || held_filled == 0) fail("too few home-full windows");
    end
    if (mode == "down" && downs == 0) fail("no link went down");
    if (mode == "reset" && resets == 0) fail("no reset");
    $display("TEST PASSED");
    $finish;
  end

endmodule
