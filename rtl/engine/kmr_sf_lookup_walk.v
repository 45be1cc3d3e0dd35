`include "kmr_defs.vh"

module kmr_sf_lookup_walk #(
    parameter SETS        = `KMR_SF_SLICE_SETS,
    parameter DEPTH       = 8,
    parameter LATER_DEPTH = 32,
    parameter DELAY       = 16
) (
    input clk,
    input rst,
    input s_enable,

    input [`KMR_SOCKET_W-1:0] socket_id,
    input [`KMR_LINKS-1:0] link_down,
    output [`KMR_SOCKETS-1:0] m_lost_homes,

    output m_valid,
    input m_ready,
    output [$clog2(SETS)-1:0] m_set,

    input s_record_valid,
    input [$clog2(SETS)-1:0] s_record_set,
    input s_record_again,
    input s_record_later,

    output m_active
);

  localparam SET_W = $clog2(SETS);
  localparam SOCKETS = `KMR_SOCKETS;
  localparam LINKS = `KMR_LINKS;
  localparam SLOT_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam LATER_SLOT_W = $clog2(LATER_DEPTH);
  localparam LATER_COUNT_W = $clog2(LATER_DEPTH + 1);
  localparam TIME_W = 8;
  localparam [SET_W:0] ALL_SETS = SETS;
  localparam [TIME_W-1:0] WAIT = DELAY;

  // lost homes, link k reaching socket (socket_id + k + 1) mod 4
  reg [SOCKETS-1:0] lost_reg;
  reg [SOCKETS-1:0] lost_next;

  always @* begin : b_lost
    integer link;
    reg [`KMR_SOCKET_W-1:0] home;

    lost_next = {SOCKETS{1'b0}};
    for (link = 0; link < LINKS; link = link + 1) begin
      home = socket_id + link[`KMR_SOCKET_W-1:0] + 1'b1;
      lost_next = lost_next | ({{(SOCKETS - 1) {1'b0}}, link_down[link]} << home);
    end
  end

  wire rise;

  assign rise = s_enable & |(lost_next & ~lost_reg);

  always @(posedge clk) begin
    if (rst) begin
      lost_reg <= {SOCKETS{1'b0}};
    end else if (s_enable) begin
      lost_reg <= lost_next;
    end
  end

  assign m_lost_homes = lost_reg;

  // Sets whose lookup took nothing but left a way that can be taken are read again at once. Sets
  // whose lookup took a way, and sets whose lost ways are all held by operations, wait DELAY
  // cycles in a second queue, so that they do not take the lookup slots of the sweep while the
  // writes and operations on their ways run.
  reg [SET_W-1:0] again_reg[0:DEPTH-1];
  reg [SLOT_W-1:0] again_head_reg;
  reg [SLOT_W-1:0] again_tail_reg;
  reg [COUNT_W-1:0] again_count_reg;
  reg [COUNT_W-1:0] again_count_next;
  reg [COUNT_W-1:0] inflight_reg;
  reg [COUNT_W-1:0] inflight_next;

  reg [SET_W-1:0] later_reg[0:LATER_DEPTH-1];
  reg [TIME_W-1:0] later_time_reg[0:LATER_DEPTH-1];
  reg [LATER_SLOT_W-1:0] later_head_reg;
  reg [LATER_SLOT_W-1:0] later_tail_reg;
  reg [LATER_COUNT_W-1:0] later_count_reg;
  reg [LATER_COUNT_W-1:0] later_count_next;
  reg [TIME_W-1:0] time_reg;

  // sweep over every set, started again from the current set by each new lost home
  reg [SET_W-1:0] sweep_set_reg;
  reg [SET_W:0] sweep_left_reg;

  wire again_valid;
  wire later_has;
  wire later_due;
  wire later_full;
  wire room;
  wire sweep_valid;
  wire accept;
  wire take_again;
  wire take_later;
  wire take_sweep;
  wire push_later;
  wire push_again;
  wire [COUNT_W:0] reserved;
  reg later_due_reg;
  wire [LATER_SLOT_W-1:0] later_second;
  wire [TIME_W-1:0] later_time_kept;
  wire [TIME_W-1:0] later_time_taken;
  wire [TIME_W-1:0] time_next;
  wire [TIME_W-1:0] age_kept;
  wire [TIME_W-1:0] age_taken;
  wire later_left;

  assign again_valid = again_count_reg != {COUNT_W{1'b0}};
  assign later_has = later_count_reg != {LATER_COUNT_W{1'b0}};
  assign later_full = later_count_reg == LATER_DEPTH;
  assign later_due = later_due_reg;
  assign reserved = {1'b0, again_count_reg} + {1'b0, inflight_reg};

  // A lookup that adds to the walks in flight starts only while the first queue has a slot for
  // each of them, so that a record that asks to be read again always finds room.
  assign room = reserved < DEPTH;
  assign sweep_valid = sweep_left_reg != {(SET_W + 1) {1'b0}};

  assign m_valid = s_enable & (again_valid | room & (later_due | sweep_valid));
  assign m_set = again_valid ? again_reg[again_head_reg]
      : later_due ? later_reg[later_head_reg] : sweep_set_reg;
  assign accept = m_valid & m_ready;
  assign take_again = accept & again_valid;
  assign take_later = accept & ~again_valid & later_due;
  assign take_sweep = accept & ~again_valid & ~later_due;

  // a set waits in the second queue while it has room, otherwise in the slot kept for it
  assign push_later = s_record_valid & ~s_record_again & s_record_later & ~later_full;
  assign push_again = s_record_valid & (s_record_again | s_record_later & later_full);

  always @* begin
    again_count_next = again_count_reg;
    if (push_again & ~take_again) begin
      again_count_next = again_count_reg + 1'b1;
    end else if (take_again & ~push_again) begin
      again_count_next = again_count_reg - 1'b1;
    end

    later_count_next = later_count_reg;
    if (push_later & ~take_later) begin
      later_count_next = later_count_reg + 1'b1;
    end else if (take_later & ~push_later) begin
      later_count_next = later_count_reg - 1'b1;
    end

    inflight_next = inflight_reg;
    if (accept & ~s_record_valid) begin
      inflight_next = inflight_reg + 1'b1;
    end else if (s_record_valid & ~accept) begin
      inflight_next = inflight_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      again_head_reg <= {SLOT_W{1'b0}};
      again_tail_reg <= {SLOT_W{1'b0}};
      again_count_reg <= {COUNT_W{1'b0}};
      later_head_reg <= {LATER_SLOT_W{1'b0}};
      later_tail_reg <= {LATER_SLOT_W{1'b0}};
      later_count_reg <= {LATER_COUNT_W{1'b0}};
      inflight_reg <= {COUNT_W{1'b0}};
      time_reg <= {TIME_W{1'b0}};
      sweep_set_reg <= {SET_W{1'b0}};
      sweep_left_reg <= {(SET_W + 1) {1'b0}};
    end else begin
      again_count_reg <= again_count_next;
      later_count_reg <= later_count_next;
      inflight_reg <= inflight_next;
      time_reg <= time_reg + 1'b1;
      if (take_again) begin
        again_head_reg <= again_head_reg + 1'b1;
      end
      if (push_again) begin
        again_tail_reg <= again_tail_reg + 1'b1;
      end
      if (take_later) begin
        later_head_reg <= later_head_reg + 1'b1;
      end
      if (push_later) begin
        later_tail_reg <= later_tail_reg + 1'b1;
      end
      if (take_sweep) begin
        sweep_set_reg <= sweep_set_reg + 1'b1;
      end
      if (rise) begin
        sweep_left_reg <= ALL_SETS;
      end else if (take_sweep) begin
        sweep_left_reg <= sweep_left_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_again) begin
      again_reg[again_tail_reg] <= s_record_set;
    end
    if (push_later) begin
      later_reg[later_tail_reg] <= s_record_set;
      later_time_reg[later_tail_reg] <= time_reg;
    end
  end

  // The due flag of the head is registered a cycle ahead, for the head that stays and for the one
  // behind it, so that the time compare stays off the walk's valid. A head written in this cycle
  // carries the present time, and a head that has waited past the wrap of the time stamp is taken
  // DELAY cycles later.
  assign later_second = later_head_reg + 1'b1;
  assign time_next = time_reg + 1'b1;
  assign later_time_kept = later_has ? later_time_reg[later_head_reg] : time_reg;
  assign later_time_taken = (later_count_reg == 1) ? time_reg : later_time_reg[later_second];
  assign later_left = later_count_next != {LATER_COUNT_W{1'b0}};
  assign age_kept = time_next - later_time_kept;
  assign age_taken = time_next - later_time_taken;

  always @(posedge clk) begin
    if (rst) begin
      later_due_reg <= 1'b0;
    end else if (take_later) begin
      later_due_reg <= later_left & (age_taken >= WAIT);
    end else begin
      later_due_reg <= later_left & (age_kept >= WAIT);
    end
  end

  assign m_active = sweep_valid | again_valid | later_has | (inflight_reg != {COUNT_W{1'b0}});

endmodule
