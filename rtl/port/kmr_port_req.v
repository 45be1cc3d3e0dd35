`include "kmr_defs.vh"

module kmr_port_req (
    input clk,
    input rst,
    input init_done,

    input s_cl_req_valid,
    input [`KMR_CREQ_W-1:0] s_cl_req_msg,
    output s_cl_req_credit,

    output [`KMR_SLICES-1:0] p2s_req_valid,
    input [`KMR_SLICES-1:0] p2s_req_ready,
    output [`KMR_SLICES*`KMR_CREQ_W-1:0] p2s_req_msg,

    input [`KMR_SLICES-1:0] s2p_done_valid,
    input [`KMR_SLICES*`KMR_REQID_W-1:0] s2p_done_reqid,

    // RSP down as it leaves for the cluster
    input s_rsp_sent,
    input [`KMR_REQID_W-1:0] s_rsp_sent_reqid,

    output [(1<<`KMR_REQID_W)*`KMR_SLICE_W-1:0] m_route_slice,
    output [`KMR_CORES-1:0] m_evicting,
    output m_err_no_credit,
    output m_err_duplicate
);

  localparam SLICES = `KMR_SLICES;
  localparam SLICE_W = `KMR_SLICE_W;
  localparam ID_W = `KMR_REQID_W;
  localparam IDS = 1 << ID_W;
  localparam MSG_W = `KMR_CREQ_W;
  localparam CREDITS = `KMR_CL_REQ_CREDITS;
  localparam CREDIT_W = $clog2(CREDITS + 1);
  localparam [CREDIT_W-1:0] CREDITS_COUNT = CREDITS[CREDIT_W-1:0];
  localparam OUT_DEPTH = 4;
  localparam OCCUPANCY_W = $clog2(OUT_DEPTH + 1);
  localparam [OCCUPANCY_W-1:0] OUT_FULL = OUT_DEPTH[OCCUPANCY_W-1:0];
  localparam CORES = `KMR_CORES;
  localparam CORE_W = `KMR_CORE_W;

  // arrival check stage and apply stage
  reg in_valid_reg;
  reg [MSG_W-1:0] in_msg_reg;
  reg apply_fresh_reg;
  reg apply_hold_reg;
  reg apply_duplicate_reg;
  reg [ID_W-1:0] apply_id_reg;
  reg [SLICE_W-1:0] apply_slice_reg;
  reg [MSG_W-1:0] apply_msg_reg;

  // credits, owed to the cluster and held by it
  reg [CREDIT_W-1:0] backlog_reg;
  reg [CREDIT_W-1:0] backlog_next;
  reg credit_out_reg;
  reg credit_seen_reg;
  reg [CREDIT_W-1:0] cluster_credits_reg;
  reg [CREDIT_W-1:0] cluster_credits_next;
  reg cluster_has_reg;

  // request table state per id
  reg [IDS-1:0] queued_reg;
  reg [IDS-1:0] queued_next;
  reg [IDS-1:0] held_reg;
  reg [IDS-1:0] held_next;
  reg [IDS-1:0] issued_reg;
  reg [IDS-1:0] issued_next;
  reg [IDS*SLICE_W-1:0] route_slice_reg;
  reg [IDS*SLICE_W-1:0] route_slice_next;
  reg [IDS*SLICE_W-1:0] pending_slice_reg;
  reg [IDS*SLICE_W-1:0] pending_slice_next;

  // Evicts accepted and not yet done, by id, with their core
  reg [IDS-1:0] evict_reg;
  reg [IDS-1:0] evict_next;
  reg [IDS*CORE_W-1:0] evict_core_reg;

  // done inputs
  reg [SLICES-1:0] done_valid_reg;
  reg [SLICES*ID_W-1:0] done_id_reg;
  reg [IDS-1:0] done_clear;
  reg [2:0] done_count;

  // An Evict or WriteBack ends at the port only once its Comp or WbGo has left for the cluster, so
  // its done is held until then.
  reg [IDS-1:0] answered_op_reg;
  reg [IDS-1:0] answer_wait_reg;
  reg [IDS-1:0] answer_wait_next;
  reg [IDS-1:0] done_held_reg;
  reg [IDS-1:0] done_held_next;
  reg sent_valid_reg;
  reg [ID_W-1:0] sent_id_reg;

  // table read and landing
  reg read_valid_reg;
  reg [ID_W-1:0] read_id_reg;
  reg [SLICE_W-1:0] read_slice_reg;
  reg land_valid_reg;
  reg [SLICE_W-1:0] land_slice_reg;

  // release of requests that waited for their id, one per slice ready for the table read
  reg release_valid_reg;
  reg [ID_W-1:0] release_id_reg;
  reg [SLICES-1:0] released_valid_reg;
  reg [SLICES-1:0] released_valid_next;
  reg [SLICES*ID_W-1:0] released_id_reg;
  reg [SLICE_W-1:0] release_slice;

  // output stage occupancy, in flight and buffered
  reg [SLICES*OCCUPANCY_W-1:0] occupancy_reg;
  reg [SLICES*OCCUPANCY_W-1:0] occupancy_next;

  wire [ID_W-1:0] in_id;
  wire [CORE_W-1:0] in_core;
  wire in_evict;
  wire in_answered;
  wire apply_answered;
  wire [`KMR_LINE_W-1:0] in_line;
  wire [SLICE_W-1:0] in_slice;
  wire in_credited;
  wire busy;
  wire duplicate;
  wire accept;
  wire apply_accept;
  wire credit_now;

  wire [SLICES-1:0] queue_valid;
  wire [SLICES-1:0] queue_empty;
  wire [SLICES*ID_W-1:0] queue_head;
  wire [SLICES-1:0] room;
  wire [SLICES-1:0] land_here;
  wire [SLICES*ID_W-1:0] next_id;
  wire [SLICES-1:0] bypass;
  wire [SLICES-1:0] enqueue;
  wire [SLICES-1:0] out_valid;
  wire [SLICES*MSG_W-1:0] out_head;
  wire [SLICES-1:0] delivered;
  wire bypass_any;
  wire enqueue_any;

  wire [SLICES-1:0] pick_request;
  wire pick_any;
  wire [SLICES-1:0] pick_grant;
  wire [SLICE_W-1:0] pick_index;

  reg [IDS-1:0] releasable;
  wire release_pick;
  wire [IDS-1:0] release_grant;
  wire [ID_W-1:0] release_index;

  wire [MSG_W-1:0] table_data;

  assign in_id = in_msg_reg[`KMR_CREQ_REQID];
  assign in_line = in_msg_reg[`KMR_CREQ_LINE];
  assign in_slice = `KMR_SLICE_OF(in_line);
  assign in_core = in_msg_reg[`KMR_CREQ_CORE];
  assign in_evict = in_msg_reg[`KMR_CREQ_OP] == `KMR_OP_EVICT;
  assign in_answered = in_evict | (in_msg_reg[`KMR_CREQ_OP] == `KMR_OP_WRITE_BACK);
  assign apply_answered = (apply_msg_reg[`KMR_CREQ_OP] == `KMR_OP_EVICT)
      | (apply_msg_reg[`KMR_CREQ_OP] == `KMR_OP_WRITE_BACK);

  // arrival checks, with the request in the apply stage counted as queued
  assign in_credited = in_valid_reg & cluster_has_reg;
  assign apply_accept = apply_fresh_reg | apply_hold_reg;
  assign busy = queued_reg[in_id] | held_reg[in_id] | (apply_accept & (apply_id_reg == in_id));
  assign duplicate = in_credited & busy;
  assign accept = in_credited & ~busy;

  assign m_err_no_credit = in_valid_reg & ~cluster_has_reg;
  assign m_err_duplicate = apply_duplicate_reg;

  // an id whose earlier request is still at a slice waits for that request's done
  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
      apply_fresh_reg <= 1'b0;
      apply_hold_reg <= 1'b0;
      apply_duplicate_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_cl_req_valid;
      apply_fresh_reg <= accept & ~issued_reg[in_id];
      apply_hold_reg <= accept & issued_reg[in_id];
      apply_duplicate_reg <= duplicate;
    end
    in_msg_reg <= s_cl_req_msg;
    apply_id_reg <= in_id;
    apply_slice_reg <= in_slice;
    apply_msg_reg <= in_msg_reg;
  end

  // done decode, with a done held while its request's RSP down has not left
  always @* begin : done_decode
    integer source;
    reg [ID_W-1:0] id;
    done_clear = {IDS{1'b0}};
    done_count = 3'd0;
    done_held_next = done_held_reg;
    answer_wait_next = answer_wait_reg;
    if (sent_valid_reg) begin
      answer_wait_next[sent_id_reg] = 1'b0;
      done_held_next[sent_id_reg]   = 1'b0;
      if (done_held_reg[sent_id_reg]) begin
        done_count = done_count + 3'd1;
      end
    end
    for (source = 0; source < SLICES; source = source + 1) begin
      id = done_id_reg[source*ID_W+:ID_W];
      if (done_valid_reg[source]) begin
        done_clear[id] = 1'b1;
        if (answer_wait_next[id]) begin
          done_held_next[id] = 1'b1;
        end else begin
          done_count = done_count + 3'd1;
        end
      end
    end

    // a request waits for its RSP down from the cycle it is issued
    if (read_valid_reg) begin
      answer_wait_next[read_id_reg] = answered_op_reg[read_id_reg];
    end
    if (bypass_any) begin
      answer_wait_next[apply_id_reg] = apply_answered;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg  <= {SLICES{1'b0}};
      sent_valid_reg  <= 1'b0;
      answered_op_reg <= {IDS{1'b0}};
      answer_wait_reg <= {IDS{1'b0}};
      done_held_reg   <= {IDS{1'b0}};
    end else begin
      done_valid_reg <= s2p_done_valid;
      sent_valid_reg <= s_rsp_sent;
      if (accept) begin
        answered_op_reg[in_id] <= in_answered;
      end
      answer_wait_reg <= answer_wait_next;
      done_held_reg   <= done_held_next;
    end
    done_id_reg <= s2p_done_reqid;
    sent_id_reg <= s_rsp_sent_reqid;
  end

  // credit return, one per cycle, and the count the cluster holds
  assign credit_now = init_done & (backlog_reg != {CREDIT_W{1'b0}});
  assign s_cl_req_credit = credit_out_reg & ~rst;

  always @* begin
    backlog_next = backlog_reg + {{(CREDIT_W - 3) {1'b0}}, done_count}
        + {{(CREDIT_W - 1) {1'b0}}, apply_duplicate_reg} - {{(CREDIT_W - 1) {1'b0}}, credit_now};
    cluster_credits_next = cluster_credits_reg + {{(CREDIT_W - 1) {1'b0}}, credit_seen_reg}
        - {{(CREDIT_W - 1) {1'b0}}, in_credited};
  end

  // a credit counts for the cluster from the cycle after its pulse, when the cluster can first use it
  always @(posedge clk) begin
    if (rst) begin
      backlog_reg <= CREDITS_COUNT;
      credit_out_reg <= 1'b0;
      credit_seen_reg <= 1'b0;
      cluster_credits_reg <= {CREDIT_W{1'b0}};
      cluster_has_reg <= 1'b0;
    end else begin
      backlog_reg <= backlog_next;
      credit_out_reg <= credit_now;
      credit_seen_reg <= credit_out_reg;
      cluster_credits_reg <= cluster_credits_next;
      cluster_has_reg <= cluster_credits_next != {CREDIT_W{1'b0}};
    end
  end

  // table payload
  kmr_ram_1r1w #(
      .DEPTH(IDS),
      .WIDTH(MSG_W)
  ) u_table (
      .clk(clk),
      .rst(rst),
      .s_read(read_valid_reg),
      .s_read_address(read_id_reg),
      .m_read_data(table_data),
      .s_write(apply_accept),
      .s_write_address(apply_id_reg),
      .s_write_data(apply_msg_reg)
  );

  // per-slice queues and output stages
  assign bypass_any  = |bypass;
  assign enqueue_any = |enqueue;

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam [SLICE_W-1:0] THIS_SLICE = slice;
      wire [OCCUPANCY_W-1:0] occupancy;
      wire idle;
      wire targeted;
      wire out_push;
      wire [MSG_W-1:0] out_data;
      wire unused_queue_ready;
      wire [ID_W:0] unused_queue_count;
      wire unused_queue_full;
      wire unused_out_ready;
      wire [OCCUPANCY_W-1:0] unused_out_count;
      wire unused_out_full;
      wire unused_out_empty;

      assign occupancy = occupancy_reg[slice*OCCUPANCY_W+:OCCUPANCY_W];
      assign room[slice] = occupancy != OUT_FULL;
      assign land_here[slice] = land_valid_reg & (land_slice_reg == THIS_SLICE);
      assign idle = queue_empty[slice] & ~released_valid_reg[slice] & (occupancy == {OCCUPANCY_W{1'b0}});

      // a request for an idle slice is offered straight from the apply stage
      assign targeted = apply_fresh_reg & (apply_slice_reg == THIS_SLICE);
      assign bypass[slice] = targeted & idle & ~rst;
      assign enqueue[slice] = targeted & ~idle;

      kmr_fifo #(
          .WIDTH(ID_W),
          .DEPTH(IDS),
          .OUTPUT_REG(1)
      ) u_queue (
          .clk(clk),
          .rst(rst),
          .s_valid(enqueue[slice]),
          .s_ready(unused_queue_ready),
          .s_data(apply_id_reg),
          .m_valid(queue_valid[slice]),
          .m_ready(pick_grant[slice] & ~released_valid_reg[slice]),
          .m_data(queue_head[slice*ID_W+:ID_W]),
          .count(unused_queue_count),
          .full(unused_queue_full),
          .empty(queue_empty[slice])
      );

      // a released request goes ahead of the queue
      assign next_id[slice*ID_W+:ID_W] = released_valid_reg[slice] ? released_id_reg[slice*ID_W+:ID_W]
          : queue_head[slice*ID_W+:ID_W];

      assign out_push = (bypass[slice] & ~p2s_req_ready[slice]) | land_here[slice];
      assign out_data = land_here[slice] ? table_data : apply_msg_reg;
      assign p2s_req_valid[slice] = (out_valid[slice] | bypass[slice]) & ~rst;
      assign p2s_req_msg[slice*MSG_W+:MSG_W] = out_valid[slice] ? out_head[slice*MSG_W+:MSG_W]
          : apply_msg_reg;
      assign delivered[slice] = p2s_req_valid[slice] & p2s_req_ready[slice];

      kmr_fifo #(
          .WIDTH(MSG_W),
          .DEPTH(OUT_DEPTH),
          .OUTPUT_REG(1)
      ) u_out (
          .clk(clk),
          .rst(rst),
          .s_valid(out_push),
          .s_ready(unused_out_ready),
          .s_data(out_data),
          .m_valid(out_valid[slice]),
          .m_ready(p2s_req_ready[slice]),
          .m_data(out_head[slice*MSG_W+:MSG_W]),
          .count(unused_out_count),
          .full(unused_out_full),
          .empty(unused_out_empty)
      );
    end
  endgenerate

  // occupancy counts a request from its pick or bypass until the slice takes it
  always @* begin : occupancy_update
    integer slice_index;
    reg [OCCUPANCY_W-1:0] added;
    for (slice_index = 0; slice_index < SLICES; slice_index = slice_index + 1) begin
      added = {{(OCCUPANCY_W - 1) {1'b0}}, bypass[slice_index] | pick_grant[slice_index]};
      occupancy_next[slice_index*OCCUPANCY_W+:OCCUPANCY_W] =
          occupancy_reg[slice_index*OCCUPANCY_W+:OCCUPANCY_W] + added
          - {{(OCCUPANCY_W - 1) {1'b0}}, delivered[slice_index]};
    end
  end

  // one table read per cycle
  assign pick_request = (queue_valid | released_valid_reg) & room;

  kmr_rr_arb #(
      .N(SLICES)
  ) u_pick (
      .clk(clk),
      .rst(rst),
      .s_request(pick_request),
      .s_accept(1'b1),
      .m_valid(pick_any),
      .m_grant(pick_grant),
      .m_index(pick_index)
  );

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
      land_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= pick_any;
      land_valid_reg <= read_valid_reg;
    end
    read_id_reg <= next_id[pick_index*ID_W+:ID_W];
    read_slice_reg <= pick_index;
    land_slice_reg <= read_slice_reg;
  end

  // release pick, one at a time, of an id whose slice has no release waiting
  always @* begin : release_eligible
    integer id;
    for (id = 0; id < IDS; id = id + 1) begin
      releasable[id] = held_reg[id] & ~issued_reg[id] & ~release_valid_reg
          & ~released_valid_reg[pending_slice_reg[id*SLICE_W+:SLICE_W]];
    end
  end

  kmr_rr_arb #(
      .N(IDS)
  ) u_release (
      .clk(clk),
      .rst(rst),
      .s_request(releasable),
      .s_accept(1'b1),
      .m_valid(release_pick),
      .m_grant(release_grant),
      .m_index(release_index)
  );

  always @* begin
    release_slice = pending_slice_reg[release_id_reg*SLICE_W+:SLICE_W];
    released_valid_next = released_valid_reg & ~(pick_grant & released_valid_reg);
    if (release_valid_reg) begin
      released_valid_next[release_slice] = 1'b1;
    end
  end

  always @(posedge clk) begin : release_stage
    integer slice_index;
    if (rst) begin
      release_valid_reg  <= 1'b0;
      released_valid_reg <= {SLICES{1'b0}};
    end else begin
      release_valid_reg  <= release_pick;
      released_valid_reg <= released_valid_next;
    end
    if (release_pick) begin
      release_id_reg <= release_index;
    end
    for (slice_index = 0; slice_index < SLICES; slice_index = slice_index + 1) begin
      if (release_valid_reg && release_slice == slice_index[SLICE_W-1:0]) begin
        released_id_reg[slice_index*ID_W+:ID_W] <= release_id_reg;
      end
    end
  end

  // table state
  always @* begin
    queued_next = queued_reg | release_grant;
    held_next = held_reg & ~release_grant;
    issued_next = issued_reg & ~done_clear;
    route_slice_next = route_slice_reg;
    pending_slice_next = pending_slice_reg;

    // a pick or release becomes issued when the table is read
    if (read_valid_reg) begin
      queued_next[read_id_reg] = 1'b0;
      issued_next[read_id_reg] = 1'b1;
      route_slice_next[read_id_reg*SLICE_W+:SLICE_W] = read_slice_reg;
    end

    if (enqueue_any) begin
      queued_next[apply_id_reg] = 1'b1;
    end
    if (bypass_any) begin
      issued_next[apply_id_reg] = 1'b1;
      route_slice_next[apply_id_reg*SLICE_W+:SLICE_W] = apply_slice_reg;
    end
    if (apply_hold_reg) begin
      held_next[apply_id_reg] = 1'b1;
      pending_slice_next[apply_id_reg*SLICE_W+:SLICE_W] = apply_slice_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      queued_reg <= {IDS{1'b0}};
      held_reg <= {IDS{1'b0}};
      issued_reg <= {IDS{1'b0}};
      route_slice_reg <= {(IDS * SLICE_W) {1'b0}};
      pending_slice_reg <= {(IDS * SLICE_W) {1'b0}};
      occupancy_reg <= {(SLICES * OCCUPANCY_W) {1'b0}};
    end else begin
      queued_reg <= queued_next;
      held_reg <= held_next;
      issued_reg <= issued_next;
      route_slice_reg <= route_slice_next;
      pending_slice_reg <= pending_slice_next;
      occupancy_reg <= occupancy_next;
    end
  end

  assign m_route_slice = route_slice_reg;

  // An id reused while its earlier request is still at a slice keeps the newer request's flag.
  // The core reuses an id only after the Comp of an Evict, when no snoop answer of its line is
  // left to classify.
  always @* begin
    evict_next = evict_reg & ~(done_clear & ~held_reg);
    if (apply_hold_reg) begin
      evict_next[apply_id_reg] = evict_reg[apply_id_reg];
    end
    if (accept) begin
      evict_next[in_id] = in_evict;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      evict_reg <= {IDS{1'b0}};
    end else begin
      evict_reg <= evict_next;
    end
    if (accept) begin
      evict_core_reg[in_id*CORE_W+:CORE_W] <= in_core;
    end
  end

  // cores with an Evict outstanding, including one accepted in this cycle
  genvar core;
  genvar table_id;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_evicting
      wire [IDS-1:0] owner;

      for (table_id = 0; table_id < IDS; table_id = table_id + 1) begin : g_owner
        assign owner[table_id] = evict_core_reg[table_id*CORE_W+:CORE_W] == core;
      end

      assign m_evicting[core] = |(evict_reg & owner) | accept & in_evict & (in_core == core);
    end
  endgenerate

endmodule
