`include "kmr_defs.vh"

module kmr_phy_model
  import kmr_link_pkg::*;
#(
    parameter int PAIRS = 1,
    parameter int LATENCY = 8,
    parameter int READY_DELAY = 12
) (
    input logic clk,

    input  logic [PAIRS-1:0]                  a_rst,
    input  logic [PAIRS-1:0]                  a_tx_valid,
    input  logic [PAIRS-1:0][`KMR_FLIT_W-1:0] a_tx_flit,
    output logic [PAIRS-1:0]                  a_rx_valid,
    output logic [PAIRS-1:0][`KMR_FLIT_W-1:0] a_rx_flit,
    output logic [PAIRS-1:0]                  a_ready,
    input  logic [PAIRS-1:0]                  a_retrain_req,
    output logic [PAIRS-1:0]                  a_retrain_done,
    output logic [PAIRS-1:0]                  a_retrain_ok,

    input  logic [PAIRS-1:0]                  b_rst,
    input  logic [PAIRS-1:0]                  b_tx_valid,
    input  logic [PAIRS-1:0][`KMR_FLIT_W-1:0] b_tx_flit,
    output logic [PAIRS-1:0]                  b_rx_valid,
    output logic [PAIRS-1:0][`KMR_FLIT_W-1:0] b_rx_flit,
    output logic [PAIRS-1:0]                  b_ready,
    input  logic [PAIRS-1:0]                  b_retrain_req,
    output logic [PAIRS-1:0]                  b_retrain_done,
    output logic [PAIRS-1:0]                  b_retrain_ok
);

  // retrain results
  localparam int RESULT_OK = 0;
  localparam int RESULT_FAIL = 1;
  localparam int RESULT_NONE = 2;

  // training states of one end
  localparam int TRAIN_IDLE = 0;
  localparam int TRAIN_BUSY = 1;
  localparam int TRAIN_DEAD = 2;

  // one-shot corruption of the next sequenced flit of either type
  localparam int ANY_SEQUENCED = 16;
  localparam int KINDS = 8;
  localparam int BURST_MAX = 32;

  // knobs, per pair and direction (0 is a to b, 1 is b to a)
  int corrupt_one_in[PAIRS][2];
  bit corrupt_all[PAIRS][2];
  bit corrupt_until_retrain[PAIRS][2];
  int corrupt_next_type[PAIRS][2];
  int corrupt_next_beat[PAIRS][2];
  int drop_type[PAIRS][2];
  int drop_count[PAIRS][2];
  bit ack_hold[PAIRS][2];
  int retrain_cycles[PAIRS];
  int retrain_result[PAIRS][2];
  bit never_ready[PAIRS][2];

  // statistics
  longint cycle;
  longint carried[PAIRS][2][KINDS];
  longint corrupted[PAIRS][2][KINDS];
  longint corrupted_beat[PAIRS][2][2];
  longint dropped[PAIRS][2];
  longint lost[PAIRS][2];
  longint last_drop_cycle[PAIRS][2];
  longint last_corrupt_cycle[PAIRS][2];
  int retrains[PAIRS][2];
  longint retrain_start_cycle[PAIRS][2];
  longint retrain_done_cycle[PAIRS][2];

  // state
  int train_state[PAIRS][2];
  int train_count[PAIRS][2];
  int ready_wait[PAIRS][2];
  logic request_seen[PAIRS][2];
  bit held_valid[PAIRS][2];
  bit [`KMR_SEQ_W-1:0] held_ack[PAIRS][2];
  logic pipe_valid[PAIRS][2][LATENCY];
  flit_t pipe_flit[PAIRS][2][LATENCY];

  initial begin
    cycle = 0;
    for (int p = 0; p < PAIRS; p++) begin
      retrain_cycles[p] = 64;
      for (int e = 0; e < 2; e++) begin
        corrupt_one_in[p][e] = 0;
        corrupt_all[p][e] = 0;
        corrupt_until_retrain[p][e] = 0;
        corrupt_next_type[p][e] = -1;
        corrupt_next_beat[p][e] = -1;
        drop_type[p][e] = -1;
        drop_count[p][e] = 0;
        ack_hold[p][e] = 0;
        retrain_result[p][e] = RESULT_OK;
        never_ready[p][e] = 0;
        dropped[p][e] = 0;
        lost[p][e] = 0;
        last_drop_cycle[p][e] = -1;
        last_corrupt_cycle[p][e] = -1;
        retrains[p][e] = 0;
        retrain_start_cycle[p][e] = -1;
        retrain_done_cycle[p][e] = -1;
        train_state[p][e] = TRAIN_IDLE;
        train_count[p][e] = 0;
        ready_wait[p][e] = READY_DELAY;
        request_seen[p][e] = 0;
        held_valid[p][e] = 0;
        held_ack[p][e] = 0;
        for (int k = 0; k < KINDS; k++) begin
          carried[p][e][k] = 0;
          corrupted[p][e][k] = 0;
        end
        corrupted_beat[p][e][0] = 0;
        corrupted_beat[p][e][1] = 0;
        for (int s = 0; s < LATENCY; s++) begin
          pipe_valid[p][e][s] = 0;
          pipe_flit[p][e][s] = '0;
        end
      end
    end
    a_rx_valid = '0;
    a_rx_flit = '0;
    a_ready = '0;
    a_retrain_done = '0;
    a_retrain_ok = '0;
    b_rx_valid = '0;
    b_rx_flit = '0;
    b_ready = '0;
    b_retrain_done = '0;
    b_retrain_ok = '0;
  end

  // knob setters
  function automatic void set_corrupt_rate(int pair, int direction, int one_in);
    corrupt_one_in[pair][direction] = one_in;
  endfunction

  function automatic void set_corrupt_all(int pair, int direction, bit enable, bit until_retrain);
    corrupt_all[pair][direction] = enable;
    corrupt_until_retrain[pair][direction] = until_retrain;
  endfunction

  function automatic void corrupt_next(int pair, int direction, int kind, int beat);
    corrupt_next_type[pair][direction] = kind;
    corrupt_next_beat[pair][direction] = beat;
  endfunction

  function automatic void drop_next(int pair, int direction, int kind, int count);
    drop_type[pair][direction] = kind;
    drop_count[pair][direction] = count;
  endfunction

  function automatic void set_ack_hold(int pair, int direction, bit enable);
    ack_hold[pair][direction] = enable;
  endfunction

  function automatic void set_retrain(int pair, int cycles, int result_a, int result_b);
    retrain_cycles[pair] = cycles;
    retrain_result[pair][0] = result_a;
    retrain_result[pair][1] = result_b;
  endfunction

  // an end whose PHY never finishes its first training, so its partner hears nothing
  function automatic void set_never_ready(int pair, int end_index, bit enable);
    never_ready[pair][end_index] = enable;
  endfunction

  function automatic longint corrupted_total(int pair, int direction);
    longint total = 0;
    for (int k = 0; k < KINDS; k++) total += corrupted[pair][direction][k];
    return total;
  endfunction

  function automatic longint carried_total(int pair, int direction);
    longint total = 0;
    for (int k = 0; k < KINDS; k++) total += carried[pair][direction][k];
    return total;
  endfunction

  // a burst of up to 32 bits or up to three scattered bits, both always caught by the crc
  function automatic flit_t corrupt(flit_t flit);
    flit_t bad = flit;
    int length;
    int position;
    if ($urandom % 4 == 0) begin
      length = 2 + $urandom % (BURST_MAX - 1);
      position = $urandom % (`KMR_FLIT_W - length + 1);
      bad[position] = ~bad[position];
      bad[position+length-1] = ~bad[position+length-1];
      for (int i = 1; i < length - 1; i++) if ($urandom % 2 == 1) bad[position+i] = ~bad[position+i];
    end else begin
      length = 1 + $urandom % 3;
      for (int i = 0; i < length; i++) begin
        position = $urandom % `KMR_FLIT_W;
        bad[position] = ~bad[position];
      end
    end
    while (bad == flit) begin
      position = $urandom % `KMR_FLIT_W;
      bad[position] = ~bad[position];
    end
    return bad;
  endfunction

  function automatic int kind_index(flit_t flit);
    int kind = int'(flit[`KMR_FLIT_TYPE]);
    return (kind < KINDS - 1) ? kind : KINDS - 1;
  endfunction

  function automatic bit data_beat(flit_t flit);
    ldat_hdr_t header = flit[`KMR_DFLIT_HDR];
    return header[`KMR_LDAT_BEAT];
  endfunction

  always @(posedge clk) begin
    logic rst_end[2];
    logic request[2];
    logic ready_now[2];
    logic ready_next[2];
    logic done_next[2];
    logic ok_next[2];
    logic tx_valid[2];
    flit_t tx_flit[2];
    logic lane_up;
    logic out_valid;
    flit_t flit;
    int kind;
    bit hit;

    cycle <= cycle + 1;
    for (int p = 0; p < PAIRS; p++) begin
      rst_end[0] = a_rst[p];
      rst_end[1] = b_rst[p];
      request[0] = a_retrain_req[p];
      request[1] = b_retrain_req[p];
      ready_now[0] = a_ready[p];
      ready_now[1] = b_ready[p];
      tx_valid[0] = a_tx_valid[p];
      tx_valid[1] = b_tx_valid[p];
      tx_flit[0] = a_tx_flit[p];
      tx_flit[1] = b_tx_flit[p];
      lane_up = ready_now[0] && ready_now[1];

      // training of each end, where only the end that asked drops its ready and the lane carries
      // nothing while either end is not ready
      for (int e = 0; e < 2; e++) begin
        ready_next[e] = ready_now[e];
        done_next[e] = 0;
        ok_next[e] = 0;
        if (rst_end[e]) begin
          ready_next[e] = 0;
          train_state[p][e] = TRAIN_IDLE;
          ready_wait[p][e] = READY_DELAY;
        end else begin
          case (train_state[p][e])
            TRAIN_IDLE: begin
              if (ready_wait[p][e] > 0) begin
                ready_wait[p][e]--;
                if (ready_wait[p][e] == 0) ready_next[e] = !never_ready[p][e];
              end else if (request[e] && !request_seen[p][e] && ready_now[e]) begin
                ready_next[e] = 0;
                train_state[p][e] = TRAIN_BUSY;
                train_count[p][e] = retrain_cycles[p];
                retrains[p][e]++;
                retrain_start_cycle[p][e] = cycle;
                for (int d = 0; d < 2; d++) begin
                  if (corrupt_until_retrain[p][d]) begin
                    corrupt_all[p][d] = 0;
                    corrupt_until_retrain[p][d] = 0;
                  end
                end
              end
            end
            TRAIN_BUSY: begin
              train_count[p][e]--;
              if (train_count[p][e] <= 0) begin
                retrain_done_cycle[p][e] = cycle;
                case (retrain_result[p][e])
                  RESULT_OK: begin
                    ready_next[e] = 1;
                    done_next[e] = 1;
                    ok_next[e] = 1;
                    train_state[p][e] = TRAIN_IDLE;
                  end
                  RESULT_FAIL: begin
                    done_next[e] = 1;
                    train_state[p][e] = TRAIN_DEAD;
                  end
                  default: train_state[p][e] = TRAIN_DEAD;
                endcase
              end
            end
            default: ;
          endcase
        end
        request_seen[p][e] = request[e];
      end

      // each direction, d is the sending end
      for (int d = 0; d < 2; d++) begin
        out_valid = 0;
        flit = tx_flit[d];
        if (tx_valid[d] && !lane_up) lost[p][d]++;
        if (tx_valid[d] && lane_up) begin
          kind = kind_index(flit);
          carried[p][d][kind]++;
          if (!flit_crc_good(flit)) begin
            $display("TEST FAILED: phy pair %0d end %s sent a flit whose crc field %h is not zlib crc32 %h: %s",
                     p, d == 0 ? "a" : "b", flit[`KMR_FLIT_CRC], flit_crc(flit), flit_text(flit));
            $fatal(1);
          end

          // acknowledgement held back by rewriting the field and resealing the crc, which no real lane
          // does, so that a sender fills its replay buffer while credits still return
          if (ack_hold[p][d] && flit_carries_state(flit)) begin
            if (!held_valid[p][d]) begin
              held_valid[p][d] = 1;
              held_ack[p][d] = flit[`KMR_FLIT_ACK];
            end
            flit[`KMR_FLIT_ACK] = held_ack[p][d];
            flit = flit_seal(flit);
          end
          if (!ack_hold[p][d]) held_valid[p][d] = 0;

          // drop
          out_valid = 1;
          if (drop_count[p][d] > 0 && kind == drop_type[p][d]) begin
            drop_count[p][d]--;
            dropped[p][d]++;
            last_drop_cycle[p][d] = cycle;
            out_valid = 0;
          end

          // corruption
          if (out_valid) begin
            hit = corrupt_all[p][d];
            if (corrupt_next_type[p][d] == kind ||
                (corrupt_next_type[p][d] == ANY_SEQUENCED && flit_sequenced(flit))) begin
              if (corrupt_next_beat[p][d] < 0 || kind != int'(`KMR_FLIT_DATA) ||
                  corrupt_next_beat[p][d] == int'(data_beat(flit))) begin
                hit = 1;
                corrupt_next_type[p][d] = -1;
              end
            end
            if (corrupt_one_in[p][d] > 0 && $urandom % corrupt_one_in[p][d] == 0) hit = 1;
            if (hit) begin
              corrupted[p][d][kind]++;
              if (kind == int'(`KMR_FLIT_DATA)) corrupted_beat[p][d][data_beat(flit)]++;
              last_corrupt_cycle[p][d] = cycle;
              flit = corrupt(flit);
            end
          end
        end

        // latency pipe, emptied while the lane is down
        for (int s = LATENCY - 1; s > 0; s--) begin
          pipe_valid[p][d][s] = pipe_valid[p][d][s-1] && lane_up;
          pipe_flit[p][d][s] = pipe_flit[p][d][s-1];
        end
        pipe_valid[p][d][0] = out_valid;
        pipe_flit[p][d][0] = flit;
      end

      a_rx_valid[p] <= pipe_valid[p][1][LATENCY-1];
      a_rx_flit[p] <= pipe_flit[p][1][LATENCY-1];
      b_rx_valid[p] <= pipe_valid[p][0][LATENCY-1];
      b_rx_flit[p] <= pipe_flit[p][0][LATENCY-1];
      a_ready[p] <= ready_next[0];
      b_ready[p] <= ready_next[1];
      a_retrain_done[p] <= done_next[0];
      b_retrain_done[p] <= done_next[1];
      a_retrain_ok[p] <= ok_next[0];
      b_retrain_ok[p] <= ok_next[1];
    end
  end

endmodule
