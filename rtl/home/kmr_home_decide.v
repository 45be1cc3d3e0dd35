`include "kmr_defs.vh"

module kmr_home_decide (
    input [`KMR_LOP_W-1:0] s_op,
    input [`KMR_LINK_W-1:0] s_link,
    input s_contended,
    input [`KMR_LINKS-1:0] s_lost,
    input [`KMR_LINKS-1:0] s_cleaned,

    input s_hit,
    input [`KMR_DIR_WAY_W-1:0] s_hit_way,
    input [`KMR_LINKS-1:0] s_sharers,
    input s_owned,
    input s_bcast,
    input s_victim_valid,
    input s_victim_free,
    input [`KMR_DIR_WAY_W-1:0] s_victim_way,
    input [`KMR_LINKS-1:0] s_victim_sharers,
    input s_victim_present,
    input s_reserved_free,
    input s_set_full,

    // way queue of the set
    input s_queued,
    input s_queue_head,
    input s_queue_waiting,

    output m_retry,
    output m_park,
    output m_held,
    output [`KMR_DIR_WAY_W-1:0] m_way,
    output [`KMR_LINKS-1:0] m_sharers,
    output m_owned,
    output [`KMR_LINKS:0] m_snoop,
    output [2*(`KMR_LINKS+1)-1:0] m_snoop_op,
    output m_bcast,
    output m_wb_owner,
    output m_victim_alloc
);

  localparam LINKS = `KMR_LINKS;
  localparam TARGETS = `KMR_LINKS + 1;

  // snoop codes, added to KMR_LOP_SNP_SHARED when sent
  localparam [1:0] SNOOP_SHARED = 2'd0;
  localparam [1:0] SNOOP_UNIQUE = 2'd1;
  localparam [1:0] SNOOP_INV = 2'd2;

  wire remote = s_link != `KMR_LINK_LOCAL;
  wire [LINKS-1:0] requester = remote ? ({{(LINKS - 1) {1'b0}}, 1'b1} << s_link) : {LINKS{1'b0}};
  wire read = (s_op == `KMR_LOP_RD_SHARED) | (s_op == `KMR_LOP_RD_UNIQUE);
  wire [LINKS-1:0] sharers = s_sharers & {LINKS{s_hit}};

  // a RdShared is granted S beside a lost sharer rather than wait to invalidate it
  wire exclusive = (s_op == `KMR_LOP_RD_UNIQUE) | (s_contended & ~|(sharers & s_lost));
  wire evict = s_op == `KMR_LOP_EVICT;
  wire writeback = s_op == `KMR_LOP_WRITE_BACK;
  wire owned = s_owned & s_hit;
  wire [LINKS-1:0] owner = sharers & {LINKS{owned}};
  wire bcast_miss = ~s_hit & s_bcast;

  // A remote read that misses needs a way, and a live victim needs a reserved entry. Only the head
  // of the set's way queue may take a way while the queue holds anyone, so ways go oldest first.
  wire need_way = read & remote & ~s_hit;
  wire may_take = s_queued ? s_queue_head : ~s_queue_waiting;
  wire victim_free = may_take & s_victim_valid & s_victim_free;
  wire victim_live = may_take & s_victim_valid & ~s_victim_free & s_reserved_free
      & ~s_victim_present & ~|(s_victim_sharers & s_lost);

  // A full set parks the transaction until a way of the set is written. Any other refusal, such as
  // a victim whose line is still in the table or no free reserved entry, looks up again at once,
  // because no write of the set need follow it.
  assign m_retry = need_way & ~victim_free & ~victim_live;
  assign m_park = m_retry & (~may_take | s_set_full);
  assign m_victim_alloc = need_way & ~victim_free & victim_live;
  assign m_held = s_hit | (need_way & ~m_retry);
  assign m_way = s_hit ? s_hit_way : s_victim_way;

  // snoop targets, the untracked lines of a broadcast set go to every remote socket
  reg [  TARGETS-1:0] snoop;
  reg [2*TARGETS-1:0] snoop_op;

  always @* begin : b_snoop
    integer link;
    for (link = 0; link < LINKS; link = link + 1) begin
      if (bcast_miss) begin
        snoop[link] = read & ~s_cleaned[link];
        snoop_op[2*link+:2] = SNOOP_INV;
      end else if (exclusive) begin
        snoop[link] = read & sharers[link] & ~requester[link];
        snoop_op[2*link+:2] = owner[link] ? SNOOP_UNIQUE : SNOOP_INV;
      end else begin
        snoop[link] = read & owner[link] & ~requester[link];
        snoop_op[2*link+:2] = SNOOP_SHARED;
      end
    end
    snoop[LINKS] = read & remote;
    snoop_op[2*LINKS+:2] = exclusive ? SNOOP_UNIQUE : SNOOP_SHARED;
  end

  assign m_snoop = snoop;
  assign m_snoop_op = snoop_op;

  // an evict leaves at once, a writeback only with its data
  assign m_sharers = evict ? sharers & ~requester : sharers;
  assign m_owned = evict ? owned & ~|(owner & requester) : owned;
  assign m_wb_owner = remote ? |(owner & requester) : 1'b1;
  assign m_bcast = bcast_miss & (read | (writeback & remote));

endmodule
