`include "kmr_defs.vh"

module tb_home;

  localparam int SLICE = 1;
  localparam logic [1:0] SOCKET = 2'd0;
  localparam int AGENTS = 4;
  localparam int REMOTES = 3;
  localparam int TAGS = 32;
  localparam int MAX_LINES = 96;
  localparam int WAYS = `KMR_DIR_WAYS;
  localparam int DATA_W = `KMR_DIR_DATA_W;
  localparam int BOUND = 20000;

  localparam int ST_I = 0;
  localparam int ST_S = 1;
  localparam int ST_O = 2;

  localparam int PEND_NONE = 0;
  localparam int PEND_READ = 1;
  localparam int PEND_WB = 2;

  typedef logic [`KMR_LMSG_W-1:0] msg_t;
  typedef logic [511:0] line_data_t;

  typedef struct {
    logic [`KMR_LDAT_HDR_W-1:0] hdr;
    logic [`KMR_BEAT_W-1:0] beat;
  } beat_t;

  typedef struct {
    longint due;
    msg_t   msg;
  } timed_msg_t;

  typedef struct {
    longint due;
    logic [`KMR_TAG_W-1:0] tag;
    int line;
    bit beat;
  } mem_beat_t;

  typedef struct {
    longint due;
    logic [`KMR_TAG_W-1:0] tag;
    int line;
  } mem_resp_t;

  // clock, reset and run control
  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int errors = 0;
  string mode;
  int seed;
  int cycles_limit;
  int phases;
  int request_rate;
  int ready_rate;
  int line_count;
  bit generate_on;
  bit writes_on;
  bit local_on;
  bit scrub_on;
  bit silent_on;

  always #1 clk = ~clk;

  // DUT ports
  logic [15:0] cfg_hold;
  logic [2:0] link_up;
  logic [2:0] link_down;
  wire init_done;
  wire home_open;
  logic req_valid;
  wire req_ready;
  logic [1:0] req_link;
  msg_t req_msg;
  logic rsp_in_valid;
  wire rsp_in_ready;
  logic [1:0] rsp_in_link;
  msg_t rsp_in_msg;
  logic dat_in_valid;
  wire dat_in_ready;
  logic [1:0] dat_in_link;
  logic [`KMR_LDAT_HDR_W-1:0] dat_in_hdr;
  logic [`KMR_BEAT_W-1:0] dat_in_beat;
  wire snp_valid;
  logic snp_ready;
  wire [1:0] snp_link;
  msg_t snp_msg;
  wire rsp_out_valid;
  logic rsp_out_ready;
  wire [1:0] rsp_out_link;
  msg_t rsp_out_msg;
  wire dat_out_valid;
  logic dat_out_ready;
  wire [1:0] dat_out_link;
  wire [`KMR_LDAT_HDR_W-1:0] dat_out_hdr;
  wire [`KMR_BEAT_W-1:0] dat_out_beat;
  wire mem_rd_valid;
  logic mem_rd_ready;
  wire [7:0] mem_rd_tag;
  wire [39:0] mem_rd_line;
  wire mem_wr_valid;
  logic mem_wr_ready;
  wire [7:0] mem_wr_tag;
  wire [39:0] mem_wr_line;
  wire [511:0] mem_wr_data;
  wire [1:0] mem_wr_poison;
  logic rdata_valid;
  logic [7:0] rdata_tag;
  logic rdata_beat;
  logic [255:0] rdata_data;
  logic rdata_poison;
  logic wresp_valid;
  logic [7:0] wresp_tag;
  logic scrub_valid;
  logic [11:0] scrub_set;
  wire [`KMR_DIR_ERR_W-1:0] err_ce;
  wire [`KMR_DIR_ERR_W-1:0] err_ue;
  wire [39:0] err_line;
  wire [39:0] err_ue_line;
  wire [`KMR_HOME_ERR_SOURCES-1:0] err_protocol;
  wire err_poison;
  wire [1:0] err_poison_link;
  wire [39:0] err_poison_line;
  logic [19:0] cfg_timeout_snoop;
  wire [2:0] contain_link;
  wire timeout_valid;
  logic timeout_ready;
  wire [1:0] timeout_link;
  wire [39:0] timeout_line;
  wire lost_valid;
  wire [39:0] lost_line;
  wire [2:0] cleanup_done;
  logic inject_arm;
  logic [5:0] inject_bit;
  logic inject_double;
  wire inject_done;
  longint count_ce = 0;
  longint count_ue = 0;
  int ce_most = 0;
  int ue_most = 0;
  int protocol_expected = 0;
  int protocol_seen = 0;
  longint count_inject = 0;
  logic [39:0] ue_lines[$];
  logic [39:0] ce_lines[$];
  bit scrub_sweep;
  logic [11:0] scrub_next;

  kmr_home u_dut (
      .clk(clk),
      .rst(rst),
      .slice_id(2'(SLICE)),
      .socket_id(SOCKET),
      .cfg_hold(cfg_hold),
      .link_up(link_up),
      .link_down(link_down),
      .cfg_timeout_snoop(cfg_timeout_snoop),
      .m_init_done(init_done),
      .m_home_open(home_open),
      .s_ln_req_valid(req_valid),
      .s_ln_req_ready(req_ready),
      .s_ln_req_link(req_link),
      .s_ln_req_msg(req_msg),
      .s_ln_rsp_valid(rsp_in_valid),
      .s_ln_rsp_ready(rsp_in_ready),
      .s_ln_rsp_link(rsp_in_link),
      .s_ln_rsp_msg(rsp_in_msg),
      .s_ln_dat_valid(dat_in_valid),
      .s_ln_dat_ready(dat_in_ready),
      .s_ln_dat_link(dat_in_link),
      .s_ln_dat_hdr(dat_in_hdr),
      .s_ln_dat_beat(dat_in_beat),
      .m_ln_snp_valid(snp_valid),
      .m_ln_snp_ready(snp_ready),
      .m_ln_snp_link(snp_link),
      .m_ln_snp_msg(snp_msg),
      .m_ln_rsp_valid(rsp_out_valid),
      .m_ln_rsp_ready(rsp_out_ready),
      .m_ln_rsp_link(rsp_out_link),
      .m_ln_rsp_msg(rsp_out_msg),
      .m_ln_dat_valid(dat_out_valid),
      .m_ln_dat_ready(dat_out_ready),
      .m_ln_dat_link(dat_out_link),
      .m_ln_dat_hdr(dat_out_hdr),
      .m_ln_dat_beat(dat_out_beat),
      .m_mem_rd_valid(mem_rd_valid),
      .m_mem_rd_ready(mem_rd_ready),
      .m_mem_rd_tag(mem_rd_tag),
      .m_mem_rd_line(mem_rd_line),
      .m_mem_wr_valid(mem_wr_valid),
      .m_mem_wr_ready(mem_wr_ready),
      .m_mem_wr_tag(mem_wr_tag),
      .m_mem_wr_line(mem_wr_line),
      .m_mem_wr_data(mem_wr_data),
      .m_mem_wr_poison(mem_wr_poison),
      .s_mem_rdata_valid(rdata_valid),
      .s_mem_rdata_tag(rdata_tag),
      .s_mem_rdata_beat(rdata_beat),
      .s_mem_rdata_data(rdata_data),
      .s_mem_rdata_poison(rdata_poison),
      .s_mem_wresp_valid(wresp_valid),
      .s_mem_wresp_tag(wresp_tag),
      .s_mem_wresp_err(1'b0),
      .s_dir_scrub_valid(scrub_valid),
      .s_dir_scrub_set(scrub_set),
      .cfg_inject_arm(inject_arm),
      .cfg_inject_bit(inject_bit),
      .cfg_inject_double(inject_double),
      .m_inject_done(inject_done),
      .m_err_dir_ce(err_ce),
      .m_err_dir_ue(err_ue),
      .m_err_dir_ce_line(err_line),
      .m_err_dir_ue_line(err_ue_line),
      .m_err_protocol(err_protocol),
      .m_err_poison(err_poison),
      .m_err_poison_link(err_poison_link),
      .m_err_poison_line(err_poison_line),
      .m_contain_link(contain_link),
      .m_timeout_valid(timeout_valid),
      .m_timeout_ready(timeout_ready),
      .m_timeout_link(timeout_link),
      .m_timeout_line(timeout_line),
      .m_lost_valid(lost_valid),
      .m_lost_line(lost_line),
      .m_cleanup_done(cleanup_done)
  );

  // line pool
  logic [39:0] lines[MAX_LINES];
  int index_of[logic [39:0]];

  function automatic logic [39:0] make_line(int dir_set);
    logic [39:0] l;
    logic [ 1:0] fold;
    l = 40'({$urandom, $urandom});
    l[39:38] = SOCKET;
    l[13:2] = dir_set[11:0] ^ l[25:14] ^ l[37:26];
    fold = SLICE[1:0];
    for (int i = 1; i < 20; i++) fold ^= l[2*i+:2];
    l[1:0] = fold;
    return l;
  endfunction

  // models: the latest value of each line, memory and the four sockets
  line_data_t latest[MAX_LINES];
  line_data_t memory[MAX_LINES];
  int writes_out[MAX_LINES];
  logic [7:0] write_tag[MAX_LINES];
  int window[MAX_LINES];
  int state[AGENTS][MAX_LINES];
  bit dirty[AGENTS][MAX_LINES];
  line_data_t copy[AGENTS][MAX_LINES];
  int pending[AGENTS][MAX_LINES];
  bit cancel[AGENTS][MAX_LINES];
  int tag_line[AGENTS][TAGS];
  longint tag_since[AGENTS][TAGS];
  int outstanding[AGENTS];
  line_data_t fill[AGENTS][TAGS];
  bit [1:0] fill_beats[AGENTS][TAGS];
  logic [1:0] fill_state[AGENTS][TAGS];
  logic [7:0] fill_hdr_src[AGENTS][TAGS];
  bit fill_err[AGENTS][TAGS];
  bit [1:0] fill_poison[AGENTS][TAGS];

  // sockets that send their copy of a line poisoned, lines whose latest value is poisoned, and the
  // POISON events of the home
  typedef struct {
    logic [1:0]  link;
    logic [39:0] line;
  } poison_event_t;
  bit send_poisoned[AGENTS][MAX_LINES];
  bit poisoned[MAX_LINES];
  poison_event_t poison_events[$];

  // a socket lost with its link: the lines it held, and what the home owes for them
  bit mem_poison[MAX_LINES];
  bit lost[MAX_LINES];
  bit involved[MAX_LINES];
  bit lost_owned[MAX_LINES];
  bit lost_maybe[MAX_LINES];
  bit lost_seen[MAX_LINES];
  int lost_socket = -1;
  longint lost_at = 0;
  int stall_socket = -1;
  longint stall_at = 0;
  longint stall_first = 0;
  longint last_to_stalled = -1000;
  longint contained_at = 0;
  longint count_error_fills = 0;
  longint count_lost = 0;
  longint count_timeouts = 0;
  longint count_poisoned_fills = 0;
  longint loss_due = 0;
  int loss_victim = 0;
  int hang_line;

  // races with the loss: a transaction that it fails writes back the directory entry it read, and
  // a back-invalidation in flight ends without waiting for the clean-up walk
  localparam int RESERVED_FIRST = 60;
  localparam longint VICTIM_LIMIT = 400;
  bit lose_on;
  bit race_victim;
  bit race_read;
  bit fail_entry[64];
  bit victim_open[64];
  longint count_failed_checked = 0;
  longint count_victims_at_loss = 0;
  longint count_way_retries = 0;

  // directed cases of a lost socket: answers held back and the completion of each read
  bit directed;
  bit hold_snoop[AGENTS];
  bit hold_ack[AGENTS];
  bit hold_rdata;
  bit hold_wresp;
  bit read_seen[MAX_LINES];
  int snoops_of[MAX_LINES];
  int snoops_to[AGENTS][MAX_LINES];

  // directed cases of the directory broadcast way
  bit broadcast_on;

  // a socket whose last copy left without a socket Evict, which the directory still lists
  bit silent[AGENTS][MAX_LINES];
  bit silent_owner[AGENTS][MAX_LINES];
  longint count_silent = 0;
  longint count_silent_reads = 0;
  longint done_at[AGENTS][MAX_LINES];
  bit done_err[AGENTS][MAX_LINES];

  // the clean-up walk with traffic running on, its time and the cycles it waited for clean-ups
  localparam longint WALK_LIMIT = 150000;
  bit hot_walk;
  longint walk_start = 0;
  longint walk_end = 0;
  longint walk_waits = 0;
  longint count_cleaned = 0;

  msg_t req_q[AGENTS][$];
  msg_t rsp_q[AGENTS][$];
  beat_t dat_q[AGENTS][$];
  timed_msg_t snoop_q[AGENTS][$];
  timed_msg_t ack_q[AGENTS][$];
  mem_beat_t rdata_q[$];
  mem_resp_t wresp_q[$];
  bit read_out[256];
  bit write_out[256];
  logic [DATA_W-1:0] shadow[int];

  longint count_reads = 0;
  longint count_writebacks = 0;
  longint count_evicts = 0;
  longint count_snoops = 0;
  longint count_mem_reads = 0;
  longint count_mem_writes = 0;
  longint count_owned_grants = 0;
  longint count_victims = 0;

  function automatic void fail(string reason);
    errors++;
    if (errors < 20) $display("TEST FAILED: cycle %0d: %s", cycle, reason);
  endfunction

  function automatic msg_t make_msg(logic [39:0] line, logic [7:0] tag, logic [7:0] src_tag,
                                    logic [3:0] op, logic [1:0] st, bit hit);
    msg_t m;
    m = '0;
    m[`KMR_LMSG_LINE] = line;
    m[`KMR_LMSG_TAG] = tag;
    m[`KMR_LMSG_SRC_TAG] = src_tag;
    m[`KMR_LMSG_OP] = op;
    m[`KMR_LMSG_STATE] = st;
    m[`KMR_LMSG_HIT] = hit;
    return m;
  endfunction

  function automatic beat_t make_beat(logic [7:0] tag, logic [7:0] src_tag, logic [3:0] op,
                                      bit cancel_bit, bit beat, logic [255:0] data);
    beat_t b;
    b.hdr = '0;
    b.hdr[`KMR_LDAT_TAG] = tag;
    b.hdr[`KMR_LDAT_SRC_TAG] = src_tag;
    b.hdr[`KMR_LDAT_OP] = op;
    b.hdr[`KMR_LDAT_CANCEL] = cancel_bit;
    b.hdr[`KMR_LDAT_BEAT] = beat;
    b.beat = data;
    return b;
  endfunction

  function automatic int line_index(logic [39:0] line);
    if (!index_of.exists(line)) begin
      fail($sformatf("message for line %h outside the pool", line));
      return 0;
    end
    return index_of[line];
  endfunction

  // single writer across the four sockets
  function automatic void check_owner(int l);
    int owners = 0;
    int sharers = 0;
    for (int a = 0; a < AGENTS; a++) begin
      if (state[a][l] == ST_O) owners++;
      if (state[a][l] == ST_S) sharers++;
    end
    if (owners > 1 || (owners == 1 && sharers > 0))
      fail($sformatf("line %0d has %0d owners and %0d sharers", l, owners, sharers));
  endfunction

  function automatic int free_tag(int a);
    for (int t = 0; t < TAGS; t++) if (tag_line[a][t] < 0) return t;
    return -1;
  endfunction

  // a clean line leaves the socket without a socket Evict
  function automatic void drop_silently(int a, int l);
    silent[a][l] = 1'b1;
    silent_owner[a][l] = state[a][l] == ST_O;
    state[a][l] = ST_I;
    count_silent++;
  endfunction

  // a socket issues one request on a random line
  task automatic make_request(int a);
    int l;
    int t;
    int pick;
    l = $urandom_range(line_count - 1);
    if (pending[a][l] != PEND_NONE) return;
    pick = $urandom_range(99);
    case (state[a][l])
      ST_I: begin
        t = free_tag(a);
        if (t < 0) return;
        if (silent[a][l]) count_silent_reads++;
        tag_line[a][t] = l;
        tag_since[a][t] = cycle;
        fill_beats[a][t] = 2'b00;
        pending[a][l] = PEND_READ;
        outstanding[a]++;
        count_reads++;
        req_q[a].push_back(
            make_msg(
            lines[l], 8'd0, 8'(t), pick < 50 ? `KMR_LOP_RD_SHARED : `KMR_LOP_RD_UNIQUE, 2'd0, 1'b0
            ));
      end
      ST_S: begin
        if (pick < 40) begin
          t = free_tag(a);
          if (t < 0) return;
          tag_line[a][t] = l;
          tag_since[a][t] = cycle;
          fill_beats[a][t] = 2'b00;
          pending[a][l] = PEND_READ;
          outstanding[a]++;
          count_reads++;
          req_q[a].push_back(make_msg(lines[l], 8'd0, 8'(t), `KMR_LOP_RD_UNIQUE, 2'd0, 1'b0));
        end else if (pick < 70 && writes_on && silent_on && chance(50)) begin
          drop_silently(a, l);
        end else if (pick < 70 && writes_on) begin
          state[a][l] = ST_I;
          count_evicts++;
          req_q[a].push_back(make_msg(lines[l], 8'd0, 8'd0, `KMR_LOP_EVICT, 2'd0, 1'b0));
        end
      end
      default: begin
        if (!writes_on) return;
        if (dirty[a][l] && pick < 50) begin
          t = free_tag(a);
          if (t < 0) return;
          tag_line[a][t] = l;
          tag_since[a][t] = cycle;
          pending[a][l] = PEND_WB;
          cancel[a][l] = 1'b0;
          outstanding[a]++;
          count_writebacks++;
          req_q[a].push_back(make_msg(lines[l], 8'd0, 8'(t), `KMR_LOP_WRITE_BACK, 2'd0, 1'b0));
        end else if (!dirty[a][l] && pick < 30 && silent_on && chance(50)) begin
          drop_silently(a, l);
        end else if (!dirty[a][l] && pick < 30) begin
          state[a][l] = ST_I;
          count_evicts++;
          req_q[a].push_back(make_msg(lines[l], 8'd0, 8'd0, `KMR_LOP_EVICT, 2'd0, 1'b0));
        end else begin
          copy[a][l] = {
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom,
            $urandom
          };
          latest[l] = copy[a][l];
          dirty[a][l] = 1'b1;
          lost[l] = 1'b0;
        end
      end
    endcase
    check_owner(l);
  endtask

  // a socket answers a home snoop from its own state
  task automatic answer_snoop(int a, msg_t m);
    int l;
    logic [3:0] op;
    logic [7:0] home_tag;
    bit hit;
    l = line_index(m[`KMR_LMSG_LINE]);
    op = m[`KMR_LMSG_OP];
    home_tag = m[`KMR_LMSG_SRC_TAG];
    hit = state[a][l] != ST_I;
    silent[a][l] = 1'b0;
    silent_owner[a][l] = 1'b0;
    if (state[a][l] == ST_O && dirty[a][l]) begin
      dat_q[a].push_back(make_beat(
                         home_tag, 8'h11, `KMR_LOP_SNP_RESP_DATA, 1'b0, 1'b0, copy[a][l][255:0]));
      dat_q[a].push_back(make_beat(
                         home_tag, 8'h11, `KMR_LOP_SNP_RESP_DATA, 1'b0, 1'b1, copy[a][l][511:256]));
      poison_last_beats(a, l);
      state[a][l] = ST_I;
      dirty[a][l] = 1'b0;
      if (pending[a][l] == PEND_WB) cancel[a][l] = 1'b1;
    end else if (op == `KMR_LOP_SNP_SHARED && state[a][l] != ST_I) begin
      state[a][l] = ST_S;
      rsp_q[a].push_back(make_msg(lines[l], home_tag, 8'h11, `KMR_LOP_SNP_RESP, `KMR_LST_S, hit));
    end else begin
      state[a][l] = ST_I;
      rsp_q[a].push_back(make_msg(lines[l], home_tag, 8'h11, `KMR_LOP_SNP_RESP, `KMR_LST_I, hit));
    end
  endtask

  // both beats just queued by a socket that sends the line poisoned
  function automatic void poison_last_beats(int a, int l);
    if (!send_poisoned[a][l]) return;
    dat_q[a][dat_q[a].size()-1].hdr[`KMR_LDAT_POISON] = 1'b1;
    dat_q[a][dat_q[a].size()-2].hdr[`KMR_LDAT_POISON] = 1'b1;
    poisoned[l] = 1'b1;
  endfunction

  // a grant of two beats completes a read
  task automatic take_grant(int a, int t);
    int l;
    l = tag_line[a][t];
    if (l < 0 || pending[a][l] != PEND_READ) begin
      fail($sformatf("Data to socket %0d tag %0d without a read", a, t));
      return;
    end
    if (fill_err[a][t]) begin
      if (fill_state[a][t] != `KMR_LST_I || fill_poison[a][t] != 2'b11 || fill[a][t] != '0)
        fail($sformatf("socket %0d line %0d error fill not in the error form", a, l));
      if (lost_socket < 0 || !involved[l])
        fail($sformatf("socket %0d line %0d error fill without a lost holder", a, l));
      count_error_fills++;
      fail_entry[fill_hdr_src[a][t][5:0]] = 1'b1;
      done_at[a][l] = cycle;
      done_err[a][l] = 1'b1;
      pending[a][l] = PEND_NONE;
      ack_q[a].push_back('{cycle + $urandom_range(1, 6),
                         make_msg(lines[l], fill_hdr_src[a][t], 8'(t), `KMR_LOP_COMP_ACK, 2'd0, 1'b0)
                         });
      tag_line[a][t] = -1;
      outstanding[a]--;
      return;
    end
    // a read of the lost socket that the home had already decided may have made it the owner
    if (lost_maybe[l] && fill_poison[a][t] == 2'b11) lost[l] = 1'b1;
    if (lost[l]) begin
      if (fill_poison[a][t] != 2'b11) fail($sformatf("socket %0d line %0d of a lost owner unpoisoned", a, l));
      count_poisoned_fills++;
    end else begin
      if (fill[a][t] !== latest[l]) fail($sformatf("socket %0d line %0d read stale data", a, l));
      if (fill_poison[a][t] != {2{poisoned[l]}})
        fail($sformatf("socket %0d line %0d read poison %b", a, l, fill_poison[a][t]));
    end
    if (fill_state[a][t] == `KMR_LST_O) begin
      state[a][l] = ST_O;
      count_owned_grants++;
    end else if (fill_state[a][t] == `KMR_LST_S) begin
      state[a][l] = ST_S;
    end else begin
      fail($sformatf("socket %0d line %0d granted state %0d", a, l, fill_state[a][t]));
    end
    copy[a][l] = fill[a][t];
    dirty[a][l] = 1'b0;
    silent[a][l] = 1'b0;
    silent_owner[a][l] = 1'b0;
    done_at[a][l] = cycle;
    done_err[a][l] = 1'b0;
    pending[a][l] = PEND_NONE;
    window[l] = a;
    check_owner(l);
    ack_q[a].push_back('{cycle + $urandom_range(1, 6),
                       make_msg(lines[l], fill_hdr_src[a][t], 8'(t), `KMR_LOP_COMP_ACK, 2'd0, 1'b0)
                       });
    tag_line[a][t] = -1;
    outstanding[a]--;
  endtask

  // WbGo releases the written-back line
  task automatic take_wbgo(int a, msg_t m);
    int t;
    int l;
    t = m[`KMR_LMSG_TAG];
    l = tag_line[a][t];
    if (t >= TAGS || l < 0 || pending[a][l] != PEND_WB) begin
      fail($sformatf("WbGo to socket %0d tag %0d without a WriteBack", a, t));
      return;
    end
    if (cancel[a][l]) begin
      dat_q[a].push_back(make_beat(m[`KMR_LMSG_SRC_TAG], 8'(t), `KMR_LOP_WB_DATA, 1'b1, 1'b0, '0));
    end else begin
      dat_q[a].push_back(
          make_beat(m[`KMR_LMSG_SRC_TAG], 8'(t), `KMR_LOP_WB_DATA, 1'b0, 1'b0, copy[a][l][255:0]));
      dat_q[a].push_back(
          make_beat(m[`KMR_LMSG_SRC_TAG], 8'(t), `KMR_LOP_WB_DATA, 1'b0, 1'b1, copy[a][l][511:256]
          ));
      poison_last_beats(a, l);
      state[a][l] = ST_I;
      dirty[a][l] = 1'b0;
    end
    pending[a][l]  = PEND_NONE;
    tag_line[a][t] = -1;
    outstanding[a]--;
  endtask

  // directory view against the sockets, taken while the home is idle
  task automatic check_directory();
    logic [11:0] set;
    logic [23:0] tag;
    logic [DATA_W-1:0] entry;
    logic [2:0] holders;
    logic [2:0] owners;
    for (int l = 0; l < line_count; l++) begin
      set   = `KMR_DIR_SET_OF(lines[l]);
      tag   = `KMR_DIR_TAG_OF(lines[l]);
      entry = '0;
      for (int w = 0; w < WAYS; w++) begin
        int key = int'(set) * WAYS + w;
        if (shadow.exists(
                key
            ) && shadow[key][`KMR_DIR_E_STATE] == `KMR_DIR_ST_VALID &&
                shadow[key][`KMR_DIR_E_TAG] == tag)
          entry = shadow[key];
      end
      holders = '0;
      owners  = '0;
      for (int a = 0; a < REMOTES; a++) begin
        holders[a] = state[a][l] != ST_I || silent[a][l];
        owners[a]  = state[a][l] == ST_O || silent_owner[a][l];
      end
      // a transaction failed by the loss leaves live sockets that it invalidated in the entry, so
      // a line the lost socket was involved in may name sockets that no longer hold it
      if (involved[l] && owners == 3'b000 && (holders & ~entry[`KMR_DIR_E_SHARERS]) == 3'b000) begin
        if (entry[`KMR_DIR_E_SHARERS] & (3'b001 << lost_socket))
          fail($sformatf("line %0d still names the lost socket", l));
      end else if (entry[`KMR_DIR_E_SHARERS] != holders ||
          (entry[`KMR_DIR_E_OWNED] ? entry[`KMR_DIR_E_SHARERS] : 3'b000) != owners)
        fail($sformatf(
             "line %0d directory sharers %b owned %b, sockets hold %b own %b",
             l,
             entry[`KMR_DIR_E_SHARERS],
             entry[`KMR_DIR_E_OWNED],
             holders,
             owners
             ));
      if (lost_maybe[l] && mem_poison[l]) lost[l] = 1'b1;
      if (!lost[l] && !(state[0][l] == ST_O && dirty[0][l]) && !(state[1][l] == ST_O && dirty[1][l]) &&
          !(state[2][l] == ST_O && dirty[2][l]) && !(state[3][l] == ST_O && dirty[3][l]) &&
          memory[l] !== latest[l])
        fail($sformatf("line %0d memory is not the latest value with no dirty holder", l));

      // every line the lost socket owned was poisoned in memory by the clean-up
      if (lost_socket >= 0 && cleanup_done[lost_socket] && lost_owned[l]) begin
        if (!lost_seen[l]) fail($sformatf("line %0d owned by the lost socket never reported lost", l));
        if (lost[l] && !mem_poison[l]) fail($sformatf("line %0d owned by the lost socket not poisoned", l));
      end
    end
  endtask

  function automatic bit idle();
    if (u_dut.u_table.m_valid != '0) return 0;
    if (rdata_q.size() != 0 || wresp_q.size() != 0) return 0;
    for (int a = 0; a < AGENTS; a++) begin
      if (outstanding[a] != 0) return 0;
      if (req_q[a].size() || rsp_q[a].size() || dat_q[a].size() || snoop_q[a].size() ||
          ack_q[a].size())
        return 0;
    end
    return !req_valid && !rsp_in_valid && !dat_in_valid && !dat_out_valid && !snp_valid &&
        !rsp_out_valid && !mem_wr_valid && !mem_rd_valid;
  endfunction

  // home state of one line, printed at the first hang
  function automatic void dump(int l);
    $display("line %0d %h: window %0d writes %0d", l, lines[l], window[l], writes_out[l]);
    for (int a = 0; a < AGENTS; a++)
    $display(
        "  socket %0d state %0d dirty %0d pending %0d", a, state[a][l], dirty[a][l], pending[a][l]
    );
    for (int e = 0; e < 64; e++)
    if (u_dut.u_table.m_valid[e] && u_dut.u_table.m_line[e*40+:40] == lines[l])
      $display(
          "  entry %0d active %0d op %0d link %0d lookup %0d release %0d snoop %0d %b wbgo %0d read %0d write %0d grant %0d end %0d ack %0d",
          e,
          u_dut.u_table.m_active[e],
          u_dut.u_table.m_op[e*4+:4],
          u_dut.u_table.m_link[e*2+:2],
          u_dut.u_table.m_want_lookup[e],
          u_dut.u_table.m_want_release[e],
          u_dut.u_table.m_want_snoop[e],
          u_dut.u_table.m_snoop_mask[e*4+:4],
          u_dut.u_table.m_want_wbgo[e],
          u_dut.u_table.m_want_read[e],
          u_dut.u_table.m_want_write[e],
          u_dut.u_table.m_want_grant[e],
          u_dut.u_table.m_want_end[e],
          u_dut.u_table.m_open_ack[e]
      );
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // A scrub set goes ahead of a waiting directory lookup at most once in 16 cycles. The counts
  // measure the scrub_starve mode from the start of its sweep.
  longint last_scrub_ahead = -16;
  longint sweep_start;
  longint count_scrub_ahead;
  longint count_scrub_reads;
  longint count_lookup_offers;
  longint count_lookups;
  longint count_lookups_all = 0;
  longint pass_end;

  always @(posedge clk) begin
    if (rst) begin
      last_scrub_ahead <= -16;
    end else begin
      if (u_dut.u_dir.scrub_issue && u_dut.u_dir.s_lookup_valid) begin
        if (cycle - last_scrub_ahead < 16)
          fail($sformatf("scrub sets went ahead of lookups %0d cycles apart", cycle - last_scrub_ahead));
        last_scrub_ahead <= cycle;
        if (scrub_sweep) count_scrub_ahead++;
      end
      if (scrub_sweep) begin
        if (u_dut.u_walk.scrub_take) count_scrub_reads++;
        if (u_dut.u_walk.scrub_take && count_scrub_reads == 4096 && pass_end == 0) pass_end = cycle;
        if (u_dut.u_dir.s_lookup_valid) count_lookup_offers++;
        if (u_dut.u_dir.lookup_accept) count_lookups++;
      end
      if (u_dut.u_dir.lookup_accept && !u_dut.lookup_release) count_lookups_all++;
    end
  end

  // one cycle of every model, sampled before the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst) begin
      // handshakes of the stimulus
      if (req_valid && req_ready) req_q[req_link].pop_front();
      if (rsp_in_valid && rsp_in_ready) begin
        if (rsp_in_msg[`KMR_LMSG_OP] == `KMR_LOP_COMP_ACK) begin
          automatic int l = line_index(rsp_in_msg[`KMR_LMSG_LINE]);
          window[l] = -1;
        end
        rsp_q[rsp_in_link].pop_front();
      end
      if (dat_in_valid && dat_in_ready) dat_q[dat_in_link].pop_front();

      // snoops from the home
      if (snp_valid && snp_ready && snp_link == 2'(stall_socket)) last_to_stalled = cycle;
      if (dat_out_valid && dat_out_ready && dat_out_link == 2'(stall_socket)) last_to_stalled = cycle;
      if (rsp_out_valid && rsp_out_ready && rsp_out_link == 2'(stall_socket)) last_to_stalled = cycle;
      if (stall_socket >= 0 && stall_first == 0 && cycle >= stall_at) begin
        if (cycle == stall_at && last_to_stalled >= stall_at - 100) stall_first = stall_at;
        else if (last_to_stalled == cycle) stall_first = cycle;
      end

      // containment, timeouts and lost lines
      if (contain_link != 3'b000) begin
        if (stall_socket < 0 || contain_link != 3'(1 << stall_socket))
          fail($sformatf("containment of links %b requested", contain_link));
        else if (contained_at == 0) begin
          contained_at = cycle;
          if (cycle < stall_at + cfg_timeout_snoop - 100 || stall_first == 0
              || cycle > stall_first + cfg_timeout_snoop + 600)
            fail($sformatf("stalled socket contained %0d cycles after the stall, limit %0d",
                           cycle - stall_at, cfg_timeout_snoop));
        end
      end
      if (contained_at != 0 && cycle == contained_at + 3 && lost_socket < 0) lose_socket(stall_socket);
      if (timeout_valid && timeout_ready) begin
        count_timeouts++;
        if (int'(timeout_link) != stall_socket) fail($sformatf("timeout on link %0d", timeout_link));
        void'(line_index(timeout_line));
      end
      if (lost_valid) begin
        automatic int l = line_index(lost_line);
        count_lost++;
        if (!lost_owned[l] && !lost_maybe[l]) fail($sformatf("line %0d reported lost, not owned by the lost socket", l));
        if (lost_seen[l]) fail($sformatf("line %0d reported lost twice", l));
        lost_seen[l] = 1'b1;
      end
      if (snp_valid && snp_ready && !(snp_link < REMOTES && link_down[snp_link])) begin
        automatic int l = line_index(snp_msg[`KMR_LMSG_LINE]);
        count_snoops++;
        snoops_of[l]++;
        snoops_to[snp_link][l]++;
        check_requester_snoop();
        if (window[l] >= 0) fail($sformatf("snoop of line %0d before the CompAck", l));
        if (writes_out[l] != 0) fail($sformatf("snoop of line %0d before a write response", l));
        if (snp_msg[`KMR_LMSG_OP] < `KMR_LOP_SNP_SHARED || snp_msg[`KMR_LMSG_OP] > `KMR_LOP_SNP_INV)
          fail("snoop with a bad opcode");
        snoop_q[snp_link].push_back('{cycle + $urandom_range(1, 8), snp_msg});
      end

      // WbGo
      if (rsp_out_valid && rsp_out_ready && !(rsp_out_link < REMOTES && link_down[rsp_out_link])) begin
        if (rsp_out_msg[`KMR_LMSG_OP] != `KMR_LOP_WB_GO) fail("home RSP other than WbGo");
        else take_wbgo(rsp_out_link, rsp_out_msg);
      end

      // Data beats
      if (dat_out_valid && dat_out_ready && !(dat_out_link < REMOTES && link_down[dat_out_link])) begin
        automatic int a = dat_out_link;
        automatic int t = dat_out_hdr[`KMR_LDAT_TAG];
        int l;
        if (dat_out_hdr[`KMR_LDAT_OP] != `KMR_LOP_DATA || t >= TAGS || tag_line[a][t] < 0) begin
          fail("home Data without a request");
        end else begin
          l = tag_line[a][t];
          if (window[l] >= 0) fail($sformatf("Data for line %0d before the last CompAck", l));
          if (writes_out[l] != 0 && write_tag[l] != dat_out_hdr[`KMR_LDAT_SRC_TAG])
            fail($sformatf("Data for line %0d while an earlier write is open", l));
          if (dat_out_hdr[`KMR_LDAT_BEAT]) fill[a][t][511:256] = dat_out_beat;
          else fill[a][t][255:0] = dat_out_beat;
          fill_state[a][t]   = dat_out_hdr[`KMR_LDAT_STATE];
          fill_err[a][t]     = dat_out_hdr[`KMR_LDAT_ERR];
          fill_poison[a][t][dat_out_hdr[`KMR_LDAT_BEAT]] = dat_out_hdr[`KMR_LDAT_POISON];
          fill_hdr_src[a][t] = dat_out_hdr[`KMR_LDAT_SRC_TAG];
          if (fill_beats[a][t][dat_out_hdr[`KMR_LDAT_BEAT]]) fail("Data beat repeated");
          fill_beats[a][t][dat_out_hdr[`KMR_LDAT_BEAT]] = 1'b1;
          if (fill_beats[a][t] == 2'b11) take_grant(a, t);
        end
      end

      // memory
      if (mem_rd_valid && mem_rd_ready) begin
        automatic int l = line_index(mem_rd_line);
        automatic int latency = $urandom_range(8, 60);
        count_mem_reads++;
        read_seen[l] = 1'b1;
        if (writes_out[l] != 0) fail($sformatf("read of line %0d before a write response", l));
        if (read_out[mem_rd_tag]) fail("second read on one tag");
        read_out[mem_rd_tag] = 1'b1;
        rdata_q.push_back('{cycle + latency, mem_rd_tag, l, 1'b0});
        rdata_q.push_back('{cycle + latency + $urandom_range(0, 3), mem_rd_tag, l, 1'b1});
      end
      if (mem_wr_valid && mem_wr_ready) begin
        automatic int l = line_index(mem_wr_line);
        count_mem_writes++;
        if (write_out[mem_wr_tag]) fail("second write on one tag");
        write_out[mem_wr_tag] = 1'b1;
        memory[l] = mem_wr_data;
        mem_poison[l] = &mem_wr_poison;
        if (mem_wr_poison != 2'b00 && mem_wr_poison != 2'b11) fail("memory write poisons one beat only");
        writes_out[l]++;
        write_tag[l] = mem_wr_tag;
        wresp_q.push_back('{cycle + $urandom_range(4, 80), mem_wr_tag, l});
      end

      // directory shadow from the update port
      if (u_dut.update_valid && u_dut.update_ready) begin
        check_failed_update();
        shadow[int'(u_dut.update_set)*WAYS+int'(u_dut.update_way)] = u_dut.update_entry;
      end
      if (u_dut.end_take) fail_entry[int'(u_dut.end_index)] = 1'b0;
      if (u_dut.u_table.done_valid && u_dut.u_table.done_failed) count_way_retries++;
      check_victims();
      watch_walk();
      if (u_dut.u_table.s_victim_alloc) count_victims++;
      protocol_seen += $countones(err_protocol);
      if (err_protocol != 0 && protocol_seen > protocol_expected) fail("protocol error event");
      if (err_poison) poison_events.push_back('{err_poison_link, err_poison_line});
      if (err_ce != 0) begin
        count_ce += err_ce;
        if (int'(err_ce) > ce_most) ce_most = int'(err_ce);
        ce_lines.push_back(err_line);
      end
      if (err_ue != 0) begin
        count_ue += err_ue;
        if (int'(err_ue) > ue_most) ue_most = int'(err_ue);
        ue_lines.push_back(err_ue_line);
      end
      if (inject_done) begin
        if (!inject_arm) fail("inject done without an arm");
        count_inject++;
        inject_arm <= 1'b0;
      end

      // socket behaviour
      hang_line = -1;
      for (int a = 0; a < AGENTS; a++) begin
        if (a == stall_socket && cycle >= stall_at) continue;
        if (snoop_q[a].size() && snoop_q[a][0].due <= cycle && !hold_snoop[a]) begin
          answer_snoop(a, snoop_q[a][0].msg);
          void'(snoop_q[a].pop_front());
        end
        if (ack_q[a].size() && ack_q[a][0].due <= cycle && !hold_ack[a]) begin
          rsp_q[a].push_back(ack_q[a][0].msg);
          void'(ack_q[a].pop_front());
        end
        if (generate_on && home_open && (a < REMOTES || local_on) && !(link_down[a%REMOTES] && a < REMOTES) &&
            chance(
                request_rate
            ))
          make_request(a);
        for (int t = 0; t < TAGS; t++)
        if (tag_line[a][t] >= 0 && cycle - tag_since[a][t] > BOUND) begin
          fail($sformatf("socket %0d tag %0d open for %0d cycles", a, t, BOUND));
          if (errors == 1) hang_line = tag_line[a][t];
          tag_since[a][t] = cycle;
        end
      end
      // dump called once outside the unrolled loops, because Verilator copies it into every iteration
      if (hang_line >= 0) dump(hang_line);

      // next stimulus
      if (!req_valid || req_ready) begin
        automatic int a = $urandom_range(AGENTS - 1);
        req_valid <= 1'b0;
        if (req_q[a].size() && chance(ready_rate) && !(a == stall_socket && cycle >= stall_at)) begin
          req_valid <= 1'b1;
          req_link  <= 2'(a);
          req_msg   <= req_q[a][0];
        end
      end
      if (!rsp_in_valid || rsp_in_ready) begin
        automatic int a = $urandom_range(AGENTS - 1);
        rsp_in_valid <= 1'b0;
        if (rsp_q[a].size() && !(a == stall_socket && cycle >= stall_at)) begin
          rsp_in_valid <= 1'b1;
          rsp_in_link  <= 2'(a);
          rsp_in_msg   <= rsp_q[a][0];
        end
      end
      if (!dat_in_valid || dat_in_ready) begin
        automatic int a = $urandom_range(AGENTS - 1);
        dat_in_valid <= 1'b0;
        if (dat_q[a].size() && !(a == stall_socket && cycle >= stall_at)) begin
          dat_in_valid <= 1'b1;
          dat_in_link  <= 2'(a);
          dat_in_hdr   <= dat_q[a][0].hdr;
          dat_in_beat  <= dat_q[a][0].beat;
        end
      end
      if (mode == "lost" && cycle == loss_due && lost_socket < 0) lose_socket(loss_victim);
      if (hot_walk && cycle >= loss_due && lost_socket < 0 && holds_line(loss_victim)) lose_socket(loss_victim);
      if ((race_victim || race_read) && cycle >= loss_due && lost_socket < 0) begin
        automatic int racer = race_socket();
        if (racer >= 0) lose_socket(racer);
      end
      if (lost_socket >= 0 && cycle == lost_at) begin
        if (req_link == 2'(lost_socket)) req_valid <= 1'b0;
        if (rsp_in_link == 2'(lost_socket)) rsp_in_valid <= 1'b0;
        if (dat_in_link == 2'(lost_socket)) dat_in_valid <= 1'b0;
      end
      timeout_ready <= chance(50);
      snp_ready <= chance(ready_rate);
      rsp_out_ready <= chance(ready_rate);
      dat_out_ready <= chance(ready_rate);
      mem_rd_ready <= chance(ready_rate);
      mem_wr_ready <= chance(ready_rate);

      // memory answers, one read beat and one write response per cycle
      rdata_valid <= 1'b0;
      for (int i = 0; i < rdata_q.size(); i++) begin
        if (rdata_q[i].due <= cycle && !hold_rdata) begin
          automatic bit earlier = 0;
          for (int j = 0; j < i; j++) if (rdata_q[j].tag == rdata_q[i].tag) earlier = 1;
          if (!earlier) begin
            rdata_valid <= 1'b1;
            rdata_tag <= rdata_q[i].tag;
            rdata_beat <= rdata_q[i].beat;
            rdata_data <= rdata_q[i].beat ? memory[rdata_q[i].line][511:256]
                : memory[rdata_q[i].line][255:0];
            rdata_poison <= mem_poison[rdata_q[i].line];
            if (rdata_q[i].beat) read_out[rdata_q[i].tag] = 1'b0;
            rdata_q.delete(i);
            break;
          end
        end
      end
      wresp_valid <= 1'b0;
      if (wresp_q.size() && wresp_q[0].due <= cycle && !hold_wresp) begin
        wresp_valid <= 1'b1;
        wresp_tag   <= wresp_q[0].tag;
        writes_out[wresp_q[0].line]--;
        write_out[wresp_q[0].tag] = 1'b0;
        void'(wresp_q.pop_front());
      end
      scrub_valid <= scrub_on && chance(2);
      scrub_set   <= 12'($urandom);
      // the engine's scrubber at SCRUB 1 offers the next set in every cycle
      if (scrub_sweep) begin
        scrub_valid <= 1'b1;
        scrub_set   <= scrub_next;
        scrub_next  <= scrub_next + 1'b1;
      end else begin
        scrub_next <= '0;
      end
    end else begin
      req_valid <= 1'b0;
      rsp_in_valid <= 1'b0;
      dat_in_valid <= 1'b0;
      rdata_valid <= 1'b0;
      wresp_valid <= 1'b0;
      scrub_valid <= 1'b0;
    end
  end

  // the home never snoops a socket for the line of its own read, except with the SnpInv that a
  // miss in a set with a broadcast way sends to all three sockets
  function automatic void check_requester_snoop();
    automatic int e = int'(snp_msg[`KMR_LMSG_SRC_TAG]) % 64;
    automatic logic [3:0] op = u_dut.u_table.m_op[e*4+:4];
    if (broadcast_on && snp_msg[`KMR_LMSG_OP] == `KMR_LOP_SNP_INV) return;
    if (u_dut.u_table.m_link[e*2+:2] == snp_link && (op == `KMR_LOP_RD_SHARED || op == `KMR_LOP_RD_UNIQUE))
      fail($sformatf("socket %0d snooped for its own read of line %h", snp_link, snp_msg[`KMR_LMSG_LINE]));
  endfunction

  // a remote socket with a snoop still to answer, while another remote socket has one of the same
  // transaction to answer too, a back-invalidation or a read as the mode asks
  function automatic int race_socket();
    for (int a = 0; a < REMOTES; a++) begin
      foreach (snoop_q[a][i]) begin
        automatic logic [7:0] src = snoop_q[a][i].msg[`KMR_LMSG_SRC_TAG];
        if ((int'(src[5:0]) >= RESERVED_FIRST) != race_victim) continue;
        for (int b = 0; b < REMOTES; b++) begin
          if (b == a) continue;
          foreach (snoop_q[b][j]) if (snoop_q[b][j].msg[`KMR_LMSG_SRC_TAG] == src) return a;
        end
      end
    end
    return -1;
  endfunction

  // the directory write of an entry that the loss failed, against the entry it read
  task automatic check_failed_update();
    automatic int e = int'(u_dut.end_index);
    automatic int key = int'(u_dut.update_set) * WAYS + int'(u_dut.update_way);
    logic [DATA_W-1:0] read_entry;
    logic [DATA_W-1:0] written_entry;
    logic [39:0] line;
    bit read_mine;
    bit written_mine;
    if (!fail_entry[e]) return;
    fail_entry[e] = 1'b0;
    line = u_dut.u_table.m_line[e*40+:40];
    read_entry = shadow.exists(key) ? shadow[key] : '0;
    written_entry = u_dut.update_entry;
    read_mine = read_entry[`KMR_DIR_E_STATE] == `KMR_DIR_ST_VALID && read_entry[`KMR_DIR_E_TAG] == `KMR_DIR_TAG_OF(line);
    written_mine = written_entry[`KMR_DIR_E_STATE] == `KMR_DIR_ST_VALID && written_entry[`KMR_DIR_E_TAG] == `KMR_DIR_TAG_OF(line);
    count_failed_checked++;
    if (read_mine ? written_entry != read_entry : written_mine)
      fail($sformatf("failed transaction of line %h changed its directory entry from %h to %h", line,
                     read_entry, written_entry));
  endtask

  // back-invalidations open at the loss end without waiting for the lost socket's clean-up
  task automatic check_victims();
    if (u_dut.end_take) victim_open[int'(u_dut.end_index)] = 1'b0;
    if (lost_socket >= 0 && cycle == lost_at + VICTIM_LIMIT) begin
      for (int e = RESERVED_FIRST; e < 64; e++)
        if (victim_open[e]) fail($sformatf("back-invalidation in entry %0d open %0d cycles after the loss", e, VICTIM_LIMIT));
    end
  endtask

  // the walk's time, and the cycles in which it waited for a clean-up or a reserved entry
  task automatic watch_walk();
    if (lost_socket < 0) return;
    if (walk_start == 0 && u_dut.link_cleaning[lost_socket]) walk_start = cycle;
    if (walk_start != 0 && walk_end == 0) begin
      if (cleanup_done[lost_socket]) walk_end = cycle;
      else if (u_dut.clean_busy || u_dut.clean_wait) walk_waits++;
      if (u_dut.clean_alloc) count_cleaned++;
    end
  endtask

  // the directory entry of a line as the update port last wrote it, zero without one
  function automatic logic [DATA_W-1:0] shadow_entry(int l);
    logic [11:0] set;
    logic [23:0] tag;
    set = `KMR_DIR_SET_OF(lines[l]);
    tag = `KMR_DIR_TAG_OF(lines[l]);
    for (int w = 0; w < WAYS; w++) begin
      automatic int key = int'(set) * WAYS + w;
      if (shadow.exists(key) && shadow[key][`KMR_DIR_E_STATE] == `KMR_DIR_ST_VALID &&
          shadow[key][`KMR_DIR_E_TAG] == tag)
        return shadow[key];
    end
    return '0;
  endfunction

  function automatic bit holds_line(int a);
    for (int l = 0; l < line_count; l++) if (state[a][l] != ST_I && pending[a][l] == PEND_NONE) return 1;
    return 0;
  endfunction

  function automatic void mark_maybe(int l);
    involved[l] = 1'b1;
    lost_maybe[l] = 1'b1;
  endfunction

  // a socket whose link goes down: its copies and messages are gone, and what it owned is lost
  task automatic lose_socket(int a);
    lost_socket = a;
    lost_at = cycle;
    link_down[a] <= 1'b1;
    for (int e = RESERVED_FIRST; e < 64; e++) begin
      victim_open[e] = u_dut.u_table.m_valid[e];
      if (victim_open[e]) count_victims_at_loss++;
    end
    for (int l = 0; l < line_count; l++) begin
      automatic logic [DATA_W-1:0] entry = shadow_entry(l);
      involved[l] = state[a][l] != ST_I || pending[a][l] != PEND_NONE;
      lost_owned[l] = state[a][l] == ST_O;
      lost_maybe[l] = pending[a][l] != PEND_NONE;
      // an Evict or an answer still on its way leaves the socket in the entry
      if (entry[`KMR_DIR_E_SHARERS] & (3'b001 << a)) begin
        involved[l] = 1'b1;
        if (entry[`KMR_DIR_E_OWNED]) lost_maybe[l] = 1'b1;
      end
      if (state[a][l] == ST_O) lost[l] = 1'b1;
      if (window[l] == a) window[l] = -1;
      state[a][l] = ST_I;
      dirty[a][l] = 1'b0;
      pending[a][l] = PEND_NONE;
    end
    // lines with answers, data or snoops of the socket still on their way may have been left with it
    foreach (snoop_q[a][i]) mark_maybe(line_index(snoop_q[a][i].msg[`KMR_LMSG_LINE]));
    foreach (rsp_q[a][i]) mark_maybe(line_index(rsp_q[a][i][`KMR_LMSG_LINE]));
    foreach (dat_q[a][i]) mark_maybe(line_index(u_dut.u_table.m_line[dat_q[a][i].hdr[5:0]*40+:40]));
    for (int t = 0; t < TAGS; t++) tag_line[a][t] = -1;
    outstanding[a] = 0;
    req_q[a].delete();
    rsp_q[a].delete();
    dat_q[a].delete();
    snoop_q[a].delete();
    ack_q[a].delete();
  endtask

  // a read of one socket for one line
  function automatic void issue_read(int a, int l, logic [3:0] op);
    automatic int t = free_tag(a);
    tag_line[a][t] = l;
    tag_since[a][t] = cycle;
    fill_beats[a][t] = 2'b00;
    pending[a][l] = PEND_READ;
    outstanding[a]++;
    count_reads++;
    req_q[a].push_back(make_msg(lines[l], 8'd0, 8'(t), op, 2'd0, 1'b0));
  endfunction

  task automatic finish_read(int a, int l);
    for (int waited = 0; waited < 2000 && pending[a][l] != PEND_NONE; waited++) @(negedge clk);
    if (pending[a][l] != PEND_NONE) fail($sformatf("read of line %0d by socket %0d did not complete", l, a));
  endtask

  // a RdShared that must complete without an error in the given state
  task automatic read_shared_granted(int a, int l, int expected);
    issue_read(a, l, `KMR_LOP_RD_SHARED);
    finish_read(a, l);
    if (done_err[a][l] || state[a][l] != expected)
      fail($sformatf("RdShared of line %0d by socket %0d not granted %s", l, a, expected == ST_O ? "O" : "S"));
  endtask

  // idle before HOLD has passed, so the directory is as the transactions left it
  task automatic settle();
    for (int waited = 0; waited < 2 * BOUND && !idle(); waited++) @(negedge clk);
    if (!idle()) fail("home did not drain");
    if (lost_socket >= 0 && u_dut.link_cleaning[lost_socket]) fail("HOLD passed before the directory was checked");
  endtask

  task automatic drain();
    for (int waited = 0; waited < 200000 && lost_socket >= 0 && !cleanup_done[lost_socket]; waited++)
      @(negedge clk);
    if (lost_socket >= 0 && !cleanup_done[lost_socket]) fail("clean-up of the lost socket did not end");
    for (int waited = 0; waited < 2 * BOUND && !idle(); waited++) @(negedge clk);
    if (!idle()) fail("home did not drain");
    repeat (4) @(negedge clk);
  endtask

  // A requester lost while the memory read of its RdUnique is out has been sent nothing. The read
  // fails, leaves no directory entry, and the clean-up walk has nothing of it to poison.
  task automatic lost_memory_wait();
    automatic logic [DATA_W-1:0] entry_before = shadow_entry(0);
    hold_rdata = 1'b1;
    issue_read(0, 0, `KMR_LOP_RD_UNIQUE);
    for (int waited = 0; waited < 2000 && !read_seen[0]; waited++) @(negedge clk);
    if (!read_seen[0]) fail("no memory read for the RdUnique of socket 0");
    repeat (10) @(negedge clk);
    lose_socket(0);
    lost_maybe[0] = 1'b0;
    repeat (20) @(negedge clk);
    hold_rdata = 1'b0;
    settle();
    if (shadow_entry(0) != entry_before)
      fail($sformatf("failed read changed the directory entry of line 0 from %h to %h", entry_before, shadow_entry(0)));
    drain();
    if (lost_seen[0] || mem_poison[0]) fail("line 0 poisoned by the clean-up of a read that was never granted");
    read_shared_granted(1, 0, ST_O);
    drain();
  endtask

  // A grant that has left for a requester lost before its CompAck is recorded, because the
  // requester may have written the line, so the clean-up walk poisons the line and reports it.
  task automatic lost_grant_sent();
    logic [DATA_W-1:0] entry;
    hold_ack[0] = 1'b1;
    issue_read(0, 1, `KMR_LOP_RD_UNIQUE);
    finish_read(0, 1);
    if (state[0][1] != ST_O) fail("RdUnique of line 1 by socket 0 not granted O");
    repeat (10) @(negedge clk);
    lose_socket(0);
    hold_ack[0] = 1'b0;
    settle();
    entry = shadow_entry(1);
    if (entry[`KMR_DIR_E_SHARERS] != 3'b001 || !entry[`KMR_DIR_E_OWNED])
      fail($sformatf("directory entry %h of line 1 does not record the grant to socket 0", entry));
    drain();
    if (!lost_seen[1] || !mem_poison[1]) fail("line 1 granted to the lost socket not poisoned and reported");
    read_shared_granted(1, 1, ST_O);
    drain();
  endtask

  // A RdUnique whose SnpInv went to a sharer that is then lost completes with an error at once,
  // while another sharer still holds its answer back. The line stays blocked until that answer.
  task automatic lost_error_at_once();
    logic [DATA_W-1:0] entry_before;
    int snoops;
    issue_read(0, 2, `KMR_LOP_RD_SHARED);
    finish_read(0, 2);
    issue_read(1, 2, `KMR_LOP_RD_SHARED);
    finish_read(1, 2);
    settle();
    entry_before = shadow_entry(2);
    if (entry_before[`KMR_DIR_E_SHARERS] != 3'b011 || entry_before[`KMR_DIR_E_OWNED])
      fail($sformatf("directory entry %h of line 2 is not shared by sockets 0 and 1", entry_before));

    // both sharers hold their answers, then socket 0 is lost
    hold_snoop[0] = 1'b1;
    hold_snoop[1] = 1'b1;
    issue_read(2, 2, `KMR_LOP_RD_UNIQUE);
    for (int waited = 0; waited < 2000 && !(snoop_q[0].size() && snoop_q[1].size()); waited++)
      @(negedge clk);
    if (!(snoop_q[0].size() && snoop_q[1].size())) fail("RdUnique of line 2 did not snoop both sharers");
    repeat (10) @(negedge clk);
    lose_socket(0);
    for (int waited = 0; waited < 1000 && pending[2][2] != PEND_NONE; waited++) @(negedge clk);
    if (pending[2][2] != PEND_NONE || !done_err[2][2])
      fail("RdUnique of line 2 did not complete with an error while socket 1 held its answer");
    else if (done_at[2][2] - lost_at > 100)
      fail($sformatf("error completion of line 2 came %0d cycles after the loss", done_at[2][2] - lost_at));
    $display("error completion %0d cycles after the loss", done_at[2][2] - lost_at);

    // a later read of the line waits for the held answer
    repeat (10) @(negedge clk);
    snoops = snoops_of[2];
    issue_read(2, 2, `KMR_LOP_RD_SHARED);
    repeat (300) @(negedge clk);
    if (pending[2][2] == PEND_NONE || snoops_of[2] != snoops)
      fail("line 2 served again before socket 1 answered the failed transaction's snoop");
    hold_snoop[1] = 1'b0;
    finish_read(2, 2);
    if (done_err[2][2] || state[2][2] != ST_S) fail("RdShared of line 2 by socket 2 not granted S");
    settle();
    drain();
  endtask

  // A RdUnique whose requester is lost while the dirty owner holds its answer back fails at once.
  // The owner's data still reaches memory, the directory entry stays as read, and the next read
  // gets the data.
  task automatic lost_requester_dirty();
    logic [DATA_W-1:0] entry;
    issue_read(1, 3, `KMR_LOP_RD_UNIQUE);
    finish_read(1, 3);
    for (int word = 0; word < 16; word++) copy[1][3][32*word+:32] = $urandom;
    latest[3] = copy[1][3];
    dirty[1][3] = 1'b1;
    settle();

    hold_snoop[1] = 1'b1;
    issue_read(0, 3, `KMR_LOP_RD_UNIQUE);
    for (int waited = 0; waited < 2000 && !snoop_q[1].size(); waited++) @(negedge clk);
    if (!snoop_q[1].size()) fail("RdUnique of line 3 did not snoop its owner");
    repeat (10) @(negedge clk);
    lose_socket(0);
    lost_maybe[3] = 1'b0;
    repeat (200) @(negedge clk);
    hold_snoop[1] = 1'b0;
    settle();
    if (memory[3] !== latest[3] || mem_poison[3]) fail("dirty data of line 3 from socket 1 did not reach memory");
    entry = shadow_entry(3);
    if (entry[`KMR_DIR_E_SHARERS] != 3'b010 || !entry[`KMR_DIR_E_OWNED])
      fail($sformatf("failed read changed the directory entry of line 3 to %h", entry));

    read_shared_granted(2, 3, ST_O);
    drain();
  endtask

  // the directory entry of a line against the expected sharers and owner
  function automatic void expect_entry(int l, logic [2:0] sharers, bit owned, string when);
    automatic logic [DATA_W-1:0] entry = shadow_entry(l);
    if (entry[`KMR_DIR_E_SHARERS] != sharers || entry[`KMR_DIR_E_OWNED] != owned)
      fail($sformatf("line %0d %s: directory sharers %b owned %b, expected %b owned %b", l, when,
                     entry[`KMR_DIR_E_SHARERS], entry[`KMR_DIR_E_OWNED], sharers, owned));
  endfunction

  // a read of a socket that the directory lists although its copy left without a socket Evict
  task automatic read_while_listed(int a, int l, logic [3:0] op, int granted);
    automatic int to_requester = snoops_to[a][l];
    automatic bit read_before;
    drop_silently(a, l);
    read_seen[l] = 1'b0;
    issue_read(a, l, op);
    finish_read(a, l);
    read_before = read_seen[l];
    settle();
    if (snoops_to[a][l] != to_requester) fail($sformatf("socket %0d snooped for its own read of line %0d", a, l));
    if (done_err[a][l] || state[a][l] != granted)
      fail($sformatf("read of line %0d by listed socket %0d granted %0d, expected %0d", l, a, state[a][l], granted));
    if (!read_before) fail($sformatf("read of line %0d by listed socket %0d not served from memory", l, a));
  endtask

  // RdShared and RdUnique from the socket listed as owner, with no other holder
  task automatic owner_read(logic [3:0] op);
    issue_read(0, 4, `KMR_LOP_RD_UNIQUE);
    finish_read(0, 4);
    settle();
    expect_entry(4, 3'b001, 1'b1, "after the first grant");
    read_while_listed(0, 4, op, ST_O);
    expect_entry(4, 3'b001, 1'b1, "after the owner's read");
    drain();
  endtask

  // RdShared and RdUnique from a listed sharer beside two sockets that keep the line
  task automatic sharer_read(logic [3:0] op);
    automatic int snoops_1;
    automatic int snoops_2;
    for (int a = 0; a < REMOTES; a++) begin
      issue_read(a, 5, `KMR_LOP_RD_SHARED);
      finish_read(a, 5);
    end
    settle();
    expect_entry(5, 3'b111, 1'b0, "after three shared reads");
    snoops_1 = snoops_to[1][5];
    snoops_2 = snoops_to[2][5];
    if (op == `KMR_LOP_RD_SHARED) begin
      read_while_listed(0, 5, op, ST_S);
      if (snoops_to[1][5] != snoops_1 || snoops_to[2][5] != snoops_2)
        fail("RdShared of a listed sharer snooped the other sharers");
      expect_entry(5, 3'b111, 1'b0, "after the sharer's RdShared");
    end else begin
      read_while_listed(0, 5, op, ST_O);
      if (snoops_to[1][5] != snoops_1 + 1 || snoops_to[2][5] != snoops_2 + 1)
        fail("RdUnique of a listed sharer did not invalidate the other sharers once each");
      expect_entry(5, 3'b001, 1'b1, "after the sharer's RdUnique");
    end
    drain();
  endtask

  // one scrub pass over every set
  task automatic sweep_sets();
    @(negedge clk);
    scrub_sweep = 1'b1;
    repeat (4096) @(negedge clk);
    scrub_sweep = 1'b0;
    repeat (200) @(negedge clk);
  endtask

  // Single-bit errors placed in the entries of two lines in neighbouring sets are each found by one
  // scrub pass at one set per cycle, logged once with their line and written back corrected, so a
  // second pass finds nothing.
  task automatic scrub_pass();
    automatic logic [DATA_W-1:0] entries[2];
    for (int l = 0; l < 2; l++) begin
      inject_bit = 6'($urandom_range(36));
      inject_arm = 1'b1;
      issue_read(l, l, `KMR_LOP_RD_SHARED);
      finish_read(l, l);
      settle();
      repeat (8) @(negedge clk);
      if (count_inject != l + 1) fail($sformatf("no error was written with the entry of line %0d", l));
    end
    entries[0] = shadow_entry(0);
    entries[1] = shadow_entry(1);
    if (count_ce != 0) fail("an error was corrected before the scrub pass");

    sweep_sets();
    if (count_ce != 2) fail($sformatf("one scrub pass logged %0d DIR_CE events, expected 2", count_ce));
    for (int l = 0; l < 2; l++)
      if (!(lines[l] inside {ce_lines}))
        fail($sformatf("the error in the entry of line %0d was not logged", l));

    sweep_sets();
    if (count_ce != 2) fail($sformatf("a second scrub pass logged %0d more DIR_CE events", count_ce - 2));
    for (int l = 0; l < 2; l++)
      if (shadow_entry(l) !== entries[l] || entries[l][`KMR_DIR_E_SHARERS] != 3'(1 << l))
        fail($sformatf("entry of line %0d changed by the scrub passes", l));
    drain();
  endtask


  // An armed double error goes into the directory update of the next read, which must complete.
  task automatic read_with_error(int a, int l, logic [3:0] op, int error_bit);
    automatic longint injected = count_inject;
    repeat (8) @(negedge clk);
    inject_bit = 6'(error_bit);
    inject_double = 1'b1;
    inject_arm = 1'b1;
    issue_read(a, l, op);
    finish_read(a, l);
    settle();
    repeat (8) @(negedge clk);
    if (count_inject != injected + 1) fail($sformatf("no error was written with the entry of line %0d", l));
    inject_double = 1'b0;
  endtask

  // a read whose lookup finds the lost entry of the set through another line of it
  task automatic find_error(int a, int l, int ue_expected);
    issue_read(a, l, `KMR_LOP_RD_SHARED);
    finish_read(a, l);
    settle();
    if (count_ue != ue_expected)
      fail($sformatf("read of line %0d logged %0d DIR_UE events in all, expected %0d", l, count_ue, ue_expected));
  endtask

  // the line that a directory entry names after its tag bits have been flipped
  function automatic logic [39:0] flipped_line(int l, logic [23:0] flips);
    logic [39:0] line = lines[l];
    logic [11:0] set = `KMR_DIR_SET_OF(lines[l]);
    logic [1:0] fold = SLICE[1:0];
    line[37:14] = line[37:14] ^ flips;
    line[13:2] = set ^ line[25:14] ^ line[37:26];
    for (int i = 1; i < 20; i++) fold ^= line[2*i+:2];
    line[1:0] = fold;
    return line;
  endfunction

  // a broadcast snoop of one line went to every remote socket once since the counts were taken
  task automatic expect_broadcast(int l, int snoops_before[REMOTES], string what);
    for (int a = 0; a < REMOTES; a++)
      if (snoops_to[a][l] != snoops_before[a] + 1)
        fail($sformatf("%s: socket %0d received %0d snoops of line %0d, expected one SnpInv", what, a,
                       snoops_to[a][l] - snoops_before[a], l));
  endtask

  // Lines 0 and 1 are each lost from the directory while two sockets share them, so the broadcast
  // way counts 2. A RdUnique of line 0 finds both of its sharers, which lowers the count by one,
  // so the RdUnique of line 1 must still invalidate every socket before its grant.
  task automatic bcast_two_holders();
    int snoops_before[REMOTES];
    broadcast_on = 1'b1;
    issue_read(0, 0, `KMR_LOP_RD_SHARED);
    finish_read(0, 0);
    settle();
    read_with_error(1, 0, `KMR_LOP_RD_SHARED, 4);
    find_error(3, 2, 1);
    issue_read(0, 1, `KMR_LOP_RD_SHARED);
    finish_read(0, 1);
    settle();
    read_with_error(2, 1, `KMR_LOP_RD_SHARED, 4);
    find_error(3, 3, 2);
    if (ue_lines.size() != 2 || ue_lines[0] != flipped_line(0, 24'h30) || ue_lines[1] != flipped_line(1, 24'h30))
      fail("DIR_UE events did not log the lines that the lost entries name");

    foreach (snoops_before[a]) snoops_before[a] = snoops_to[a][0];
    issue_read(2, 0, `KMR_LOP_RD_UNIQUE);
    finish_read(2, 0);
    settle();
    expect_broadcast(0, snoops_before, "RdUnique of line 0");
    if (state[0][0] != ST_I || state[1][0] != ST_I || state[2][0] != ST_O)
      fail("RdUnique of line 0 did not leave socket 2 the only holder");

    foreach (snoops_before[a]) snoops_before[a] = snoops_to[a][1];
    issue_read(1, 1, `KMR_LOP_RD_UNIQUE);
    finish_read(1, 1);
    settle();
    expect_broadcast(1, snoops_before, "RdUnique of line 1");
    if (state[0][1] != ST_I || state[1][1] != ST_O || state[2][1] != ST_I)
      fail("RdUnique of line 1 did not leave socket 1 the only holder");
    if (count_ue != 2) fail($sformatf("%0d DIR_UE events logged, expected 2", count_ue));
    drain();
  endtask

  // Line 0 is lost while sockets 0 and 1 share it, so the broadcast way counts 1. A RdUnique of
  // line 1, which only a core of the home socket holds dirty, is answered with data by the home's
  // own clusters. That answer leaves the count, so the RdUnique of line 0 must still invalidate
  // every socket.
  task automatic bcast_local_answer();
    int snoops_before[REMOTES];
    broadcast_on = 1'b1;
    issue_read(3, 1, `KMR_LOP_RD_UNIQUE);
    finish_read(3, 1);
    settle();
    copy[3][1] = {16{$urandom}};
    latest[1] = copy[3][1];
    dirty[3][1] = 1'b1;
    issue_read(0, 0, `KMR_LOP_RD_SHARED);
    finish_read(0, 0);
    settle();
    read_with_error(1, 0, `KMR_LOP_RD_SHARED, 30);

    foreach (snoops_before[a]) snoops_before[a] = snoops_to[a][1];
    issue_read(2, 1, `KMR_LOP_RD_UNIQUE);
    finish_read(2, 1);
    settle();
    if (count_ue != 1) fail($sformatf("%0d DIR_UE events logged, expected 1", count_ue));
    if (ue_lines.size() != 1 || ue_lines[0] != lines[0]) fail("the DIR_UE event did not log line 0");
    expect_broadcast(1, snoops_before, "RdUnique of line 1");
    if (snoops_to[3][1] == 0) fail("RdUnique of line 1 did not snoop the home's own clusters");
    if (state[3][1] != ST_I || state[2][1] != ST_O) fail("RdUnique of line 1 did not take the line from the home socket");

    foreach (snoops_before[a]) snoops_before[a] = snoops_to[a][0];
    issue_read(2, 0, `KMR_LOP_RD_UNIQUE);
    finish_read(2, 0);
    settle();
    expect_broadcast(0, snoops_before, "RdUnique of line 0");
    if (state[0][0] != ST_I || state[1][0] != ST_I || state[2][0] != ST_O)
      fail("RdUnique of line 0 did not leave socket 2 the only holder");
    drain();
  endtask

  // A double error in the tag of line 0's entry is found by a RdUnique of line 0 itself, which
  // logs line 0 and invalidates both sharers.
  task automatic ue_own_line();
    int snoops_before[REMOTES];
    broadcast_on = 1'b1;
    issue_read(0, 0, `KMR_LOP_RD_SHARED);
    finish_read(0, 0);
    settle();
    read_with_error(1, 0, `KMR_LOP_RD_SHARED, 4);
    foreach (snoops_before[a]) snoops_before[a] = snoops_to[a][0];
    issue_read(2, 0, `KMR_LOP_RD_UNIQUE);
    finish_read(2, 0);
    settle();
    if (count_ue != 1 || ue_lines.size() != 1 || ue_lines[0] != lines[0])
      fail($sformatf("%0d DIR_UE events, first line %h, expected one with line %h", count_ue,
                     ue_lines.size() ? ue_lines[0] : 40'h0, lines[0]));
    expect_broadcast(0, snoops_before, "RdUnique of line 0");
    if (state[0][0] != ST_I || state[1][0] != ST_I || state[2][0] != ST_O)
      fail("RdUnique of line 0 did not leave socket 2 the only holder");
    drain();
  endtask

  // a WriteBack of a dirty line that a socket owns
  task automatic write_back(int a, int l);
    automatic int t = free_tag(a);
    tag_line[a][t] = l;
    tag_since[a][t] = cycle;
    pending[a][l] = PEND_WB;
    cancel[a][l] = 1'b0;
    outstanding[a]++;
    count_writebacks++;
    req_q[a].push_back(make_msg(lines[l], 8'd0, 8'(t), `KMR_LOP_WRITE_BACK, 2'd0, 1'b0));
    for (int waited = 0; waited < 2000 && pending[a][l] != PEND_NONE; waited++) @(negedge clk);
    if (pending[a][l] != PEND_NONE) fail($sformatf("WriteBack of line %0d by socket %0d did not complete", l, a));
  endtask

  // new data in a line that a socket owns
  function automatic void store(int a, int l);
    for (int word = 0; word < 16; word++) copy[a][l][32*word+:32] = $urandom;
    latest[l] = copy[a][l];
    dirty[a][l] = 1'b1;
  endfunction

  // the POISON events since the list was cleared, against the link and line of each beat
  function automatic void expect_poison(int link, int l, int beats, string what);
    if (poison_events.size() != beats)
      fail($sformatf("%s: %0d POISON events, expected %0d", what, poison_events.size(), beats));
    foreach (poison_events[index])
      if (poison_events[index].link != 2'(link) || poison_events[index].line !== lines[l])
        fail($sformatf("%s: POISON event with link %0d and line %h, expected link %0d and line %h", what,
                       poison_events[index].link, poison_events[index].line, link, lines[l]));
    poison_events.delete();
  endfunction

  // Poisoned SnpRespData and WbData from other sockets are each reported for every poisoned beat,
  // with their link and the line of the entry that takes them. A poisoned WriteBack of the home's own
  // clusters, whose beats were reported where they entered the socket, is not reported again.
  task automatic poison_line();
    issue_read(0, 0, `KMR_LOP_RD_UNIQUE);
    finish_read(0, 0);
    store(0, 0);
    send_poisoned[0][0] = 1'b1;
    settle();
    poison_events.delete();

    issue_read(1, 0, `KMR_LOP_RD_UNIQUE);
    finish_read(1, 0);
    settle();
    expect_poison(0, 0, 2, "SnpRespData of socket 0");
    if (state[1][0] != ST_O) fail("RdUnique of line 0 did not make socket 1 the owner");

    store(1, 0);
    send_poisoned[1][0] = 1'b1;
    write_back(1, 0);
    settle();
    expect_poison(1, 0, 2, "WbData of socket 1");
    if (!mem_poison[0]) fail("poisoned WbData of line 0 reached memory unpoisoned");

    issue_read(3, 1, `KMR_LOP_RD_UNIQUE);
    finish_read(3, 1);
    store(3, 1);
    send_poisoned[3][1] = 1'b1;
    write_back(3, 1);
    settle();
    expect_poison(3, 1, 0, "WbData of the home's own clusters");
    drain();
  endtask

  // Reads of lines 0 and 1 of one set look the set up before either ends, and each leaves an
  // armed error in its entry as it ends, so no lookup has seen the first error when the second is
  // placed. The read of line 2 then finds both in one set read, and each is counted. The read of
  // line 3 that follows finds neither again.
  task automatic count_ways(bit double);
    inject_bit = 6'(double ? 4 : 12);
    inject_double = double;
    inject_arm = 1'b1;
    hold_ack[1] = 1'b1;
    issue_read(0, 0, `KMR_LOP_RD_SHARED);
    issue_read(1, 1, `KMR_LOP_RD_SHARED);
    finish_read(0, 0);
    finish_read(1, 1);
    for (int waited = 0; waited < 2000 && count_inject == 0; waited++) @(negedge clk);
    repeat (2) @(negedge clk);
    inject_arm = 1'b1;
    hold_ack[1] = 1'b0;
    settle();
    repeat (8) @(negedge clk);
    inject_double = 1'b0;
    if (count_inject != 2) fail($sformatf("%0d errors written for the two reads", count_inject));
    if (count_ce + count_ue != 0) fail("an error was found before the read of line 2");

    issue_read(2, 2, `KMR_LOP_RD_SHARED);
    finish_read(2, 2);
    settle();
    $display("two entries in error: %0d DIR_CE and %0d DIR_UE events, at most %0d and %0d in one cycle",
             count_ce, count_ue, ce_most, ue_most);
    if (double ? (count_ue != 2 || ue_most != 2 || count_ce != 0)
        : (count_ce != 2 || ce_most != 2 || count_ue != 0))
      fail("two entries in error found by one lookup were not counted as two events of one cycle");
    if (!double && ce_lines[0] != lines[0] && ce_lines[0] != lines[1])
      fail($sformatf("DIR_CE logged line %h, which is neither entry's", ce_lines[0]));

    // the read of line 2 repaired both entries, so a read of line 3 in the same set counts none
    issue_read(3, 3, `KMR_LOP_RD_SHARED);
    finish_read(3, 3);
    settle();
    if (count_ce + count_ue != 2)
      fail($sformatf("%0d DIR_CE and %0d DIR_UE events after a second read of the set, expected %0d and %0d",
                     count_ce, count_ue, double ? 0 : 2, double ? 2 : 0));
    drain();
  endtask

  // Every agent sends a request, an answer and a Data beat with undefined opcodes, three times
  // over. The home finds each as a protocol error, several of them in one cycle.
  task automatic count_protocol();
    for (int round = 0; round < 3; round++) begin
      for (int a = 0; a < AGENTS; a++) begin
        req_q[a].push_back(make_msg(lines[a], 8'h00, 8'(a), `KMR_LOP_COMP, 2'd0, 1'b0));
        rsp_q[a].push_back(make_msg(lines[a], 8'h00, 8'(a), `KMR_LOP_DATA, 2'd0, 1'b0));
        dat_q[a].push_back(make_beat(8'h00, 8'(a), `KMR_LOP_DATA, 1'b0, 1'b0, '0));
        protocol_expected += 3;
      end
      repeat (100) @(negedge clk);
    end
    $display("%0d protocol errors given, %0d counted", protocol_expected, protocol_seen);
    if (protocol_seen != protocol_expected) fail("protocol errors of one cycle were not all counted");
    read_shared_granted(0, 0, ST_O);
    drain();
  endtask

  // an Evict that a socket sends for a line it no longer holds
  function automatic void stale_evict_of(int a, int l);
    count_evicts++;
    req_q[a].push_back(make_msg(lines[l], 8'd0, 8'd0, `KMR_LOP_EVICT, 2'd0, 1'b0));
  endfunction

  // An Evict of socket 0 that reaches the home after a RdUnique of socket 1 has taken the line from
  // it leaves the entry as that RdUnique wrote it, and so does an Evict of a line without an entry.
  task automatic stale_evict();
    read_shared_granted(0, 0, ST_O);
    issue_read(1, 0, `KMR_LOP_RD_UNIQUE);
    finish_read(1, 0);
    settle();
    expect_entry(0, 3'b010, 1'b1, "after the RdUnique of socket 1");
    stale_evict_of(0, 0);
    stale_evict_of(2, 1);
    settle();
    expect_entry(0, 3'b010, 1'b1, "after the stale Evict of socket 0");
    if (shadow_entry(1) != '0) fail("a stale Evict of line 1 wrote an entry for it");
    if (state[1][0] != ST_O) fail("the stale Evict took line 0 from socket 1");
    read_shared_granted(2, 0, ST_S);
    settle();
    expect_entry(0, 3'b110, 1'b0, "after a RdShared of socket 2");
    drain();
  endtask

  // Socket 0 shares line 2 with socket 1 and sends an Evict of it and at once a RdUnique of it on its
  // own link. The home serves them in that order, so socket 0 ends as the owner that the entry
  // lists, and only socket 1 is snooped.
  task automatic evict_then_read();
    int snoops_before;
    read_shared_granted(0, 2, ST_O);
    read_shared_granted(1, 2, ST_S);
    settle();
    expect_entry(2, 3'b011, 1'b0, "after two RdShared");
    snoops_before = snoops_to[1][2];
    state[0][2] = ST_I;
    stale_evict_of(0, 2);
    issue_read(0, 2, `KMR_LOP_RD_UNIQUE);
    finish_read(0, 2);
    settle();
    if (done_err[0][2] || state[0][2] != ST_O || state[1][2] != ST_I)
      fail("RdUnique of line 2 after the Evict did not leave socket 0 the only holder");
    if (snoops_to[1][2] != snoops_before + 1) fail("socket 1 was not invalidated once");
    expect_entry(2, 3'b001, 1'b1, "after the Evict and the RdUnique of socket 0");
    drain();
  endtask

  // A dirty WriteBack of socket 0 reaches the home before a RdShared of socket 1, and the memory
  // holds back its write response. The read must wait for the response before it reads memory,
  // and then gets the written data.
  task automatic writeback_then_read();
    issue_read(0, 3, `KMR_LOP_RD_UNIQUE);
    finish_read(0, 3);
    store(0, 3);
    settle();
    hold_wresp = 1'b1;
    write_back(0, 3);
    read_seen[3] = 1'b0;
    issue_read(1, 3, `KMR_LOP_RD_SHARED);
    for (int waited = 0; waited < 1000 && writes_out[3] == 0; waited++) @(negedge clk);
    if (writes_out[3] == 0) fail("the WriteBack of line 3 did not write memory");
    repeat (300) @(negedge clk);
    if (pending[1][3] == PEND_NONE || read_seen[3])
      fail("line 3 was read before the write response of the WriteBack");
    hold_wresp = 1'b0;
    finish_read(1, 3);
    if (done_err[1][3] || state[1][3] != ST_O) fail("RdShared of line 3 after the WriteBack not granted O");
    if (!read_seen[3]) fail("RdShared of line 3 after the WriteBack was not served from memory");
    settle();
    expect_entry(3, 3'b010, 1'b1, "after the WriteBack and the RdShared");
    drain();
  endtask

  // Every way of one set but one is held by a read of socket 0 that waits for its CompAck, and the
  // last holds line V, owned dirty by socket 1. A read of line X by socket 2 takes that way, and
  // the back-invalidation of V waits for socket 1's answer while a RdShared of V by socket 2
  // arrives. That read waits behind the back-invalidation and is then served as a miss from memory,
  // with the data that the back-invalidation wrote there.
  task automatic victim_then_request();
    localparam int VICTIM = WAYS - 1;
    localparam int NEWCOMER = WAYS;
    hold_ack[0] = 1'b1;
    for (int l = 0; l < VICTIM; l++) issue_read(0, l, `KMR_LOP_RD_UNIQUE);
    for (int l = 0; l < VICTIM; l++) finish_read(0, l);
    read_shared_granted(1, VICTIM, ST_O);
    store(1, VICTIM);
    repeat (50) @(negedge clk);

    hold_snoop[1] = 1'b1;
    issue_read(2, NEWCOMER, `KMR_LOP_RD_SHARED);
    for (int waited = 0; waited < 1000 && snoop_q[1].size() == 0; waited++) @(negedge clk);
    if (snoop_q[1].size() == 0 || snoop_q[1][0].msg[`KMR_LMSG_OP] != `KMR_LOP_SNP_INV ||
        snoop_q[1][0].msg[`KMR_LMSG_LINE] != lines[VICTIM])
      fail("no back-invalidation of line V reached socket 1");
    read_seen[VICTIM] = 1'b0;
    issue_read(2, VICTIM, `KMR_LOP_RD_SHARED);
    repeat (300) @(negedge clk);
    if (pending[2][VICTIM] == PEND_NONE || read_seen[VICTIM])
      fail("the read of line V was served during its back-invalidation");

    hold_snoop[1] = 1'b0;
    finish_read(2, NEWCOMER);
    finish_read(2, VICTIM);
    if (done_err[2][VICTIM] || state[2][VICTIM] != ST_O || state[1][VICTIM] != ST_I)
      fail("the read of line V after its back-invalidation did not leave socket 2 the only holder");
    if (!read_seen[VICTIM]) fail("the read of line V after its back-invalidation was not served from memory");
    if (snoops_to[1][VICTIM] != 1) fail($sformatf("socket 1 received %0d snoops of line V", snoops_to[1][VICTIM]));
    hold_ack[0] = 1'b0;
    while (ack_q[0].size()) begin
      rsp_q[0].push_back(ack_q[0][0].msg);
      void'(ack_q[0].pop_front());
    end
    settle();
    drain();
  endtask

  // Every way of one set holds a line of socket 0, so a RdShared of line X by socket 1 takes a valid
  // way whose back-invalidation then writes it free with an armed double error. While X's read
  // holds that way for its CompAck, a read of line Y of the set finds the error. The error is
  // logged once, the way is freed without a broadcast count, so Y snoops no other socket, and X's
  // read writes its whole entry at its end, so a RdUnique of X must invalidate socket 1.
  task automatic ue_held_way();
    localparam int NEWCOMER = WAYS;
    localparam int LATER = WAYS + 1;
    for (int l = 0; l < WAYS; l++) issue_read(0, l, `KMR_LOP_RD_UNIQUE);
    for (int l = 0; l < WAYS; l++) finish_read(0, l);
    settle();

    hold_ack[1] = 1'b1;
    inject_bit = 6'd4;
    inject_double = 1'b1;
    inject_arm = 1'b1;
    issue_read(1, NEWCOMER, `KMR_LOP_RD_SHARED);
    finish_read(1, NEWCOMER);
    for (int waited = 0; waited < 2000 && count_inject == 0; waited++) @(negedge clk);
    inject_double = 1'b0;
    if (count_inject != 1) fail("the back-invalidation did not write the armed error");

    issue_read(2, LATER, `KMR_LOP_RD_SHARED);
    finish_read(2, LATER);
    repeat (8) @(negedge clk);
    if (ack_q[1].size() != 1) fail("the read of line X ended before its CompAck");
    if (count_ue != 1) fail($sformatf("%0d DIR_UE events for the error in the held way, expected 1", count_ue));
    for (int a = 0; a < REMOTES; a++)
      if (snoops_to[a][LATER] != 0) fail($sformatf("the read of line Y without a copy snooped socket %0d", a));

    hold_ack[1] = 1'b0;
    rsp_q[1].push_back(ack_q[1][0].msg);
    void'(ack_q[1].pop_front());
    settle();
    expect_entry(NEWCOMER, 3'b010, 1'b1, "after the read that held the way");
    issue_read(2, NEWCOMER, `KMR_LOP_RD_UNIQUE);
    finish_read(2, NEWCOMER);
    settle();
    repeat (8) @(negedge clk);
    if (state[1][NEWCOMER] != ST_I || state[2][NEWCOMER] != ST_O || snoops_to[1][NEWCOMER] != 1)
      fail("RdUnique of line X did not take it from socket 1 through the rewritten entry");
    if (count_ue != 1) fail($sformatf("%0d DIR_UE events after later reads of the set, expected 1", count_ue));
    drain();
  endtask

  // the TAG of home entry e of this slice
  function automatic logic [7:0] entry_tag(int e);
    return 8'({2'(SLICE), 6'(e)});
  endfunction

  // A late CompAck for an entry whose read has ended, answers for entries never used, a normal and
  // a reserved one, and SnpRespData and cancelled WbData beats for idle entries are each a protocol
  // error. None of them changes the lines, and the home goes on serving reads.
  task automatic count_idle();
    read_shared_granted(0, 0, ST_O);
    settle();
    protocol_expected = 6;
    rsp_q[0].push_back(make_msg(lines[0], entry_tag(0), 8'd0, `KMR_LOP_COMP_ACK, 2'd0, 1'b0));
    rsp_q[1].push_back(make_msg(lines[1], entry_tag(9), 8'h11, `KMR_LOP_SNP_RESP, `KMR_LST_I, 1'b1));
    rsp_q[3].push_back(make_msg(lines[2], entry_tag(63), 8'h11, `KMR_LOP_SNP_RESP, `KMR_LST_I, 1'b0));
    dat_q[2].push_back(make_beat(entry_tag(17), 8'h11, `KMR_LOP_SNP_RESP_DATA, 1'b0, 1'b0, {8{32'hBAD0_0001}}));
    dat_q[2].push_back(make_beat(entry_tag(17), 8'h11, `KMR_LOP_SNP_RESP_DATA, 1'b0, 1'b1, {8{32'hBAD0_0002}}));
    dat_q[1].push_back(make_beat(entry_tag(40), 8'd3, `KMR_LOP_WB_DATA, 1'b1, 1'b0, '0));
    repeat (100) @(negedge clk);
    $display("%0d protocol errors given, %0d counted", protocol_expected, protocol_seen);
    if (protocol_seen != protocol_expected) fail("answers and data beats for idle entries were not all counted");
    if (count_mem_writes != 0) fail("data for an idle entry reached memory");
    read_shared_granted(1, 1, ST_O);
    read_shared_granted(2, 0, ST_S);
    drain();
  endtask

  // Every way of one set is held by a read of socket 0 that waits for its CompAck. Reads of four
  // more lines of the set, sent one after another, must park without looking the directory up
  // again and must be granted in arrival order as the ways are released one at a time, even when a
  // later read arrives while the earlier ones wait.
  task automatic way_queue();
    int waiter_line[4];
    int waiter_agent[4];
    longint lookups;
    longint lookups_parked;
    for (int w = 0; w < 4; w++) begin
      waiter_line[w]  = WAYS + w;
      waiter_agent[w] = 1 + w % 2;
    end
    hold_ack[0] = 1'b1;
    for (int l = 0; l < WAYS; l++) issue_read(0, l, `KMR_LOP_RD_UNIQUE);
    for (int l = 0; l < WAYS; l++) finish_read(0, l);

    // three waiters park
    for (int w = 0; w < 3; w++) begin
      issue_read(waiter_agent[w], waiter_line[w], `KMR_LOP_RD_SHARED);
      repeat (60) @(negedge clk);
    end
    lookups = count_lookups_all;
    repeat (400) @(negedge clk);
    lookups_parked = count_lookups_all - lookups;
    if (lookups_parked != 0)
      fail($sformatf("%0d directory lookups in 400 cycles with every way held", lookups_parked));

    // each released way goes to the oldest waiter, the fourth arriving after the first release
    for (int w = 0; w < 4; w++) begin
      rsp_q[0].push_back(ack_q[0][0].msg);
      void'(ack_q[0].pop_front());
      for (int waited = 0; waited < 2000 && pending[waiter_agent[w]][waiter_line[w]] != PEND_NONE;
           waited++)
        @(negedge clk);
      for (int v = 0; v < 4; v++) begin
        if (v == 3 && w == 0) continue;
        if ((v <= w) != (pending[waiter_agent[v]][waiter_line[v]] == PEND_NONE))
          fail($sformatf("after %0d released ways the read of line %0d is %s", w + 1,
                         waiter_line[v], v <= w ? "still waiting" : "already granted"));
      end
      if (w == 0) begin
        issue_read(waiter_agent[3], waiter_line[3], `KMR_LOP_RD_SHARED);
        repeat (100) @(negedge clk);
      end
    end
    $display("four waiters granted at cycles %0d, %0d, %0d and %0d, %0d lookups while parked",
             done_at[waiter_agent[0]][waiter_line[0]], done_at[waiter_agent[1]][waiter_line[1]],
             done_at[waiter_agent[2]][waiter_line[2]], done_at[waiter_agent[3]][waiter_line[3]],
             lookups_parked);
    hold_ack[0] = 1'b0;
    settle();
    check_directory();
    drain();
  endtask

  // the held CompAck of one line goes out
  function automatic void release_ack(int a, int l);
    foreach (ack_q[a][i]) begin
      if (ack_q[a][i].msg[`KMR_LMSG_LINE] == lines[l]) begin
        rsp_q[a].push_back(ack_q[a][i].msg);
        ack_q[a].delete(i);
        return;
      end
    end
    fail($sformatf("no held CompAck of line %0d at socket %0d", l, a));
  endfunction

  // The only way of one set that no transaction holds is its broadcast way, which counts line 0.
  // Reads of four more lines of the set, sent one after another, must park without looking the
  // directory up again. Three local reads holding their entries in between make each later read
  // take a lower entry than the one before it. When a local RdUnique of line 0 frees the broadcast
  // way, the oldest read must take it, and the others must follow in arrival order as the held
  // ways are released one at a time.
  task automatic way_queue_bcast();
    localparam int FIRST_HOLDER = 2;
    localparam int FIRST_WAITER = FIRST_HOLDER + WAYS - 1;
    localparam int FIRST_SPACER = FIRST_WAITER + 4;
    int waiter_agent[4];
    longint lookups;
    longint lookups_parked;
    broadcast_on = 1'b1;
    issue_read(0, 0, `KMR_LOP_RD_SHARED);
    finish_read(0, 0);
    settle();
    read_with_error(1, 0, `KMR_LOP_RD_SHARED, 4);
    find_error(3, 1, 1);

    // every other way held by a read of socket 0 that waits for its CompAck
    hold_ack[0] = 1'b1;
    for (int l = FIRST_HOLDER; l < FIRST_WAITER; l++) issue_read(0, l, `KMR_LOP_RD_UNIQUE);
    for (int l = FIRST_HOLDER; l < FIRST_WAITER; l++) finish_read(0, l);
    hold_ack[3] = 1'b1;
    for (int s = 0; s < 3; s++) begin
      issue_read(3, FIRST_SPACER + s, `KMR_LOP_RD_SHARED);
      finish_read(3, FIRST_SPACER + s);
    end

    // four waiters, each after one local read has ended
    for (int w = 0; w < 4; w++) begin
      waiter_agent[w] = 1 + w % 2;
      if (w > 0) begin
        release_ack(3, FIRST_SPACER + 3 - w);
        repeat (30) @(negedge clk);
      end
      issue_read(waiter_agent[w], FIRST_WAITER + w, `KMR_LOP_RD_SHARED);
      repeat (60) @(negedge clk);
    end
    hold_ack[3] = 1'b0;
    repeat (100) @(negedge clk);
    lookups = count_lookups_all;
    repeat (400) @(negedge clk);
    lookups_parked = count_lookups_all - lookups;
    if (lookups_parked != 0)
      fail($sformatf("%0d directory lookups in 400 cycles with every way held or broadcast", lookups_parked));

    // the release of the broadcast way's count goes to the oldest waiter
    issue_read(3, 0, `KMR_LOP_RD_UNIQUE);
    finish_read(3, 0);
    if (state[0][0] != ST_I || state[1][0] != ST_I) fail("local RdUnique of line 0 left a remote copy");
    for (int waited = 0; waited < 2000 && pending[waiter_agent[0]][FIRST_WAITER] != PEND_NONE; waited++)
      @(negedge clk);
    if (ack_q[0].size() != WAYS - 1) fail("a held way was released before the broadcast way");

    // then each released way to the oldest waiter left
    for (int w = 0; w < 4; w++) begin
      if (w > 0) begin
        rsp_q[0].push_back(ack_q[0][0].msg);
        void'(ack_q[0].pop_front());
        for (int waited = 0; waited < 2000 && pending[waiter_agent[w]][FIRST_WAITER+w] != PEND_NONE;
             waited++)
          @(negedge clk);
      end
      for (int v = 0; v < 4; v++) begin
        if ((v <= w) != (pending[waiter_agent[v]][FIRST_WAITER+v] == PEND_NONE))
          fail($sformatf("after %0d ways given the read of line %0d is %s", w + 1, FIRST_WAITER + v,
                         v <= w ? "still waiting" : "already granted"));
      end
    end
    $display("four waiters granted at cycles %0d, %0d, %0d and %0d, %0d lookups while parked",
             done_at[waiter_agent[0]][FIRST_WAITER], done_at[waiter_agent[1]][FIRST_WAITER+1],
             done_at[waiter_agent[2]][FIRST_WAITER+2], done_at[waiter_agent[3]][FIRST_WAITER+3],
             lookups_parked);
    hold_ack[0] = 1'b0;
    settle();
    drain();
  endtask

  // a line held by no agent and an agent with nothing outstanding
  function automatic void idle_line(int l);
    writes_out[l] = 0;
    window[l] = -1;
    for (int a = 0; a < AGENTS; a++) begin
      state[a][l]   = ST_I;
      dirty[a][l]   = 1'b0;
      pending[a][l] = PEND_NONE;
    end
  endfunction

  function automatic void idle_agent(int a);
    outstanding[a] = 0;
    for (int t = 0; t < TAGS; t++) tag_line[a][t] = -1;
  endfunction

  // a reset of the home and its sockets drops every copy, dirty data is lost
  function automatic void reset_models();
    for (int l = 0; l < line_count; l++) begin
      latest[l] = memory[l];
      idle_line(l);
    end
    for (int a = 0; a < AGENTS; a++) begin
      idle_agent(a);
      req_q[a].delete();
      rsp_q[a].delete();
      dat_q[a].delete();
      snoop_q[a].delete();
      ack_q[a].delete();
    end
    rdata_q.delete();
    wresp_q.delete();
    shadow.delete();
    for (int t = 0; t < 256; t++) begin
      read_out[t]  = 1'b0;
      write_out[t] = 1'b0;
    end
  endfunction

  // a read queued for the first cycle after reset
  function automatic void first_request();
    tag_line[0][0] = 0;
    tag_since[0][0] = cycle;
    fill_beats[0][0] = 2'b00;
    pending[0][0] = PEND_READ;
    outstanding[0] = 1;
    req_q[0].push_back(make_msg(lines[0], 8'd0, 8'd0, `KMR_LOP_RD_UNIQUE, 2'd0, 1'b0));
  endfunction

  initial begin
    int dir_set;
    if (!$value$plusargs("mode=%s", mode)) mode = "mixed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_limit)) cycles_limit = 20000;
    if (!$value$plusargs("phases=%d", phases)) phases = 4;
    if (!$value$plusargs("rate=%d", request_rate)) request_rate = 10;
    if (!$value$plusargs("ready=%d", ready_rate)) ready_rate = 80;
    if (!$value$plusargs("lines=%d", line_count)) line_count = 48;
    process::self().srandom(seed);
    writes_on = mode != "read" && mode != "read_local";
    lose_on = mode == "lost" || mode == "lost_victim" || mode == "lost_read" || mode == "lost_hot";
    race_victim = mode == "lost_victim";
    race_read = mode == "lost_read";
    directed = mode == "lost_memory_wait" || mode == "lost_grant_sent" || mode == "lost_error_at_once"
        || mode == "lost_requester_dirty" || mode == "owner_read_shared" || mode == "owner_read_unique"
        || mode == "sharer_read_shared" || mode == "sharer_read_unique" || mode == "scrub_pass"
        || mode == "bcast_two_holders" || mode == "bcast_local_answer" || mode == "ue_own_line"
        || mode == "poison_line" || mode == "count_ways" || mode == "count_lost"
        || mode == "count_protocol" || mode == "way_queue" || mode == "way_queue_bcast"
        || mode == "count_idle" || mode == "stale_evict" || mode == "evict_then_read"
        || mode == "writeback_then_read" || mode == "victim_then_request" || mode == "ue_held_way";
    silent_on = mode == "silent";
    if (directed) phases = 0;
    hot_walk = mode == "lost_hot";
    if (lose_on || mode == "timeout") writes_on = 1'b1;
    local_on  = mode != "read";
    if (mode == "reset") writes_on = 1'b1;
    scrub_on = mode == "victim" || mode == "scrub" || mode == "inject" || race_victim;
    generate_on = 1'b0;
    if (line_count > MAX_LINES) line_count = MAX_LINES;

    // victim mode puts every line of the pool in two directory sets
    for (int l = 0; l < line_count; l++) begin
      dir_set = mode == "victim" || race_victim ? 12'h5A0 + (l % 2) : $urandom_range(4095);
      if (mode == "scrub_pass" && l < 2) dir_set = 12'h2A4 + l;
      if (mode == "way_queue" && l < WAYS + 4) dir_set = 12'h2B7;
      if (mode == "way_queue_bcast" && l < WAYS + 5) dir_set = 12'h3D2;
      if (mode == "victim_then_request" && l <= WAYS) dir_set = 12'h1E5;
      if (mode == "ue_held_way" && l <= WAYS + 1) dir_set = 12'h0F3;
      if ((mode == "bcast_two_holders" || mode == "bcast_local_answer" || mode == "ue_own_line"
           || mode == "count_ways" || mode == "count_lost") && l < 4)
        dir_set = 12'h3C1;
      do lines[l] = make_line(dir_set); while (index_of.exists(lines[l]));
      index_of[lines[l]] = l;
      latest[l] = {16{32'(l) ^ 32'hC0DE_0000}};
      memory[l] = latest[l];
      idle_line(l);
    end
    for (int a = 0; a < AGENTS; a++) idle_agent(a);

    cfg_hold = 16'd1;
    cfg_timeout_snoop = 20'd3000;
    inject_arm = 1'b0;
    inject_double = 1'b0;
    inject_bit = 6'($urandom_range(36));
    timeout_ready = 1'b0;
    rdata_poison = 1'b0;
    if (lose_on) begin
      loss_due = 150 + cycles_limit / phases / 2;
      loss_victim = $urandom_range(REMOTES - 1);
      if (hot_walk) loss_victim = 0;
    end
    if (mode == "timeout") begin
      stall_socket = $urandom_range(REMOTES - 1);
      stall_at = 150 + cycles_limit / phases / 2;
      cfg_timeout_snoop = 20'd3000 + 20'($urandom_range(255));
    end
    link_up = 3'b000;
    link_down = 3'b000;
    req_valid = 1'b0;
    rsp_in_valid = 1'b0;
    dat_in_valid = 1'b0;
    snp_ready = 1'b0;
    rsp_out_ready = 1'b0;
    dat_out_ready = 1'b0;
    mem_rd_ready = 1'b0;
    mem_wr_ready = 1'b0;
    rdata_valid = 1'b0;
    wresp_valid = 1'b0;
    scrub_valid = 1'b0;
    scrub_sweep = 1'b0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    // with a link down the home waits for HOLD after the sweep
    if (mode == "hold") begin
      longint swept;
      link_up   <= 3'b011;
      link_down <= 3'b100;
      wait (init_done);
      swept = cycle;
      wait (home_open);
      if (cycle - swept < 4096)
        fail($sformatf("home opened %0d cycles after the sweep", cycle - swept));
    end else begin
      repeat (100) @(posedge clk);
      link_up <= 3'b111;
      wait (home_open);
    end

    if (directed) begin
      @(negedge clk);
      case (mode)
        "lost_memory_wait": lost_memory_wait();
        "lost_grant_sent": lost_grant_sent();
        "lost_requester_dirty": lost_requester_dirty();
        "owner_read_shared": owner_read(`KMR_LOP_RD_SHARED);
        "owner_read_unique": owner_read(`KMR_LOP_RD_UNIQUE);
        "sharer_read_shared": sharer_read(`KMR_LOP_RD_SHARED);
        "sharer_read_unique": sharer_read(`KMR_LOP_RD_UNIQUE);
        "scrub_pass": scrub_pass();
        "bcast_two_holders": bcast_two_holders();
        "bcast_local_answer": bcast_local_answer();
        "ue_own_line": ue_own_line();
        "poison_line": poison_line();
        "count_ways": count_ways(0);
        "count_lost": begin
          broadcast_on = 1'b1;
          count_ways(1);
        end
        "count_protocol": count_protocol();
        "way_queue": way_queue();
        "way_queue_bcast": way_queue_bcast();
        "count_idle": count_idle();
        "stale_evict": stale_evict();
        "evict_then_read": evict_then_read();
        "writeback_then_read": writeback_then_read();
        "victim_then_request": victim_then_request();
        "ue_held_way": ue_held_way();
        default: lost_error_at_once();
      endcase
      // the shadow still holds the entries that the errors destroyed
      if (!broadcast_on) check_directory();
    end

    for (int phase = 0; phase < phases; phase++) begin
      generate_on = 1'b1;
      // the engine's scrubber at SCRUB 1 through the whole phase
      if (mode == "scrub_starve") begin
        @(negedge clk);
        scrub_sweep = 1'b1;
        sweep_start = cycle;
      end
      // one single-bit error armed per phase, taken by the next directory update
      if (mode == "inject") begin
        inject_bit <= 6'($urandom_range(36));
        inject_arm <= 1'b1;
      end
      repeat (cycles_limit / phases) @(posedge clk);
      scrub_sweep = 1'b0;

      // reset in the middle of traffic, then a request in the first cycle out of reset
      if (mode == "reset") begin
        rst <= 1'b1;
        repeat (3) @(posedge clk);
        generate_on = 1'b0;
        repeat (2) @(posedge clk);
        reset_models();
        first_request();
        rst <= 1'b0;
        @(posedge clk);
        wait (home_open);
        generate_on = 1'b1;
        repeat (cycles_limit / phases) @(posedge clk);
      end
      // in hot_walk mode the sockets go on requesting through the whole clean-up walk
      if (!hot_walk) generate_on = 1'b0;
      if (lost_socket >= 0) begin
        for (int waited = 0; waited < 200000 && !cleanup_done[lost_socket]; waited++) @(posedge clk);
        if (!cleanup_done[lost_socket]) fail("clean-up of the lost socket did not end");
      end
      generate_on = 1'b0;
      for (int waited = 0; waited < 2 * BOUND && !idle(); waited++) @(posedge clk);
      if (!idle()) fail("home did not drain");
      repeat (4) @(posedge clk);
      check_directory();
    end

    $display(
        "reads %0d writebacks %0d evicts %0d snoops %0d memory reads %0d writes %0d O grants %0d victims %0d",
        count_reads, count_writebacks, count_evicts, count_snoops, count_mem_reads,
        count_mem_writes, count_owned_grants, count_victims);
    if (lost_socket >= 0 || stall_socket >= 0)
      $display("socket %0d lost at %0d, contained at %0d (stall at %0d), timeouts %0d, error fills %0d, poisoned fills %0d, lost lines %0d, clean-up %b",
               lost_socket, lost_at, contained_at, stall_at, count_timeouts, count_error_fills,
               count_poisoned_fills, count_lost, cleanup_done);
    if (count_reads == 0) fail("no request was served");
    if ((lose_on || mode == "timeout") && (lost_socket < 0 || count_error_fills + count_lost == 0))
      fail("the lost socket changed nothing");
    if (lost_socket >= 0) begin
      $display("failed directory writes checked %0d, back-invalidations open at the loss %0d, ways looked up again %0d",
               count_failed_checked, count_victims_at_loss, count_way_retries);
      $display("walk %0d cycles from hold to done, %0d of them waiting for clean-ups, %0d lines cleaned",
               walk_end - walk_start, walk_waits, count_cleaned);
      // a set costs at most 12 cycles when the walk does not wait for a clean-up
      if (walk_end == 0 || walk_end - walk_start - walk_waits > 4096 * 12 + 12 * count_cleaned)
        fail("the clean-up walk took longer than its bound");
    end
    if (hot_walk && (walk_end == 0 || walk_end - walk_start > WALK_LIMIT))
      fail("the clean-up walk did not end under traffic");
    if (race_read && count_failed_checked == 0) fail("no failed read wrote the directory");
    if (race_victim && (count_victims_at_loss == 0 || count_way_retries == 0))
      fail("no back-invalidation open at the loss sent its waiter back");
    if (mode == "timeout" && (contained_at == 0 || count_timeouts == 0)) fail("the stalled socket never timed out");
    if (mode == "inject") begin
      $display("injected %0d corrected %0d", count_inject, count_ce);
      if (count_inject != phases || count_ce == 0) fail("an injected error was not written or never corrected");
    end
    if (mode == "scrub_starve") begin
      $display("MEASURED home_scrub_pass_cycles %0d of %0d", pass_end - sweep_start, 4096 * 16);
      $display("lookups offered in %0.3f of the cycles and taken in %0.3f of those, scrub sets ahead of a lookup %0d, scrub reads %0d",
               real'(count_lookup_offers) / real'(cycles_limit), real'(count_lookups) / real'(count_lookup_offers),
               count_scrub_ahead, count_scrub_reads);
      if (pass_end == 0 || pass_end - sweep_start > 4096 * 16 + 16)
        fail("a directory scrub pass did not end within 4,096 x 16 cycles");
      if (count_scrub_ahead == 0) fail("no scrub set went ahead of a waiting lookup");
      if (count_lookup_offers < cycles_limit / 4) fail("lookups were offered in fewer than a quarter of the cycles");
    end
    if (mode != "timeout" && contained_at != 0) fail("containment without a stall");
    if (silent_on) begin
      $display("lines left without a socket Evict %0d, reads from listed sockets %0d", count_silent,
               count_silent_reads);
      if (count_silent_reads == 0) fail("no socket read a line it was still listed for");
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
