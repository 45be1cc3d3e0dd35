`include "kmr_defs.vh"

module tb_slice;

  localparam int CLUSTERS = `KMR_CLUSTERS;
  localparam int CORES = `KMR_CORES;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int LINKS = `KMR_LINKS;
  localparam int SLICE_W = `KMR_SLICE_W;
  localparam int ENTRY_W = `KMR_TAG_W - `KMR_SLICE_W;
  localparam int BEAT_W = `KMR_BEAT_W;
  localparam int HDR_W = `KMR_LDAT_HDR_W;
  localparam int MAX_LINES = 64;
  localparam int SF_SET_W = `KMR_SF_SET_W;
  localparam int DIR_SET_W = `KMR_DIR_SET_W;
  localparam int SLICE = 2;
  localparam int SOCKET = 1;
  localparam longint BOUND = 4000;
  localparam longint HANG_CYCLES = 5 * BOUND;
  localparam longint PROGRESS_CYCLES = 50000;
  // link-down walk bound with one lost way (M = K = 1)
  localparam longint WALK_BOUND = 4096 + 2 + 32;

  localparam int CI = 0;
  localparam int CS = 1;
  localparam int CE = 2;
  localparam int CM = 3;

  localparam int RS = 0;
  localparam int RU = 1;
  localparam int WB = 2;
  localparam int EV = 3;

  localparam int LST_I = 0;
  localparam int LST_S = 1;
  localparam int LST_O = 2;

  // remote home transaction kinds
  localparam int HT_READ = 0;
  localparam int HT_WB = 1;
  localparam int HT_EVICT = 2;
  localparam int HT_SNOOP = 3;

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  // cluster side
  logic [CLUSTERS-1:0] req_valid;
  logic [CLUSTERS-1:0] req_ready;
  logic [CLUSTERS*`KMR_CREQ_W-1:0] req_msg;
  logic [CLUSTERS-1:0] rspu_valid;
  logic [CLUSTERS-1:0] rspu_ready;
  logic [CLUSTERS*`KMR_CRSPU_W-1:0] rspu_msg;
  logic [CLUSTERS-1:0] datu_valid;
  logic [CLUSTERS-1:0] datu_ready;
  logic [CLUSTERS*`KMR_CDATU_W-1:0] datu_msg;
  logic [CLUSTERS-1:0] snp_valid;
  logic [CLUSTERS-1:0] snp_ready;
  logic [CLUSTERS*`KMR_CSNP_W-1:0] snp_msg;
  logic [CLUSTERS-1:0] rspd_valid;
  logic [CLUSTERS-1:0] rspd_ready;
  logic [CLUSTERS*`KMR_CRSPD_W-1:0] rspd_msg;
  logic [CLUSTERS-1:0] datd_valid;
  logic [CLUSTERS-1:0] datd_ready;
  logic [CLUSTERS*`KMR_CDATD_W-1:0] datd_msg;
  logic [CLUSTERS-1:0] done_valid;
  logic [CLUSTERS*`KMR_REQID_W-1:0] done_reqid;

  // link side
  logic [LINKS-1:0] lreq_valid;
  logic [LINKS-1:0] lreq_ready;
  logic [LINKS*64-1:0] lreq_msg;
  logic lsnp_valid;
  logic lsnp_ready;
  logic [1:0] lsnp_link;
  logic [63:0] lsnp_msg;
  logic lrsp_valid;
  logic lrsp_ready;
  logic [1:0] lrsp_link;
  logic [63:0] lrsp_msg;
  logic ldat_valid;
  logic ldat_ready;
  logic [1:0] ldat_link;
  logic [HDR_W-1:0] ldat_hdr;
  logic [BEAT_W-1:0] ldat_beat;
  logic in_req_valid;
  logic in_req_ready;
  logic [1:0] in_req_link;
  logic [63:0] in_req_msg;
  logic in_snp_valid;
  logic in_snp_ready;
  logic [1:0] in_snp_link;
  logic [63:0] in_snp_msg;
  logic in_rsp_valid;
  logic in_rsp_ready;
  logic [1:0] in_rsp_link;
  logic [63:0] in_rsp_msg;
  logic in_dat_valid;
  logic in_dat_ready;
  logic [1:0] in_dat_link;
  logic [HDR_W-1:0] in_dat_hdr;
  logic [BEAT_W-1:0] in_dat_beat;

  // memory side
  logic mem_rd_valid;
  logic mem_rd_ready;
  logic [7:0] mem_rd_tag;
  logic [LINE_W-1:0] mem_rd_line;
  logic mem_wr_valid;
  logic mem_wr_ready;
  logic [7:0] mem_wr_tag;
  logic [LINE_W-1:0] mem_wr_line;
  logic [2*BEAT_W-1:0] mem_wr_data;
  logic [1:0] mem_wr_poison;
  logic rdata_valid;
  logic [7:0] rdata_tag;
  logic rdata_beat;
  logic [BEAT_W-1:0] rdata_data;
  logic wresp_valid;
  logic [7:0] wresp_tag;

  logic init_done;
  logic home_open;
  logic [CLUSTERS*`KMR_SF_ERR_W-1:0] err_sf_ce;
  logic [CLUSTERS*`KMR_SF_ERR_W-1:0] err_sf_ue;
  logic [CLUSTERS*SF_SET_W-1:0] err_sf_set;
  logic [`KMR_DIR_ERR_W-1:0] err_dir_ce;
  logic [`KMR_DIR_ERR_W-1:0] err_dir_ue;
  logic [LINE_W-1:0] err_dir_ce_line;
  logic [LINE_W-1:0] err_dir_ue_line;
  logic [`KMR_SLICE_ERR_W-1:0] err_protocol;
  logic [CLUSTERS-1:0] perf_lookup;
  logic [2:0] contain_link;
  logic err_timeout;
  logic [1:0] err_timeout_level;
  logic [1:0] err_timeout_link;
  logic [`KMR_CLUSTER_W-1:0] err_timeout_cluster;
  logic [`KMR_CORE_W-1:0] err_timeout_core;
  logic [CLUSTERS*CORES-1:0] contain_core;
  logic [LINE_W-1:0] err_timeout_line;
  logic err_lost;
  logic [LINE_W-1:0] err_lost_line;
  logic [2:0] cleanup_done;
  logic [2:0] link_down;
  logic inject_arm;
  logic inject_double_bit;
  logic [1:0] inject_cluster;
  logic [5:0] inject_bit;
  logic inject_done;

  kmr_slice dut (
      .clk(clk),
      .rst(rst),
      .slice_id(2'(SLICE)),
      .socket_id(2'(SOCKET)),
      .cfg_scrub_interval(24'd1024),
      .cfg_hold(16'd128),
      .cfg_timeout_snoop(24'd24576),
      .cfg_timeout_req(24'd32768),
      .cfg_timeout_core(24'd16384),
      .contain_core_mask('0),
      .cfg_inject_arm(inject_arm),
      .cfg_inject_target(1'b0),
      .cfg_inject_double(inject_double_bit),
      .cfg_inject_cluster(inject_cluster),
      .cfg_inject_bit(inject_bit),
      .link_up(3'b111),
      .link_down(link_down),
      .m_init_done(init_done),
      .m_home_open(home_open),
      .s_cl_req_valid(req_valid),
      .s_cl_req_ready(req_ready),
      .s_cl_req_msg(req_msg),
      .s_cl_rsp_valid(rspu_valid),
      .s_cl_rsp_ready(rspu_ready),
      .s_cl_rsp_msg(rspu_msg),
      .s_cl_dat_valid(datu_valid),
      .s_cl_dat_ready(datu_ready),
      .s_cl_dat_msg(datu_msg),
      .m_cl_snp_valid(snp_valid),
      .m_cl_snp_ready(snp_ready),
      .m_cl_snp_msg(snp_msg),
      .m_cl_rsp_valid(rspd_valid),
      .m_cl_rsp_ready(rspd_ready),
      .m_cl_rsp_msg(rspd_msg),
      .m_cl_dat_valid(datd_valid),
      .m_cl_dat_ready(datd_ready),
      .m_cl_dat_msg(datd_msg),
      .m_cl_done_valid(done_valid),
      .m_cl_done_reqid(done_reqid),
      .m_ln_req_valid(lreq_valid),
      .m_ln_req_ready(lreq_ready),
      .m_ln_req_msg(lreq_msg),
      .m_ln_snp_valid(lsnp_valid),
      .m_ln_snp_ready(lsnp_ready),
      .m_ln_snp_link(lsnp_link),
      .m_ln_snp_msg(lsnp_msg),
      .m_ln_rsp_valid(lrsp_valid),
      .m_ln_rsp_ready(lrsp_ready),
      .m_ln_rsp_link(lrsp_link),
      .m_ln_rsp_msg(lrsp_msg),
      .m_ln_dat_valid(ldat_valid),
      .m_ln_dat_ready(ldat_ready),
      .m_ln_dat_link(ldat_link),
      .m_ln_dat_hdr(ldat_hdr),
      .m_ln_dat_beat(ldat_beat),
      .s_ln_req_valid(in_req_valid),
      .s_ln_req_ready(in_req_ready),
      .s_ln_req_link(in_req_link),
      .s_ln_req_msg(in_req_msg),
      .s_ln_snp_valid(in_snp_valid),
      .s_ln_snp_ready(in_snp_ready),
      .s_ln_snp_link(in_snp_link),
      .s_ln_snp_msg(in_snp_msg),
      .s_ln_rsp_valid(in_rsp_valid),
      .s_ln_rsp_ready(in_rsp_ready),
      .s_ln_rsp_link(in_rsp_link),
      .s_ln_rsp_msg(in_rsp_msg),
      .s_ln_dat_valid(in_dat_valid),
      .s_ln_dat_ready(in_dat_ready),
      .s_ln_dat_link(in_dat_link),
      .s_ln_dat_hdr(in_dat_hdr),
      .s_ln_dat_beat(in_dat_beat),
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
      .s_mem_rdata_poison(1'b0),
      .s_mem_wresp_valid(wresp_valid),
      .s_mem_wresp_tag(wresp_tag),
      .s_mem_wresp_err(1'b0),
      .m_err_sf_ce(err_sf_ce),
      .m_err_sf_ue(err_sf_ue),
      .m_err_sf_set(err_sf_set),
      .m_err_dir_ce(err_dir_ce),
      .m_err_dir_ue(err_dir_ue),
      .m_err_dir_ce_line(err_dir_ce_line),
      .m_err_dir_ue_line(err_dir_ue_line),
      .m_err_protocol(err_protocol),
      .m_perf_lookup(perf_lookup),
      .m_contain_link(contain_link),
      .m_err_timeout(err_timeout),
      .m_err_timeout_level(err_timeout_level),
      .m_err_timeout_link(err_timeout_link),
      .m_err_timeout_cluster(err_timeout_cluster),
      .m_err_timeout_core(err_timeout_core),
      .m_contain_core(contain_core),
      .m_err_timeout_line(err_timeout_line),
      .m_err_poison_lost(err_lost),
      .m_err_poison_lost_line(err_lost_line),
      .m_cleanup_done(cleanup_done),
      .m_inject_done(inject_done)
  );

  // knobs
  int seed;
  logic [SF_SET_W-1:0] alias_set;
  logic [DIR_SET_W-1:0] dir_set;
  int dir_alias_count;
  int ops_total;
  int pool;
  int snoop_rate;
  int ready_rate;
  int remote_rate;
  int grant_s_rate;
  int stray_ok;
  int alias_count;
  int inject_period;
  int wb_delay;
  int home_wb_delay;
  int read_rate;
  int peer_rate;
  int local_evicts;
  int link_min;
  int link_max;
  int mem_min;
  int mem_read_max;
  int mem_write_max;
  string mode;
  longint cycle;
  int errors;
  int trace;

  task automatic fail(string text);
    errors++;
    $display("TEST FAILED at cycle %0d: %s", cycle, text);
    $fflush();
    if (errors > 5) $finish;
  endtask

  // lines of this slice, their home and their latest value
  logic [LINE_W-1:0] lines[MAX_LINES];
  int home_of[MAX_LINES];
  longint latest[MAX_LINES];
  // the line given out with ownership by the home, which the home may still be writing to memory
  longint handed[MAX_LINES];
  bit handed_valid[MAX_LINES];
  int line_of[logic [LINE_W-1:0]];
  longint version;

  function automatic logic [LINE_W-1:0] make_line(int home);
    logic [LINE_W-1:0] l;
    logic [1:0] slice;
    l = {$urandom, $urandom};
    l[39:38] = home[1:0];
    l[1:0] = 2'b00;
    slice = `KMR_SLICE_OF(l);
    l[1:0] = slice ^ 2'(SLICE);
    return l;
  endfunction

  // a line of the given home in one snoop filter set of this slice
  function automatic logic [LINE_W-1:0] make_alias_line(int home, logic [SF_SET_W-1:0] set);
    logic [LINE_W-1:0] l;
    l = {$urandom, $urandom};
    l[39:38] = home[1:0];
    l[SF_SET_W+1:2] = '0;
    l[SF_SET_W+1:2] = set ^ `KMR_SF_SET_OF(l);
    l[1:0] = 2'b00;
    l[1:0] = `KMR_SLICE_OF(l) ^ 2'(SLICE);
    return l;
  endfunction

  // a line of the given home in one directory set of this slice
  function automatic logic [LINE_W-1:0] make_dir_alias_line(int home, logic [DIR_SET_W-1:0] set);
    logic [LINE_W-1:0] l;
    l = {$urandom, $urandom};
    l[39:38] = home[1:0];
    l[DIR_SET_W+1:2] = '0;
    l[DIR_SET_W+1:2] = set ^ `KMR_DIR_SET_OF(l);
    l[1:0] = 2'b00;
    l[1:0] = `KMR_SLICE_OF(l) ^ 2'(SLICE);
    return l;
  endfunction

  function automatic logic [511:0] line_data(longint value);
    return {8{value}};
  endfunction

  function automatic bit is_own(int li);
    return home_of[li] == SOCKET;
  endfunction

  function automatic int link_of_home(int home);
    return (home - SOCKET - 1 + 8) % 4;
  endfunction

  // the remote home's entry tag of a line
  function automatic logic [7:0] home_tag(int li);
    return {2'(SLICE), 6'(li)};
  endfunction

  // core model
  typedef struct {
    bit active;
    int op;
    int line;
    int reqid;
    int phase;
    bit [1:0] beats;
    logic [511:0] data;
    bit cancel;
    bit filled;
    bit completed;
    bit late;
    bit forwarded;
    int fill_state;
    longint issued;
    bit done_early;
  } request_t;

  int state[CLUSTERS][CORES][MAX_LINES];
  longint value[CLUSTERS][CORES][MAX_LINES];
  request_t request[CLUSTERS][CORES];
  bit snoop_out[CLUSTERS][CORES][MAX_LINES];

  // a core that gives up a line as a given snoop of it comes, by Evict or, for a rogue core, silently
  int arm_cluster = -1;
  int arm_core;
  int arm_line;
  int arm_op;
  bit arm_rogue;
  int arm_fired;
  int protocol_expected;
  int protocol_seen;
  bit error_fill_expected[CLUSTERS][CORES];
  int error_fill_kept[CLUSTERS][CORES];
  bit evicted[CLUSTERS][CORES][MAX_LINES];
  bit injected_set[CLUSTERS][int];

  // races of a core's request with a home snoop of the same line
  int race_core;
  int race_cluster;
  bit race_seen[3];

  // the home snoop of the race line as the slice takes it, and reads that left ahead of it
  int race_line;
  longint race_snoop_cycle;
  bit race_open_at_snoop;
  int race_early;
  bit wb_crossed[MAX_LINES];
  int reqid_next[CLUSTERS];
  int ops_issued;
  int ops_done;
  longint last_end;
  bit hang_seen;
  int alias_held_most;

  // array errors armed through INJECT
  bit inject_pending;
  int inject_reports;
  int inject_fill_cluster;
  int inject_fill_core;
  longint idle_after[CLUSTERS][CORES];

  typedef struct {
    logic [`KMR_CREQ_W-1:0] msg;
    longint due;
  } req_item_t;
  typedef struct {
    logic [`KMR_CRSPU_W-1:0] msg;
    longint due;
    int core;
    bit stamped;
  } rsp_item_t;
  typedef struct {
    logic [`KMR_CDATU_W-1:0] msg;
    longint due;
  } dat_item_t;
  typedef struct {
    int core;
    int state;
    logic [511:0] data;
    longint due;
  } fwd_item_t;

  req_item_t req_q[CLUSTERS][$];
  rsp_item_t rsp_q[CLUSTERS][$];
  dat_item_t dat_q[CLUSTERS][$];
  fwd_item_t fwd_q[CLUSTERS][$];

  // RSP down on its way through the cluster port, which queues it apart from SNP
  typedef struct {
    logic [`KMR_CRSPD_W-1:0] msg;
    longint due;
    longint taken;
  } rspd_item_t;
  rspd_item_t rspd_q[CLUSTERS][$];
  int rspd_delay;

  // snoops that the port holds behind older RSP down to their core
  typedef struct {
    logic [`KMR_CSNP_W-1:0] msg;
    longint taken;
    int older;
    longint after;
  } snp_item_t;
  snp_item_t snp_q[CLUSTERS][$];
  int rspd_taken[CLUSTERS][CORES];
  int rspd_given[CLUSTERS][CORES];

  // event counts
  int count_snoop[8];
  int count_forward;
  int count_bridge_fill;
  int count_dataless;
  int count_wbgo;
  int count_comp;
  int count_mem_read;
  int count_mem_write;
  int count_link_req[4];
  int count_link_msgs;
  int count_remote_snoop;
  int count_cancel;
  int count_stray;
  int count_bcast_stray;
  int count_evict_snoop;
  int count_sf_ue;
  int count_injected;
  int count_window[3];
  int snoop_seen[CLUSTERS][MAX_LINES];
  int count_comp_crossed;
  int count_comp_held;
  longint worst_latency;

  // home store loop
  bit home_loop_on;
  bit peer_release;
  longint loop_start;
  longint peer_due[LINKS];
  int loop_fills;
  int loop_grants;
  longint worst_unique;
  int worst_unique_cluster;
  int worst_unique_core;
  longint worst_unique_sent;

  // memory of this socket's home lines
  typedef struct {
    longint due;
    logic [7:0] tag;
    bit beat;
    logic [BEAT_W-1:0] data;
  } rdata_item_t;
  typedef struct {
    longint due;
    logic [7:0] tag;
    int line;
  } wresp_item_t;

  logic [511:0] memory[MAX_LINES];
  int write_open[MAX_LINES];
  bit read_tag_open[256];
  bit write_tag_open[256];
  rdata_item_t rdata_q[$];
  wresp_item_t wresp_q[$];

  // remote homes of the other sockets' lines
  typedef struct {
    int kind;
    int op;
    int link;
    logic [7:0] src_tag;
    longint due;
  } home_item_t;
  typedef struct {
    bit active;
    int kind;
    int op;
    int link;
    int granted;
    bit [1:0] beats;
    bit with_data;
    bit cancel;
    logic [511:0] data;
  } home_txn_t;
  typedef struct {
    longint due;
    logic [1:0] link;
    logic [63:0] msg;
  } link_msg_t;
  typedef struct {
    longint due;
    logic [1:0] link;
    logic [HDR_W-1:0] hdr;
    logic [BEAT_W-1:0] beat;
  } link_beat_t;

  longint remote_memory[MAX_LINES];
  int socket_state[MAX_LINES];
  home_item_t home_q[MAX_LINES][$];
  home_txn_t home_txn[MAX_LINES];
  link_msg_t in_snp_q[$];
  link_msg_t in_rsp_q[$];
  link_beat_t in_dat_q[$];
  longint wire_due[3];

  // other sockets as requesters of this socket's lines, each named by the link that reaches it
  typedef struct {
    bit active;
    int op;
    longint issued;
    bit [1:0] beats;
    logic [511:0] data;
    bit cancel;
    bit late;
  } peer_request_t;

  int peer_state[LINKS][MAX_LINES];
  bit peer_dirty[LINKS][MAX_LINES];
  longint peer_value[LINKS][MAX_LINES];
  peer_request_t peer_request[LINKS][MAX_LINES];
  link_msg_t in_req_q[$];
  int peer_ops;
  int peer_open;
  int count_peer_req[4];
  int count_peer_snoop[LINKS][3];
  int count_peer_miss;
  int count_peer_cancel;
  int count_back_inval;
  int count_evict_miss;
  int count_listed_read;
  bit last_snoop_hit[MAX_LINES];
  bit last_snoop_data[MAX_LINES];

  // a link keeps each channel in order, so a message never arrives before an earlier one
  function automatic longint link_arrival(int link);
    longint due;
    due = cycle + $urandom_range(link_max, link_min);
    if (due < wire_due[link]) due = wire_due[link];
    wire_due[link] = due;
    return due;
  endfunction

  function automatic int holders_of(int li, output int exclusive, output int shared);
    exclusive = 0;
    shared = 0;
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int k = 0; k < CORES; k++) begin
        if (state[c][k][li] == CE || state[c][k][li] == CM) exclusive++;
        if (state[c][k][li] == CS) shared++;
      end
    end
    return exclusive + shared;
  endfunction

  // single writer, multiple readers, and a remote line covered by its home's grant
  task automatic check_lines();
    int exclusive;
    int shared;
    int total;
    for (int li = 0; li < pool; li++) begin
      total = holders_of(li, exclusive, shared);
      if (is_own(li)) begin
        for (int link = 0; link < LINKS; link++) begin
          if (peer_state[link][li] == LST_O) exclusive++;
          if (peer_state[link][li] == LST_S) shared++;
        end
      end
      if (exclusive > 1 || exclusive == 1 && shared > 0)
        fail($sformatf("line %0d: %0d exclusive and %0d shared holders, other sockets included", li,
                       exclusive, shared));
      if (!is_own(li) && exclusive > 0 && socket_state[li] != LST_O)
        fail($sformatf("line %0d held E or M while its home lists the socket as %0d", li,
                       socket_state[li]));
      if (!is_own(li) && total > 0 && socket_state[li] == LST_I)
        fail($sformatf("line %0d cached while its home lists the socket as I", li));
    end
  endtask

  // every request gets its completion within the bound
  task automatic check_bound();
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int k = 0; k < CORES; k++) begin
        if (request[c][k].active && !request[c][k].completed && !request[c][k].late
            && cycle - request[c][k].issued > BOUND) begin
          request[c][k].late = 1;
          fail($sformatf("request of core %0d.%0d (op %0d line %0d) without completion after %0d cycles",
                         c, k, request[c][k].op, request[c][k].line, BOUND));
        end
      end
    end
    for (int link = 0; link < LINKS; link++) begin
      for (int li = 0; li < pool; li++) begin
        if (peer_request[link][li].active && !peer_request[link][li].late
            && cycle - peer_request[link][li].issued > BOUND) begin
          peer_request[link][li].late = 1;
          fail($sformatf("request op %0d of the socket on link %0d for line %0d without completion after %0d cycles",
                         peer_request[link][li].op, link, li, BOUND));
        end
      end
    end
  endtask

  // the most lines of the aliasing set that one cluster holds at once
  task automatic count_alias_held();
    int held;
    bit cached;
    for (int c = 0; c < CLUSTERS; c++) begin
      held = 0;
      for (int li = 3; li < 3 + alias_count; li++) begin
        cached = 0;
        for (int k = 0; k < CORES; k++) if (state[c][k][li] != CI) cached = 1;
        held += int'(cached);
      end
      if (held > alias_held_most) alias_held_most = held;
    end
  endtask

  task automatic completed(int c, int k);
    longint latency;
    latency = cycle - request[c][k].issued;
    request[c][k].completed = 1;
    if (latency > worst_latency) worst_latency = latency;
    if (request[c][k].op == RU && latency > worst_unique) begin
      worst_unique = latency;
      worst_unique_cluster = c;
      worst_unique_core = k;
      worst_unique_sent = request[c][k].issued;
    end
  endtask

  // a core sends a request
  task automatic issue(int c, int k, int op, int li);
    logic [`KMR_CREQ_W-1:0] msg;
    request[c][k] = '{default: 0};
    request[c][k].active = 1;
    request[c][k].op = op;
    request[c][k].line = li;
    request[c][k].reqid = k + 8 * reqid_next[c];
    request[c][k].issued = cycle;
    request[c][k].fill_state = -1;
    reqid_next[c] = (reqid_next[c] + 1) % 8;
    msg = '0;
    msg[`KMR_CREQ_LINE] = lines[li];
    msg[`KMR_CREQ_REQID] = 6'(request[c][k].reqid);
    msg[`KMR_CREQ_CORE] = 3'(k);
    msg[`KMR_CREQ_OP] = 2'(op);
    req_q[c].push_back('{msg, cycle});
    ops_issued++;

    // the core gives the line up as it sends the Evict
    evicted[c][k][li] = op == EV;
    if (op == EV) state[c][k][li] = CI;
    if (trace) $display("%0d ISSUE %0d.%0d op %0d line %0d id %0d", cycle, c, k, op, li,
                        request[c][k].reqid);
  endtask

  // a core stores into a line it holds in E or M
  task automatic store(int c, int k, int li);
    if (state[c][k][li] != CE && state[c][k][li] != CM)
      fail($sformatf("core %0d.%0d stores to line %0d in state %0d", c, k, li, state[c][k][li]));
    state[c][k][li] = CM;
    version++;
    value[c][k][li] = version;
    latest[li] = version;
  endtask

  task automatic start_operation(int c, int k);
    int li;
    int op;
    li = $urandom_range(pool - 1);

    // a read-mostly mix keeps shared copies, so that one cluster can fill a set
    if (read_rate > 0 && state[c][k][li] == CI) begin
      issue(c, k, ($urandom_range(99) < read_rate) ? RS : RU, li);
      return;
    end
    if (read_rate > 0 && state[c][k][li] == CS && $urandom_range(99) < read_rate) return;

    case (state[c][k][li])
      CI: op = ($urandom_range(1)) ? RU : RS;
      CS: op = (local_evicts && $urandom_range(2) == 0) ? EV : RU;
      CE: begin
        if (!local_evicts || $urandom_range(1)) begin
          store(c, k, li);
          return;
        end
        op = EV;
      end
      default: begin
        if ($urandom_range(1)) begin
          store(c, k, li);
          return;
        end
        op = WB;
      end
    endcase
    issue(c, k, op, li);
  endtask

  function automatic int core_of_reqid(int c, int reqid);
    for (int k = 0; k < CORES; k++) begin
      if (request[c][k].active && request[c][k].reqid == reqid) return k;
    end
    return -1;
  endfunction

  task automatic send_rsp(int c, int op, int id, int k, int st, bit dirty, bit cancel, bit hit,
                          int delay);
    logic [`KMR_CRSPU_W-1:0] msg;
    msg = '0;
    msg[`KMR_CRSPU_ID] = 9'(id);
    msg[`KMR_CRSPU_CORE] = 3'(k);
    msg[`KMR_CRSPU_STATE] = 2'(st);
    msg[`KMR_CRSPU_DIRTY] = dirty;
    msg[`KMR_CRSPU_CANCEL] = cancel;
    msg[`KMR_CRSPU_OP] = 3'(op);
    msg[`KMR_CRSPU_HIT] = hit;
    rsp_q[c].push_back('{msg, cycle + delay, k, 0});
  endtask

  task automatic send_data(int c, int id, bit wb, logic [511:0] data, int delay);
    logic [`KMR_CDATU_W-1:0] msg;
    for (int beat = 0; beat < 2; beat++) begin
      msg = '0;
      msg[`KMR_CDATU_DATA] = data[beat*256+:256];
      msg[`KMR_CDATU_BEAT] = 1'(beat);
      msg[`KMR_CDATU_ID] = 9'(id);
      msg[`KMR_CDATU_WB] = wb;
      dat_q[c].push_back('{msg, cycle + delay});
    end
  endtask

  // a read completes with its line, from the bridge or forwarded inside the cluster
  task automatic fill_done(int c, int k, int st, logic [511:0] data, bit error, bit forwarded);
    int li;
    li = request[c][k].line;
    if (trace) $display("%0d FILL %0d.%0d state %0d line %0d err %0d fwd %0d", cycle, c, k, st,
                        li, error, forwarded);
    if (!request[c][k].active || request[c][k].op > RU)
      fail($sformatf("core %0d.%0d filled without a read", c, k));
    if (request[c][k].filled) fail($sformatf("core %0d.%0d filled twice", c, k));
    request[c][k].filled = 1;
    request[c][k].forwarded = forwarded;
    if (c == inject_fill_cluster && k == inject_fill_core) begin
      inject_pending = 1;
      inject_fill_core = -1;
    end
    request[c][k].fill_state = st;
    completed(c, k);
    if (home_loop_on) loop_fills++;
    // An error fill grants no state and takes none, so a core that held the line in S keeps it.
    if (error) begin
      if (!error_fill_expected[c][k])
        fail($sformatf("error fill to core %0d.%0d line %0d", c, k, li));
      if (st != CI) fail($sformatf("error fill to core %0d.%0d in state %0d", c, k, st));
      error_fill_expected[c][k] = 0;
      error_fill_kept[c][k] = state[c][k][li];
    end else begin
      if (data !== line_data(latest[li]))
        fail($sformatf("core %0d.%0d line %0d read %0h, latest %0h", c, k, li, data[63:0],
                       latest[li]));
      if (request[c][k].op == RU && !(st == CE || st == CM))
        fail($sformatf("core %0d.%0d ReadUnique filled in %0d", c, k, st));
      if (st == CI) fail($sformatf("core %0d.%0d filled in I without an error", c, k));
      state[c][k][li] = st;
      value[c][k][li] = data[63:0];
      if (!forwarded && (st == CE || st == CM)) begin
        handed[li] = latest[li];
        handed_valid[li] = 1;
      end
    end
    send_rsp(c, `KMR_OP_COMP_ACK, request[c][k].reqid, k, 0, 0, 0, 0, $urandom_range(2, 1));
    request[c][k].phase = 2;
  endtask

  // a snoop may still find a core that has sent Evict of the line and not asked for it again
  function automatic bit evicting(int c, int k, int li);
    return evicted[c][k][li] && state[c][k][li] == CI;
  endfunction

  // The cluster port marks a snoop answer of a core whose Evict it has taken and not yet seen done.
  function automatic logic [`KMR_CRSPU_W-1:0] port_stamped(int c, logic [`KMR_CRSPU_W-1:0] msg);
    int k;
    if (msg[`KMR_CRSPU_OP] > `KMR_OP_SNP_RESP_FWDED) return msg;
    k = msg[`KMR_CRSPU_CORE];
    msg[`KMR_CRSPU_EVICTING] = request[c][k].active && request[c][k].op == EV
        && !request[c][k].done_early;
    return msg;
  endfunction

  function automatic bit evict_comp_queued(int c, int k);
    if (!request[c][k].active || request[c][k].op != EV) return 0;
    foreach (rspd_q[c][i])
      if (rspd_q[c][i].msg[`KMR_CRSPD_CORE] == k
          && rspd_q[c][i].msg[`KMR_CRSPD_REQID] == 6'(request[c][k].reqid))
        return 1;
    return 0;
  endfunction

  // the port's order: a snoop follows every RSP down to its core taken in an earlier cycle
  function automatic bit snoop_held(int c, int i);
    int k;
    k = snp_q[c][i].msg[`KMR_CSNP_CORE];
    if (snp_q[c][i].after > cycle) return 1;
    for (int j = 0; j < i; j++) if (snp_q[c][j].msg[`KMR_CSNP_CORE] == k) return 1;
    foreach (rspd_q[c][j])
      if (rspd_q[c][j].msg[`KMR_CRSPD_CORE] == k && rspd_q[c][j].taken < snp_q[c][i].taken)
        return 1;
    return 0;
  endfunction

  task automatic snoop_taken(int c, logic [`KMR_CSNP_W-1:0] msg);
    int k;
    longint after;
    k = msg[`KMR_CSNP_CORE];
    after = 0;

    // an armed core gives the line up as the snoop comes, which then reaches it a cycle later
    if (c == arm_cluster && k == arm_core && msg[`KMR_CSNP_LINE] == lines[arm_line]
        && msg[`KMR_CSNP_OP] == arm_op) begin
      arm_cluster = -1;
      if (arm_rogue) begin
        state[c][k][arm_line] = CI;
        evicted[c][k][arm_line] = 0;
      end else begin
        issue(c, k, EV, arm_line);
      end
      arm_fired++;
      after = cycle + 1;
    end
    snp_q[c].push_back('{msg, cycle, rspd_taken[c][k], after});
    if (!snoop_held(c, snp_q[c].size() - 1)) begin
      snoop_delivered(c, snp_q[c].pop_back());
    end else begin
      if (trace) $display("%0d SNP %0d.%0d held behind RSP down", cycle, c, k);
      if (evict_comp_queued(c, k)) count_comp_held++;
    end
  endtask

  task automatic snoop_delivered(int c, snp_item_t item);
    int k;
    k = item.msg[`KMR_CSNP_CORE];
    if (rspd_given[c][k] < item.older)
      fail($sformatf("snoop reached core %0d.%0d ahead of an older RSP down (%0d of %0d delivered)",
                     c, k, rspd_given[c][k], item.older));
    snoop_arrives(c, item.msg);
  endtask

  task automatic snoops_released();
    for (int c = 0; c < CLUSTERS; c++) begin
      int i;
      i = 0;
      while (i < snp_q[c].size()) begin
        if (snoop_held(c, i)) begin
          i++;
        end else begin
          snp_item_t item;
          item = snp_q[c][i];
          snp_q[c].delete(i);
          snoop_delivered(c, item);
        end
      end
    end
  endtask

  // a snoop arrives at a core
  task automatic snoop_arrives(int c, logic [`KMR_CSNP_W-1:0] msg);
    int k;
    int li;
    int op;
    int st;
    int snpid;
    int rk;
    int delay;
    logic [511:0] data;
    k = msg[`KMR_CSNP_CORE];
    op = msg[`KMR_CSNP_OP];
    snpid = msg[`KMR_CSNP_SNPID];
    rk = msg[`KMR_CSNP_REQ_CORE];
    if (!line_of.exists(msg[`KMR_CSNP_LINE])) begin
      fail($sformatf("snoop for an unknown line %0h", msg[`KMR_CSNP_LINE]));
      return;
    end
    li = line_of[msg[`KMR_CSNP_LINE]];
    if (trace) $display("%0d SNP %0d.%0d op %0d line %0d id %0d state %0d for %0d", cycle, c, k,
                        op, li, snpid, state[c][k][li], rk);
    if (op > 4) begin
      fail($sformatf("snoop opcode %0d", op));
      return;
    end
    count_snoop[op]++;
    snoop_seen[c][li]++;
    if (request[c][k].active && request[c][k].op == EV && request[c][k].line == li
        && evict_comp_queued(c, k))
      count_comp_crossed++;
    if (snpid[6:0] >= `KMR_LTT_REQ_ENTRIES + `KMR_LTT_SNP_ENTRIES) count_evict_snoop++;
    if (snpid[8:7] != SLICE) fail("snoop id of another slice");
    if (snoop_out[c][k][li]) fail($sformatf("second snoop for line %0d at core %0d.%0d", li, c, k));
    if (request[c][k].active && request[c][k].line == li && request[c][k].filled
        && request[c][k].phase == 2)
      fail($sformatf("snoop overtook the CompAck of core %0d.%0d", c, k));
    st = state[c][k][li];
    data = line_data(value[c][k][li]);
    delay = $urandom_range(4, 1);
    if (st == CI && evicting(c, k, li)) begin
      count_evict_miss++;
    end else if (st == CI && op == `KMR_OP_SNP_INV
                 && injected_set[c].exists(`KMR_SF_SET_OF(lines[li]))) begin
      count_bcast_stray++;
    end else if (st == CI && arm_rogue) begin
      arm_rogue = 0;
    end else if (st == CI) begin
      count_stray++;
      if (!stray_ok)
        fail($sformatf("snoop %0d to core %0d.%0d that does not hold line %0d", op, c, k, li));
    end

    // a core without the line answers every snoop as a miss
    if (st == CI) begin
      send_rsp(c, `KMR_OP_SNP_RESP, snpid, k, CI, 0, 0, 0, delay);
      snoop_out[c][k][li] = 1;
      return;
    end
    case (op)
      `KMR_OP_SNP_FWD_SHARED, `KMR_OP_SNP_FWD_UNIQUE: begin
        int given;
        if (op == `KMR_OP_SNP_FWD_SHARED) begin
          given = (st == CM) ? CM : CS;
          state[c][k][li] = (st == CM) ? CI : CS;
        end else begin
          given = (st == CM) ? CM : CE;
          state[c][k][li] = CI;
        end
        if (msg[`KMR_CSNP_REQID] != 6'(request[c][rk].reqid))
          fail($sformatf("forward to core %0d.%0d names request id %0d", c, rk,
                         msg[`KMR_CSNP_REQID]));
        if (request[c][rk].active && request[c][rk].line == li && st != CI)
          fwd_q[c].push_back('{rk, given, data, cycle + delay + 1});
        else if (st != CI) fail("forward to a core without a read");
        send_rsp(c, st == CI ? `KMR_OP_SNP_RESP : `KMR_OP_SNP_RESP_FWDED, snpid, k,
                 state[c][k][li], 0, 0, st != CI, delay);
        count_forward++;
      end
      `KMR_OP_SNP_SHARED, `KMR_OP_SNP_UNIQUE: begin
        state[c][k][li] = (op == `KMR_OP_SNP_SHARED && st != CM && st != CI) ? CS : CI;
        if (st == CI) begin
          send_rsp(c, `KMR_OP_SNP_RESP, snpid, k, CI, 0, 0, 0, delay);
        end else begin
          send_rsp(c, `KMR_OP_SNP_RESP_DATA, snpid, k, state[c][k][li], st == CM, 0, 1, delay);
          send_data(c, snpid, 0, data, delay + $urandom_range(2));
        end
      end
      default: begin
        state[c][k][li] = CI;
        if (st == CM) begin
          send_rsp(c, `KMR_OP_SNP_RESP_DATA, snpid, k, CI, 1, 0, 1, delay);
          send_data(c, snpid, 0, data, delay + $urandom_range(2));
        end else begin
          send_rsp(c, `KMR_OP_SNP_RESP, snpid, k, CI, 0, 0, st != CI, delay);
        end
      end
    endcase
    if (request[c][k].active && request[c][k].op == WB && request[c][k].line == li
        && state[c][k][li] == CI)
      request[c][k].cancel = 1;
    snoop_out[c][k][li] = 1;
  endtask

  // completions and fills from the bridge
  task automatic completion(int c, logic [`KMR_CRSPD_W-1:0] msg);
    int k;
    int li;
    k = core_of_reqid(c, msg[`KMR_CRSPD_REQID]);
    if (k < 0 || k != msg[`KMR_CRSPD_CORE]) begin
      fail($sformatf("completion for no request, port %0d id %0d", c, msg[`KMR_CRSPD_REQID]));
      return;
    end
    li = request[c][k].line;
    if (trace) $display("%0d RSPD %0d.%0d op %0d state %0d err %0d line %0d", cycle, c, k,
                        msg[`KMR_CRSPD_OP], msg[`KMR_CRSPD_STATE], msg[`KMR_CRSPD_ERR], li);
    if (msg[`KMR_CRSPD_ERR]) fail($sformatf("error completion to core %0d.%0d", c, k));
    if (msg[`KMR_CRSPD_OP] == `KMR_OP_WB_GO) begin
      if (request[c][k].op != WB || request[c][k].phase != 0) fail("WbGo without a WriteBack");
      completed(c, k);
      count_wbgo++;
      if (request[c][k].cancel || state[c][k][li] != CM) begin
        send_rsp(c, `KMR_OP_WB_DATA, request[c][k].reqid, k, 0, 0, 1, 0,
                 1 + $urandom_range(wb_delay));
        count_cancel++;
      end else begin
        int late;
        late = $urandom_range(wb_delay);
        send_rsp(c, `KMR_OP_WB_DATA, request[c][k].reqid, k, 0, 0, 0, 0, 1 + late);
        send_data(c, request[c][k].reqid, 1, line_data(value[c][k][li]), late + $urandom_range(3));
      end
      state[c][k][li] = CI;
      request[c][k].phase = 2;
    end else if (msg[`KMR_CRSPD_OP] != `KMR_OP_COMP) begin
      fail($sformatf("RSP down opcode %0d", msg[`KMR_CRSPD_OP]));
    end else if (request[c][k].op == EV) begin
      if (msg[`KMR_CRSPD_STATE] != CI) fail("Comp of an Evict with a state");
      completed(c, k);
      count_comp++;
      state[c][k][li] = CI;
      request[c][k].phase = 3;
      if (request[c][k].done_early) done_arrives(c, request[c][k].reqid);
    end else if (request[c][k].op == RU) begin
      if (msg[`KMR_CRSPD_STATE] != CE || state[c][k][li] != CS)
        fail($sformatf("dataless Comp in %0d to core %0d.%0d in %0d", msg[`KMR_CRSPD_STATE], c,
                       k, state[c][k][li]));
      count_dataless++;
      fill_done(c, k, CE, line_data(value[c][k][li]), 0, 0);
    end else begin
      fail("Comp for a ReadShared or WriteBack");
    end
  endtask

  task automatic fill_beat(int c, logic [`KMR_CDATD_W-1:0] msg);
    int k;
    int beat;
    k = core_of_reqid(c, msg[`KMR_CDATD_REQID]);
    if (k < 0 || k != msg[`KMR_CDATD_CORE]) begin
      fail($sformatf("fill for no request, port %0d id %0d", c, msg[`KMR_CDATD_REQID]));
      return;
    end
    beat = msg[`KMR_CDATD_BEAT];
    if (beat == 1 && !request[c][k].beats[0]) fail("fill beat 1 before beat 0");
    if (request[c][k].beats[beat]) fail("fill beat twice");
    if (msg[`KMR_CDATD_POISON] != (error_fill_expected[c][k] && msg[`KMR_CDATD_ERR]))
      fail($sformatf("fill beat to core %0d.%0d with poison %0d and error %0d", c, k,
                     msg[`KMR_CDATD_POISON], msg[`KMR_CDATD_ERR]));
    request[c][k].beats[beat] = 1;
    request[c][k].data[beat*256+:256] = msg[`KMR_CDATD_DATA];
    if (request[c][k].beats == 2'b11) begin
      count_bridge_fill++;
      fill_done(c, k, msg[`KMR_CDATD_STATE], request[c][k].data, msg[`KMR_CDATD_ERR], 0);
    end
  endtask

  // WbData header and beats of a core's WriteBack still queued toward the bridge. Answers of the
  // same core to snoops of other lines are not counted.
  function automatic bit wbdata_pending(int c, int k, output int headers, output int beats);
    headers = 0;
    beats = 0;
    foreach (rsp_q[c][i])
      if (rsp_q[c][i].core == k && rsp_q[c][i].msg[`KMR_CRSPU_OP] == `KMR_OP_WB_DATA
          && rsp_q[c][i].msg[`KMR_CRSPU_ID] == 9'(request[c][k].reqid))
        headers++;
    foreach (dat_q[c][i])
      if (dat_q[c][i].msg[`KMR_CDATU_WB] && dat_q[c][i].msg[`KMR_CDATU_ID] == 9'(request[c][k].reqid))
        beats++;
    return headers + beats != 0;
  endfunction

  // the request has ended at the port, and its id may be used again
  task automatic done_arrives(int c, int reqid);
    int k;
    k = core_of_reqid(c, reqid);
    if (k < 0) begin
      fail($sformatf("done for no request, port %0d id %0d", c, reqid));
      return;
    end
    if (request[c][k].op == EV && request[c][k].phase == 0) begin
      request[c][k].done_early = 1;
      return;
    end
    if (request[c][k].phase != 3) begin
      int headers;
      int beats;
      void'(wbdata_pending(c, k, headers, beats));
      fail($sformatf("done before the last message of core %0d.%0d (op %0d phase %0d, %0d WbData header and %0d beats not yet taken)",
                     c, k, request[c][k].op, request[c][k].phase, headers, beats));
    end
    if (trace) $display("%0d DONE %0d.%0d", cycle, c, k);
    request[c][k].active = 0;
    ops_done++;
    last_end = cycle;
    idle_after[c][k] = cycle + $urandom_range(6);
  endtask

  // memory
  task automatic memory_read(logic [7:0] tag, logic [LINE_W-1:0] line);
    int li;
    longint due;
    if (!line_of.exists(line) || !is_own(line_of[line])) begin
      fail($sformatf("memory read of line %0h, not one of this socket's lines", line));
      return;
    end
    li = line_of[line];
    count_mem_read++;
    if (trace) $display("%0d MEM READ line %0d tag %0h", cycle, li, tag);
    if (read_tag_open[tag]) fail($sformatf("second memory read on tag %0h", tag));
    if (write_open[li] != 0) fail($sformatf("memory read of line %0d before its write response", li));
    read_tag_open[tag] = 1;
    due = cycle + $urandom_range(mem_read_max, mem_min);
    rdata_q.push_back('{due, tag, 0, memory[li][255:0]});
    rdata_q.push_back('{due + $urandom_range(2), tag, 1, memory[li][511:256]});
  endtask

  task automatic memory_write(logic [7:0] tag, logic [LINE_W-1:0] line, logic [511:0] data,
                              logic [1:0] poison);
    int li;
    if (!line_of.exists(line) || !is_own(line_of[line])) begin
      fail($sformatf("memory write of line %0h, not one of this socket's lines", line));
      return;
    end
    li = line_of[line];
    count_mem_write++;
    if (trace) $display("%0d MEM WRITE line %0d tag %0h value %0h", cycle, li, tag, data[63:0]);
    if (write_tag_open[tag]) fail($sformatf("second memory write on tag %0h", tag));
    if (poison != 0) fail($sformatf("poisoned memory write of line %0d", li));
    // The home writes snooped dirty data to memory and gives the line to its requester in either
    // order, so the new owner may already have stored to it.
    if (data !== line_data(latest[li]) && !(handed_valid[li] && data === line_data(handed[li])))
      fail($sformatf("memory write of line %0d with %0h, latest %0h", li, data[63:0], latest[li]));
    handed_valid[li] = 0;
    write_tag_open[tag] = 1;
    write_open[li]++;
    memory[li] = data;
    wresp_q.push_back('{cycle + $urandom_range(mem_write_max, mem_min), tag, li});
  endtask

  // remote homes: one transaction per line at a time, in arrival order
  bit home_fail[MAX_LINES];

  task automatic home_send_data(int li, int link, logic [7:0] tag, int st, bit error);
    logic [HDR_W-1:0] hdr;
    logic [511:0] data;
    longint due;
    data = line_data(remote_memory[li]);
    due = link_arrival(link);
    for (int beat = 0; beat < 2; beat++) begin
      hdr = '0;
      hdr[`KMR_LDAT_TAG] = tag;
      hdr[`KMR_LDAT_SRC_TAG] = home_tag(li);
      hdr[`KMR_LDAT_OP] = `KMR_LOP_DATA;
      hdr[`KMR_LDAT_STATE] = 2'(st);
      hdr[`KMR_LDAT_BEAT] = 1'(beat);
      hdr[`KMR_LDAT_ERR] = error;
      hdr[`KMR_LDAT_POISON] = error;
      in_dat_q.push_back('{due, 2'(link), hdr, data[beat*256+:256]});
    end
  endtask

  task automatic home_start(int li);
    home_item_t item;
    logic [63:0] msg;
    item = home_q[li].pop_front();
    home_txn[li] = '{default: 0};
    home_txn[li].active = 1;
    home_txn[li].kind = item.kind;
    home_txn[li].op = item.op;
    home_txn[li].link = item.link;
    if (trace) $display("%0d HOME START line %0d kind %0d op %0d socket %0d", cycle, li, item.kind,
                        item.op, socket_state[li]);

    // a failed read grants nothing and leaves the home's entry as it was
    if (item.kind == HT_READ && home_fail[li]) begin
      home_fail[li] = 0;
      home_send_data(li, item.link, item.src_tag, LST_I, 1'b1);
      return;
    end

    case (item.kind)
      HT_READ: begin
        // A socket whose last copy left without a socket Evict is still listed. The home drops it
        // from the entry and serves the read from memory, which must then be current.
        if (item.op == `KMR_LOP_RD_SHARED && socket_state[li] != LST_I
            || item.op == `KMR_LOP_RD_UNIQUE && socket_state[li] == LST_O) begin
          int exclusive;
          int shared;
          if (holders_of(li, exclusive, shared) != 0
              && (item.op == `KMR_LOP_RD_SHARED || exclusive != 0))
            fail($sformatf("read op %0d of line %0d from a socket listed as %0d that still holds it",
                           item.op, li, socket_state[li]));
          if (remote_memory[li] != latest[li])
            fail($sformatf("read of line %0d from the listed socket while memory is stale", li));
          count_listed_read++;
          socket_state[li] = LST_I;
        end
        home_txn[li].granted = (item.op == `KMR_LOP_RD_SHARED
                                && $urandom_range(99) < grant_s_rate) ? LST_S : LST_O;
        socket_state[li] = home_txn[li].granted;
        home_send_data(li, item.link, item.src_tag, home_txn[li].granted, 1'b0);
      end
      HT_WB: begin
        msg = '0;
        msg[`KMR_LMSG_LINE] = lines[li];
        msg[`KMR_LMSG_TAG] = item.src_tag;
        msg[`KMR_LMSG_SRC_TAG] = home_tag(li);
        msg[`KMR_LMSG_OP] = `KMR_LOP_WB_GO;
        in_rsp_q.push_back('{link_arrival(item.link), 2'(item.link), msg});
      end
      HT_EVICT: begin
        int exclusive;
        int shared;
        if (holders_of(li, exclusive, shared) != 0)
          fail($sformatf("Evict of line %0d reached its home while %0d cores hold it", li,
                         exclusive + shared));
        socket_state[li] = LST_I;
        home_txn[li].active = 0;
      end
      default: begin
        msg = '0;
        msg[`KMR_LMSG_LINE] = lines[li];
        msg[`KMR_LMSG_SRC_TAG] = home_tag(li);
        msg[`KMR_LMSG_OP] = 4'(item.op);
        in_snp_q.push_back('{link_arrival(item.link), 2'(item.link), msg});
        count_remote_snoop++;
      end
    endcase
  endtask

  task automatic home_snoop_end(int li, int kept, bit with_data, logic [511:0] data);
    int exclusive;
    int shared;
    int total;
    total = holders_of(li, exclusive, shared);
    if (trace) $display("%0d HOME SNOOP END line %0d op %0d kept %0d data %0d", cycle, li,
                        home_txn[li].op, kept, with_data);
    if (home_txn[li].op != `KMR_LOP_SNP_SHARED && total != 0)
      fail($sformatf("line %0d still cached after SnpUnique or SnpInv", li));
    if (exclusive != 0) fail($sformatf("line %0d held E or M after a home snoop", li));
    if (kept == LST_S && home_txn[li].op != `KMR_LOP_SNP_SHARED)
      fail("socket kept S after an invalidation");
    if (kept == LST_I && total != 0) fail($sformatf("line %0d answered I while cached", li));
    if (with_data) begin
      if (data !== line_data(latest[li]))
        fail($sformatf("SnpRespData of line %0d with %0h, latest %0h", li, data[63:0],
                       latest[li]));
      remote_memory[li] = latest[li];
    end else if (remote_memory[li] != latest[li]) begin
      fail($sformatf("line %0d: snoop answered without its dirty data", li));
    end
    socket_state[li] = kept;
    home_txn[li].active = 0;
  endtask

  task automatic home_step();
    for (int li = 0; li < pool; li++) begin
      if (!is_own(li) && !home_txn[li].active && home_q[li].size() > 0
          && home_q[li][0].due <= cycle)
        home_start(li);
    end
  endtask

  // a home snoop of one of the other sockets' lines, as another socket's request would cause
  task automatic remote_snoop_start();
    int li;
    int op;
    li = $urandom_range(pool - 1);
    if (is_own(li) || home_txn[li].active || home_q[li].size() > 0 || socket_state[li] == LST_I)
      return;
    if (socket_state[li] == LST_O) op = `KMR_LOP_SNP_SHARED + $urandom_range(2);
    else op = `KMR_LOP_SNP_INV;
    home_q[li].push_back('{HT_SNOOP, op, link_of_home(home_of[li]), 8'd0, cycle});
    home_start(li);
  endtask

  // other sockets' requests for this socket's lines and their answers to its home
  function automatic logic [7:0] peer_tag(int li);
    return {SLICE_W'(SLICE), ENTRY_W'(li)};
  endfunction

  function automatic bit peer_compack_queued(int link, int li);
    foreach (in_rsp_q[i])
      if (in_rsp_q[i].link == 2'(link) && in_rsp_q[i].msg[`KMR_LMSG_OP] == `KMR_LOP_COMP_ACK
          && in_rsp_q[i].msg[`KMR_LMSG_LINE] == lines[li])
        return 1;
    return 0;
  endfunction

  // a snoop of a line that no core or socket has a request for comes from a directory eviction
  function automatic bit line_requested(int li);
    foreach (request[c, k]) if (request[c][k].active && request[c][k].line == li) return 1;
    for (int link = 0; link < LINKS; link++) if (peer_request[link][li].active) return 1;
    return 0;
  endfunction

  task automatic peer_send(int link, int li, int op);
    logic [63:0] msg;
    msg = '0;
    msg[`KMR_LMSG_LINE] = lines[li];
    msg[`KMR_LMSG_OP] = 4'(op);
    if (op != `KMR_LOP_EVICT) msg[`KMR_LMSG_SRC_TAG] = peer_tag(li);
    in_req_q.push_back('{link_arrival(link), 2'(link), msg});
    count_peer_req[op]++;
    if (trace) $display("%0d PEER REQ link %0d op %0d line %0d state %0d", cycle, link, op, li,
                        peer_state[link][li]);

    // a socket holds nothing once its Evict has left
    if (op == `KMR_LOP_EVICT) begin
      peer_state[link][li] = LST_I;
      return;
    end
    peer_request[link][li] = '{default: 0};
    peer_request[link][li].active = 1;
    peer_request[link][li].op = op;
    peer_request[link][li].issued = cycle;
    peer_ops++;
    peer_open++;
  endtask

  task automatic peer_store(int link, int li);
    if (peer_state[link][li] != LST_O)
      fail($sformatf("socket on link %0d stores to line %0d in state %0d", link, li,
                     peer_state[link][li]));
    version++;
    latest[li] = version;
    peer_value[link][li] = version;
    peer_dirty[link][li] = 1;
  endtask

  task automatic peer_done(int link, int li);
    longint latency;
    latency = cycle - peer_request[link][li].issued;
    if (latency > worst_latency) worst_latency = latency;
    peer_request[link][li].active = 0;
    peer_open--;
  endtask

  // a random operation of another socket, from the state that its home granted
  task automatic peer_start();
    int link;
    int li;
    link = $urandom_range(LINKS - 1);
    li = $urandom_range(pool - 1);
    if (!is_own(li) || peer_request[link][li].active) return;
    case (peer_state[link][li])
      LST_I: peer_send(link, li, $urandom_range(1) ? `KMR_LOP_RD_UNIQUE : `KMR_LOP_RD_SHARED);
      LST_S: begin
        if (read_rate > 0 && $urandom_range(99) < read_rate) return;
        peer_send(link, li, $urandom_range(1) ? `KMR_LOP_RD_UNIQUE : `KMR_LOP_EVICT);
      end
      default: begin
        if ($urandom_range(1)) peer_store(link, li);
        else if (read_rate == 0 || $urandom_range(99) >= read_rate)
          peer_send(link, li, peer_dirty[link][li] ? `KMR_LOP_WRITE_BACK : `KMR_LOP_EVICT);
      end
    endcase
  endtask

  // a home snoop reaches another socket, which answers from the state it holds
  task automatic peer_snoop(logic [1:0] link, logic [63:0] msg);
    int li;
    int op;
    int kept;
    bit hit;
    logic [63:0] answer;
    logic [HDR_W-1:0] hdr;
    logic [511:0] data;
    longint due;
    op = msg[`KMR_LMSG_OP];
    count_link_msgs++;
    if (!line_of.exists(msg[`KMR_LMSG_LINE]) || !is_own(line_of[msg[`KMR_LMSG_LINE]])) begin
      fail($sformatf("snoop on link %0d for line %0h, not one of this socket's lines", link,
                     msg[`KMR_LMSG_LINE]));
      return;
    end
    li = line_of[msg[`KMR_LMSG_LINE]];
    if (trace) $display("%0d PEER SNP link %0d op %0d line %0d state %0d dirty %0d", cycle, link,
                        op, li, peer_state[link][li], peer_dirty[link][li]);
    if (op < `KMR_LOP_SNP_SHARED || op > `KMR_LOP_SNP_INV || link >= LINKS) begin
      fail($sformatf("snoop opcode %0d on link %0d", op, link));
      return;
    end
    if (msg[`KMR_LMSG_SRC_TAG] >> ENTRY_W != SLICE)
      fail($sformatf("home snoop SRC_TAG %0h names another slice", msg[`KMR_LMSG_SRC_TAG]));
    if (peer_compack_queued(link, li))
      fail($sformatf("home snoop of line %0d overtook the CompAck of the socket on link %0d", li,
                     link));
    count_peer_snoop[link][op-`KMR_LOP_SNP_SHARED]++;
    if (!line_requested(li)) count_back_inval++;
    hit = peer_state[link][li] != LST_I;
    if (!hit) count_peer_miss++;
    kept = (op == `KMR_LOP_SNP_SHARED && hit && !peer_dirty[link][li]) ? LST_S : LST_I;
    due = link_arrival(link);

    // dirty data goes home with the answer, also from a WriteBack that waits for WbGo
    if (peer_dirty[link][li]) begin
      if (peer_value[link][li] != latest[li])
        fail($sformatf("socket on link %0d holds line %0d dirty with %0h, latest %0h", link, li,
                       peer_value[link][li], latest[li]));
      data = line_data(peer_value[link][li]);
      for (int beat = 0; beat < 2; beat++) begin
        hdr = '0;
        hdr[`KMR_LDAT_TAG] = msg[`KMR_LMSG_SRC_TAG];
        hdr[`KMR_LDAT_SRC_TAG] = peer_tag(li);
        hdr[`KMR_LDAT_OP] = `KMR_LOP_SNP_RESP_DATA;
        hdr[`KMR_LDAT_BEAT] = 1'(beat);
        in_dat_q.push_back('{due, link, hdr, data[beat*256+:256]});
      end
      if (peer_request[link][li].active && peer_request[link][li].op == `KMR_LOP_WRITE_BACK)
        peer_request[link][li].cancel = 1;
      peer_dirty[link][li] = 0;
    end else begin
      answer = '0;
      answer[`KMR_LMSG_LINE] = lines[li];
      answer[`KMR_LMSG_TAG] = msg[`KMR_LMSG_SRC_TAG];
      answer[`KMR_LMSG_SRC_TAG] = peer_tag(li);
      answer[`KMR_LMSG_OP] = `KMR_LOP_SNP_RESP;
      answer[`KMR_LMSG_STATE] = 2'(kept);
      answer[`KMR_LMSG_HIT] = hit;
      in_rsp_q.push_back('{due, link, answer});
    end
    peer_state[link][li] = kept;
  endtask

  // WbGo for another socket's WriteBack, answered with the line or cancelled
  task automatic peer_wbgo(logic [1:0] link, logic [63:0] msg);
    int li;
    logic [HDR_W-1:0] hdr;
    logic [511:0] data;
    longint due;
    count_link_msgs++;
    li = int'(msg[`KMR_LMSG_TAG]) % (1 << ENTRY_W);
    if (trace) $display("%0d PEER WBGO link %0d line %0d cancel %0d", cycle, link, li,
                        peer_request[link][li].cancel);
    if (msg[`KMR_LMSG_TAG] != peer_tag(li) || li >= pool || !is_own(li) || link >= LINKS
        || msg[`KMR_LMSG_LINE] != lines[li]) begin
      fail($sformatf("WbGo on link %0d names no WriteBack (tag %0h line %0h)", link,
                     msg[`KMR_LMSG_TAG], msg[`KMR_LMSG_LINE]));
      return;
    end
    if (!peer_request[link][li].active || peer_request[link][li].op != `KMR_LOP_WRITE_BACK) begin
      fail($sformatf("WbGo for line %0d on link %0d without its WriteBack", li, link));
      return;
    end
    if (msg[`KMR_LMSG_SRC_TAG] >> ENTRY_W != SLICE)
      fail($sformatf("WbGo SRC_TAG %0h names another slice", msg[`KMR_LMSG_SRC_TAG]));
    peer_done(link, li);
    due = link_arrival(link);
    hdr = '0;
    hdr[`KMR_LDAT_TAG] = msg[`KMR_LMSG_SRC_TAG];
    hdr[`KMR_LDAT_SRC_TAG] = peer_tag(li);
    hdr[`KMR_LDAT_OP] = `KMR_LOP_WB_DATA;
    if (peer_request[link][li].cancel) begin
      hdr[`KMR_LDAT_CANCEL] = 1;
      in_dat_q.push_back('{due, link, hdr, '0});
      count_peer_cancel++;
    end else begin
      data = line_data(peer_value[link][li]);
      for (int beat = 0; beat < 2; beat++) begin
        hdr[`KMR_LDAT_BEAT] = 1'(beat);
        in_dat_q.push_back('{due, link, hdr, data[beat*256+:256]});
      end
    end
    peer_state[link][li] = LST_I;
    peer_dirty[link][li] = 0;
  endtask

  // Data for another socket's read, acknowledged once both beats are in
  task automatic peer_data(logic [1:0] link, logic [HDR_W-1:0] hdr, logic [BEAT_W-1:0] beat_data);
    int li;
    int beat;
    int grant;
    int op;
    logic [63:0] ack;
    count_link_msgs++;
    li = int'(hdr[`KMR_LDAT_TAG]) % (1 << ENTRY_W);
    beat = hdr[`KMR_LDAT_BEAT];
    grant = hdr[`KMR_LDAT_STATE];
    if (trace) $display("%0d PEER DATA link %0d line %0d beat %0d state %0d", cycle, link, li, beat,
                        grant);
    if (hdr[`KMR_LDAT_TAG] != peer_tag(li) || li >= pool || !is_own(li) || link >= LINKS) begin
      fail($sformatf("Data on link %0d names no read (tag %0h)", link, hdr[`KMR_LDAT_TAG]));
      return;
    end
    op = peer_request[link][li].op;
    if (!peer_request[link][li].active || op > `KMR_LOP_RD_UNIQUE) begin
      fail($sformatf("Data for line %0d on link %0d without a read", li, link));
      return;
    end
    if (hdr[`KMR_LDAT_ERR] || hdr[`KMR_LDAT_POISON])
      fail($sformatf("error or poisoned Data for line %0d on link %0d", li, link));
    if (peer_request[link][li].beats[beat]) fail($sformatf("Data beat %0d twice", beat));
    peer_request[link][li].beats[beat] = 1;
    peer_request[link][li].data[beat*256+:256] = beat_data;
    if (peer_request[link][li].beats != 2'b11) return;
    if (grant != LST_O && !(grant == LST_S && op == `KMR_LOP_RD_SHARED))
      fail($sformatf("read op %0d of line %0d on link %0d granted %0d", op, li, link, grant));
    if (peer_request[link][li].data !== line_data(latest[li]))
      fail($sformatf("socket on link %0d read line %0d as %0h, latest %0h", link, li,
                     peer_request[link][li].data[63:0], latest[li]));
    peer_state[link][li] = grant;
    peer_value[link][li] = latest[li];
    peer_dirty[link][li] = 0;
    if (grant == LST_O) begin
      handed[li] = latest[li];
      handed_valid[li] = 1;
    end
    ack = '0;
    ack[`KMR_LMSG_LINE] = lines[li];
    ack[`KMR_LMSG_TAG] = hdr[`KMR_LDAT_SRC_TAG];
    ack[`KMR_LMSG_SRC_TAG] = peer_tag(li);
    ack[`KMR_LMSG_OP] = `KMR_LOP_COMP_ACK;
    in_rsp_q.push_back('{link_arrival(link), link, ack});
    peer_done(link, li);

    // a socket of the home store loop stores to its grant and asks again once the home takes it
    if (home_loop_on) begin
      loop_grants++;
      peer_store(link, li);
      peer_due[link] = cycle + $urandom_range(6, 2);
    end
  endtask

  // messages that the slice sends toward the other sockets
  task automatic link_request(logic [1:0] link, logic [63:0] msg);
    int li;
    int op;
    op = msg[`KMR_LMSG_OP];
    count_link_msgs++;
    if (!line_of.exists(msg[`KMR_LMSG_LINE])) begin
      fail($sformatf("link request for an unknown line %0h", msg[`KMR_LMSG_LINE]));
      return;
    end
    li = line_of[msg[`KMR_LMSG_LINE]];
    if (trace) $display("%0d LINK REQ link %0d op %0d line %0d src %0h", cycle, link, op, li,
                        msg[`KMR_LMSG_SRC_TAG]);
    count_link_req[op[1:0]]++;
    if (is_own(li)) fail($sformatf("request for line %0d of this socket left on link %0d", li, link));
    else if (link != 2'(link_of_home(home_of[li])))
      fail($sformatf("request for line %0d of home %0d on link %0d", li, home_of[li], link));
    if (msg[`KMR_LMSG_SRC_TAG] >> 6 != SLICE && op != `KMR_LOP_EVICT)
      fail($sformatf("request SRC_TAG %0h names another slice", msg[`KMR_LMSG_SRC_TAG]));
    home_q[li].push_back('{op == `KMR_LOP_WRITE_BACK ? HT_WB : op == `KMR_LOP_EVICT ? HT_EVICT
                           : HT_READ, op, link, msg[`KMR_LMSG_SRC_TAG],
                           link_arrival(link) + (op == `KMR_LOP_WRITE_BACK ? home_wb_delay : 0)});
    if (op == `KMR_LOP_WRITE_BACK && home_txn[li].active && home_txn[li].kind == HT_SNOOP)
      wb_crossed[li] = 1;
    if (mode == "ru_owned_snoop" && li == race_line && race_snoop_cycle < 0
        && (op == `KMR_LOP_RD_SHARED || op == `KMR_LOP_RD_UNIQUE))
      race_early++;
  endtask

  task automatic link_response(logic [1:0] link, logic [63:0] msg);
    int li;
    int op;
    op = msg[`KMR_LMSG_OP];
    if (op == `KMR_LOP_WB_GO) begin
      peer_wbgo(link, msg);
      return;
    end
    count_link_msgs++;
    li = msg[`KMR_LMSG_TAG] & 8'h3f;
    if (trace) $display("%0d LINK RSP link %0d op %0d tag %0h state %0d", cycle, link, op,
                        msg[`KMR_LMSG_TAG], msg[`KMR_LMSG_STATE]);
    if (msg[`KMR_LMSG_TAG] != home_tag(li) || li >= pool || is_own(li)
        || msg[`KMR_LMSG_LINE] != lines[li]) begin
      fail($sformatf("link response op %0d names no remote home entry (tag %0h line %0h)", op,
                     msg[`KMR_LMSG_TAG], msg[`KMR_LMSG_LINE]));
      return;
    end
    if (!home_txn[li].active || link != 2'(home_txn[li].link)) begin
      fail($sformatf("link response op %0d for line %0d without its transaction", op, li));
      return;
    end
    if (op == `KMR_LOP_COMP_ACK && home_txn[li].kind == HT_READ) begin
      home_txn[li].active = 0;
    end else if (op == `KMR_LOP_SNP_RESP && home_txn[li].kind == HT_SNOOP) begin
      if (home_txn[li].beats != 0) fail("SnpResp after SnpRespData beats");
      if (!msg[`KMR_LMSG_HIT] && msg[`KMR_LMSG_STATE] != LST_I)
        fail($sformatf("line %0d kept in %0d by a socket that answered without HIT", li,
                       msg[`KMR_LMSG_STATE]));
      last_snoop_hit[li] = msg[`KMR_LMSG_HIT];
      last_snoop_data[li] = 0;
      home_snoop_end(li, msg[`KMR_LMSG_STATE], 0, '0);
    end else begin
      fail($sformatf("link response op %0d in a transaction of kind %0d", op, home_txn[li].kind));
    end
  endtask

  task automatic link_data(logic [1:0] link, logic [HDR_W-1:0] hdr, logic [BEAT_W-1:0] beat_data);
    int li;
    int op;
    int beat;
    op = hdr[`KMR_LDAT_OP];
    beat = hdr[`KMR_LDAT_BEAT];
    if (op == `KMR_LOP_DATA) begin
      peer_data(link, hdr, beat_data);
      return;
    end
    count_link_msgs++;
    li = hdr[`KMR_LDAT_TAG] & 8'h3f;
    if (trace) $display("%0d LINK DAT link %0d op %0d tag %0h beat %0d cancel %0d", cycle, link,
                        op, hdr[`KMR_LDAT_TAG], beat, hdr[`KMR_LDAT_CANCEL]);
    if (hdr[`KMR_LDAT_TAG] != home_tag(li) || li >= pool || is_own(li)) begin
      fail($sformatf("link data op %0d names no remote home entry (tag %0h)", op,
                     hdr[`KMR_LDAT_TAG]));
      return;
    end
    if (!home_txn[li].active || link != 2'(home_txn[li].link)) begin
      fail($sformatf("link data op %0d for line %0d without its transaction", op, li));
      return;
    end
    if (hdr[`KMR_LDAT_POISON]) fail($sformatf("poisoned link data for line %0d", li));
    if (op == `KMR_LOP_WB_DATA && home_txn[li].kind == HT_WB) begin
      if (hdr[`KMR_LDAT_CANCEL]) begin
        if (socket_state[li] == LST_O) fail($sformatf("WbData of line %0d cancelled by its owner", li));
        count_cancel++;
        home_txn[li].active = 0;
        return;
      end
      if (socket_state[li] != LST_O) fail($sformatf("WbData of line %0d from a socket that lost it", li));
      home_txn[li].beats[beat] = 1;
      home_txn[li].data[beat*256+:256] = beat_data;
      if (home_txn[li].beats == 2'b11) begin
        if (home_txn[li].data !== line_data(latest[li]))
          fail($sformatf("WbData of line %0d with %0h, latest %0h", li, home_txn[li].data[63:0],
                         latest[li]));
        remote_memory[li] = latest[li];
        socket_state[li] = LST_I;
        home_txn[li].active = 0;
      end
    end else if (op == `KMR_LOP_SNP_RESP_DATA && home_txn[li].kind == HT_SNOOP) begin
      home_txn[li].beats[beat] = 1;
      home_txn[li].data[beat*256+:256] = beat_data;
      if (home_txn[li].beats == 2'b11) begin
        last_snoop_hit[li] = 1;
        last_snoop_data[li] = 1;
        home_snoop_end(li, LST_I, 1, home_txn[li].data);
      end
    end else begin
      fail($sformatf("link data op %0d in a transaction of kind %0d", op, home_txn[li].kind));
    end
  endtask

  // per cycle: the handshakes of the cycle that ended, then the models
  task automatic cycle_step();
    for (int c = 0; c < CLUSTERS; c++) begin
      if (req_valid[c] && req_ready[c]) begin
        if (trace) $display("%0d REQ %0d op %0d line %0d id %0d", cycle, c,
                            req_q[c][0].msg[`KMR_CREQ_OP], line_of[req_q[c][0].msg[39:0]],
                            req_q[c][0].msg[`KMR_CREQ_REQID]);
        void'(req_q[c].pop_front());
      end
      if (rspu_valid[c] && rspu_ready[c]) begin
        rsp_item_t item;
        int k;
        item = rsp_q[c].pop_front();
        k = item.core;
        if (item.msg[`KMR_CRSPU_OP] <= `KMR_OP_SNP_RESP_FWDED) snoop_out[c][k] = '{default: 0};
        if (item.msg[`KMR_CRSPU_OP] == `KMR_OP_COMP_ACK) request[c][k].phase = 3;
      end
      if (datu_valid[c] && datu_ready[c]) void'(dat_q[c].pop_front());
      if (snp_valid[c] && snp_ready[c]) snoop_taken(c, snp_msg[c*`KMR_CSNP_W+:`KMR_CSNP_W]);
      if (rspd_valid[c] && rspd_ready[c]) begin
        logic [`KMR_CRSPD_W-1:0] msg;
        msg = rspd_msg[c*`KMR_CRSPD_W+:`KMR_CRSPD_W];
        rspd_taken[c][msg[`KMR_CRSPD_CORE]]++;
        rspd_q[c].push_back('{msg, cycle + rspd_delay, cycle});
      end
      if (datd_valid[c] && datd_ready[c]) fill_beat(c, datd_msg[c*`KMR_CDATD_W+:`KMR_CDATD_W]);
    end

    for (int c = 0; c < CLUSTERS; c++) begin
      while (rspd_q[c].size() > 0 && rspd_q[c][0].due <= cycle) begin
        rspd_item_t item;
        item = rspd_q[c].pop_front();
        rspd_given[c][item.msg[`KMR_CRSPD_CORE]]++;
        completion(c, item.msg);
      end
    end
    snoops_released();

    // WbData has left once its header and beats are taken
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int k = 0; k < CORES; k++) begin
        if (request[c][k].active && request[c][k].op == WB && request[c][k].phase == 2) begin
          int headers;
          int beats;
          if (!wbdata_pending(c, k, headers, beats)) request[c][k].phase = 3;
        end
      end
    end

    // a request may end in the cycle in which its last message is taken
    for (int c = 0; c < CLUSTERS; c++) if (done_valid[c]) done_arrives(c, done_reqid[c*6+:6]);

    // forwarded data inside the clusters
    for (int c = 0; c < CLUSTERS; c++) begin
      while (fwd_q[c].size() > 0 && fwd_q[c][0].due <= cycle) begin
        fwd_item_t item;
        item = fwd_q[c].pop_front();
        fill_done(c, item.core, item.state, item.data, 0, 1);
      end
    end

    // memory
    if (mem_rd_valid && mem_rd_ready) memory_read(mem_rd_tag, mem_rd_line);
    if (mem_wr_valid && mem_wr_ready)
      memory_write(mem_wr_tag, mem_wr_line, mem_wr_data, mem_wr_poison);

    // links
    // the link layer of a down link drops what the slice sends to it
    for (int link = 0; link < LINKS; link++)
      if (lreq_valid[link] && lreq_ready[link] && !link_down[link])
        link_request(2'(link), lreq_msg[link*64+:64]);
    if (lsnp_valid && lsnp_ready && !link_lost(lsnp_link)) peer_snoop(lsnp_link, lsnp_msg);
    if (lrsp_valid && lrsp_ready && !link_lost(lrsp_link)) link_response(lrsp_link, lrsp_msg);
    if (ldat_valid && ldat_ready && !link_lost(ldat_link)) link_data(ldat_link, ldat_hdr, ldat_beat);
    if (in_snp_valid && in_snp_ready) begin
      if (race_core >= 0 && line_of.exists(in_snp_msg[`KMR_LMSG_LINE]))
        race_snoop_arrives(line_of[in_snp_msg[`KMR_LMSG_LINE]]);
      void'(in_snp_q.pop_front());
    end
    if (in_req_valid && in_req_ready) void'(in_req_q.pop_front());
    if (in_rsp_valid && in_rsp_ready) void'(in_rsp_q.pop_front());
    if (in_dat_valid && in_dat_ready) void'(in_dat_q.pop_front());
    home_step();
    if (snoop_rate > 0 && $urandom_range(999) < snoop_rate) remote_snoop_start();
    if (peer_rate > 0 && mode == "random" && ops_issued < ops_total
        && $urandom_range(999) < peer_rate)
      peer_start();
    if (inject_period > 0 && mode == "random" && ops_issued < ops_total
        && $urandom_range(inject_period - 1) == 0)
      inject_random();

    // new operations of the random test
    if (mode == "random" && ops_issued < ops_total) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int k = 0; k < CORES; k++) begin
          if (!request[c][k].active && idle_after[c][k] <= cycle && ops_issued < ops_total
              && $urandom_range(99) < 20)
            start_operation(c, k);
        end
      end
    end

    // the cores and sockets of the home store loop ask again
    if (home_loop_on) begin
      foreach (request[c, k]) begin
        if (request[c][k].active) continue;
        case (state[c][k][0])
          CE: issue(c, k, EV, 0);
          CM: issue(c, k, WB, 0);
          default: issue(c, k, RU, 0);
        endcase
      end
      for (int link = 0; link < LINKS; link++) begin
        if (peer_request[link][0].active) continue;
        if (peer_release && peer_state[link][0] == LST_O) peer_send(link, 0, `KMR_LOP_WRITE_BACK);
        else if (peer_state[link][0] == LST_I && cycle >= peer_due[link])
          peer_send(link, 0, `KMR_LOP_RD_UNIQUE);
      end
    end

    check_lines();
    check_bound();
    if (alias_count > 0) count_alias_held();

    // a random test whose requests stop ending has hung, so it ends here with a verdict
    if (mode == "random" && !hang_seen && ops_done < ops_issued && cycle - last_end > HANG_CYCLES)
    begin
      hang_seen = 1;
      fail($sformatf("hang: no request ended for %0d cycles, %0d of %0d ended", HANG_CYCLES,
                     ops_done, ops_issued));
    end
    if (cycle % PROGRESS_CYCLES == 0 && cycle > 0) begin
      $display("cycle %0d: %0d of %0d requests ended", cycle, ops_done, ops_issued);
      $fflush();
    end
  endtask

  // drive
  int pick;

  always @(posedge clk) begin
    if (!rst && init_done) begin
      cycle_step();
      if (drop_armed && !drop_done && in_req_valid && !in_req_ready
          && in_req_link == 2'(drop_link)) begin
        drop_done = 1;
        link_down[drop_link] <= 1'b1;
        drop_peer(drop_link);
      end
      for (int c = 0; c < CLUSTERS; c++) begin
        req_valid[c] <= req_q[c].size() > 0 && req_q[c][0].due <= cycle;
        if (req_q[c].size() > 0) req_msg[c*`KMR_CREQ_W+:`KMR_CREQ_W] <= req_q[c][0].msg;
        rspu_valid[c] <= rsp_q[c].size() > 0 && rsp_q[c][0].due <= cycle;
        // the port marks a message once, as it first offers it
        if (rsp_q[c].size() > 0 && rsp_q[c][0].due <= cycle && !rsp_q[c][0].stamped) begin
          rsp_q[c][0].msg = port_stamped(c, rsp_q[c][0].msg);
          rsp_q[c][0].stamped = 1;
        end
        if (rsp_q[c].size() > 0) rspu_msg[c*`KMR_CRSPU_W+:`KMR_CRSPU_W] <= rsp_q[c][0].msg;
        datu_valid[c] <= dat_q[c].size() > 0 && dat_q[c][0].due <= cycle;
        if (dat_q[c].size() > 0) datu_msg[c*`KMR_CDATU_W+:`KMR_CDATU_W] <= dat_q[c][0].msg;
        snp_ready[c] <= $urandom_range(99) < ready_rate;
        rspd_ready[c] <= $urandom_range(99) < ready_rate;
        datd_ready[c] <= $urandom_range(99) < ready_rate;
      end
      for (int link = 0; link < LINKS; link++) lreq_ready[link] <= $urandom_range(99) < ready_rate;
      lsnp_ready <= $urandom_range(99) < ready_rate;
      lrsp_ready <= $urandom_range(99) < ready_rate;
      ldat_ready <= $urandom_range(99) < ready_rate;
      in_req_valid <= in_req_q.size() > 0 && in_req_q[0].due <= cycle;
      if (in_req_q.size() > 0) {in_req_link, in_req_msg} <= {in_req_q[0].link, in_req_q[0].msg};
      in_snp_valid <= in_snp_q.size() > 0 && in_snp_q[0].due <= cycle;
      if (in_snp_q.size() > 0) {in_snp_link, in_snp_msg} <= {in_snp_q[0].link, in_snp_q[0].msg};
      in_rsp_valid <= in_rsp_q.size() > 0 && in_rsp_q[0].due <= cycle;
      if (in_rsp_q.size() > 0) {in_rsp_link, in_rsp_msg} <= {in_rsp_q[0].link, in_rsp_q[0].msg};
      in_dat_valid <= in_dat_q.size() > 0 && in_dat_q[0].due <= cycle;
      if (in_dat_q.size() > 0)
        {in_dat_link, in_dat_hdr, in_dat_beat} <= {in_dat_q[0].link, in_dat_q[0].hdr, in_dat_q[0].beat};
      mem_rd_ready <= $urandom_range(99) < ready_rate;
      mem_wr_ready <= $urandom_range(99) < ready_rate;

      // read data has no ready, one beat per cycle, beats of one read in order
      rdata_valid <= 0;
      pick = -1;
      foreach (rdata_q[i]) if (pick < 0 && rdata_q[i].due <= cycle) pick = i;
      if (pick >= 0) begin
        rdata_valid <= 1;
        rdata_tag <= rdata_q[pick].tag;
        rdata_beat <= rdata_q[pick].beat;
        rdata_data <= rdata_q[pick].data;
        if (rdata_q[pick].beat) read_tag_open[rdata_q[pick].tag] = 0;
        rdata_q.delete(pick);
      end
      wresp_valid <= 0;
      pick = -1;
      foreach (wresp_q[i]) if (pick < 0 && wresp_q[i].due <= cycle) pick = i;
      if (pick >= 0) begin
        wresp_valid <= 1;
        wresp_tag <= wresp_q[pick].tag;
        write_tag_open[wresp_q[pick].tag] = 0;
        write_open[wresp_q[pick].line]--;
        wresp_q.delete(pick);
      end
      cycle++;
    end
  end

  // nothing in flight anywhere in the testbench's models
  function automatic bit quiet();
    for (int c = 0; c < CLUSTERS; c++) begin
      if (req_q[c].size() || rsp_q[c].size() || dat_q[c].size() || fwd_q[c].size()
          || rspd_q[c].size() || snp_q[c].size())
        return 0;
      for (int k = 0; k < CORES; k++) if (request[c][k].active) return 0;
    end
    for (int li = 0; li < pool; li++) if (home_txn[li].active || home_q[li].size()) return 0;
    if (peer_open != 0) return 0;
    return !(in_req_q.size() || in_snp_q.size() || in_rsp_q.size() || in_dat_q.size()
             || rdata_q.size() || wresp_q.size());
  endfunction

  // A writeback of an eviction can reach memory after every model has gone quiet, so the slice
  // must also be quiet 60 cycles later, and the wait goes on until it is or the limit has passed.
  task automatic settle(int limit);
    int waited;
    waited = 0;
    do begin
      while (!quiet() && waited < limit) begin
        @(posedge clk);
        waited++;
      end
      repeat (60) @(posedge clk);
      waited += 60;
    end while (!quiet() && waited < limit);
    if (!quiet()) fail($sformatf("still busy %0d cycles after the last request", limit));
  endtask

  // one request of a directed test, to its end at the port
  task automatic run(int c, int k, int op, int li);
    int waited;
    issue(c, k, op, li);
    waited = 0;
    while (request[c][k].active && waited < 2 * BOUND) begin
      @(posedge clk);
      waited++;
    end
    if (request[c][k].active)
      fail($sformatf("core %0d.%0d op %0d on line %0d did not end", c, k, op, li));
    settle(BOUND);
  endtask

  task automatic expect_equal(string what, int seen, int expected);
    if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endtask

  // snapshot of the event counts, to check what one step did
  int base_snoop[8];
  int base_forward;
  int base_bridge_fill;
  int base_dataless;
  int base_mem_read;
  int base_mem_write;
  int base_link_req[4];
  int base_link_msgs;
  int base_peer_snoop[LINKS][3];
  int base_peer_miss;
  int base_peer_cancel;
  int base_evict_miss;
  int base_listed_read;

  task automatic mark();
    base_snoop = count_snoop;
    base_forward = count_forward;
    base_bridge_fill = count_bridge_fill;
    base_dataless = count_dataless;
    base_mem_read = count_mem_read;
    base_mem_write = count_mem_write;
    base_link_req = count_link_req;
    base_link_msgs = count_link_msgs;
    base_peer_snoop = count_peer_snoop;
    base_peer_miss = count_peer_miss;
    base_peer_cancel = count_peer_cancel;
    base_evict_miss = count_evict_miss;
  endtask

  task automatic expect_snoops(string step, int fwd_shared, int fwd_unique, int shared,
                               int snoop_unique, int inv);
    expect_equal({step, ": SnpFwdShared"}, count_snoop[0] - base_snoop[0], fwd_shared);
    expect_equal({step, ": SnpFwdUnique"}, count_snoop[1] - base_snoop[1], fwd_unique);
    expect_equal({step, ": SnpShared"}, count_snoop[2] - base_snoop[2], shared);
    expect_equal({step, ": SnpUnique"}, count_snoop[3] - base_snoop[3], snoop_unique);
    expect_equal({step, ": SnpInv"}, count_snoop[4] - base_snoop[4], inv);
  endtask

  task automatic expect_fill(string step, int c, int k, int st, bit forwarded);
    expect_equal({step, ": fill state"}, request[c][k].fill_state, st);
    expect_equal({step, ": forwarded inside the cluster"}, request[c][k].forwarded, forwarded);
  endtask

  task automatic expect_held(string step, int c, int k, int li);
    if (state[c][k][li] == CI) fail($sformatf("%s: core %0d.%0d does not hold line %0d", step, c, k, li));
  endtask

  task automatic expect_state(string step, int c, int k, int li, int st);
    expect_equal($sformatf("%s: state of core %0d.%0d", step, c, k), state[c][k][li], st);
  endtask

  // own home: miss, second reader, invalidation, dirty writeback, evict
  task automatic directed_own(int steps);
    int li;
    li = 0;
    if (!is_own(li)) fail("line 0 is not homed at this socket");

    // ReadShared that misses everywhere, served from memory through the loopback and the home
    mark();
    run(0, 0, RS, li);
    expect_fill("first ReadShared", 0, 0, CE, 0);
    expect_snoops("first ReadShared", 0, 0, 0, 0, 0);
    expect_equal("first ReadShared: memory reads", count_mem_read - base_mem_read, 1);
    expect_equal("first ReadShared: link messages", count_link_msgs - base_link_msgs, 0);
    if (steps < 2) return;

    // a reader in another cluster takes it from the holder through the bridge
    mark();
    run(1, 0, RS, li);
    expect_fill("cross-cluster ReadShared", 1, 0, CS, 0);
    expect_snoops("cross-cluster ReadShared", 0, 0, 1, 0, 0);
    expect_state("cross-cluster ReadShared", 0, 0, li, CS);
    expect_equal("cross-cluster ReadShared: memory reads", count_mem_read - base_mem_read, 0);

    // and a reader in the holder's own cluster is forwarded to
    mark();
    run(0, 1, RS, li);
    expect_fill("intra-cluster ReadShared", 0, 1, CS, 1);
    expect_snoops("intra-cluster ReadShared", 1, 0, 0, 0, 0);
    expect_equal("intra-cluster ReadShared: memory reads", count_mem_read - base_mem_read, 0);
    if (steps < 3) return;

    // ReadUnique from a third cluster invalidates the sharers of clusters 0 and 1
    mark();
    run(2, 0, RU, li);
    expect_fill("ReadUnique", 2, 0, CE, 0);
    expect_snoops("ReadUnique", 0, 0, 0, 1, 2);
    expect_state("ReadUnique", 0, 0, li, CI);
    expect_state("ReadUnique", 0, 1, li, CI);
    expect_state("ReadUnique", 1, 0, li, CI);
    expect_equal("ReadUnique: memory reads", count_mem_read - base_mem_read, 0);
    store(2, 0, li);
    if (steps < 4) return;

    // the dirty line goes home, and a later read gets it from memory
    mark();
    run(2, 0, WB, li);
    expect_equal("WriteBack: memory writes", count_mem_write - base_mem_write, 1);
    expect_equal("WriteBack: memory value", memory[li][63:0], latest[li]);
    expect_snoops("WriteBack", 0, 0, 0, 0, 0);
    mark();
    run(3, 0, RS, li);
    expect_fill("read after WriteBack", 3, 0, CE, 0);
    expect_equal("read after WriteBack: memory reads", count_mem_read - base_mem_read, 1);
    if (steps < 5) return;

    // the clean copy is evicted, so the next read misses again
    mark();
    run(3, 0, EV, li);
    expect_state("Evict", 3, 0, li, CI);
    expect_equal("Evict: link messages", count_link_msgs - base_link_msgs, 0);
    expect_equal("Evict: memory writes", count_mem_write - base_mem_write, 0);
    mark();
    run(3, 1, RS, li);
    expect_fill("read after Evict", 3, 1, CE, 0);
    expect_snoops("read after Evict", 0, 0, 0, 0, 0);
    expect_equal("read after Evict: memory reads", count_mem_read - base_mem_read, 1);
  endtask

  // lines of other homes, served by the modelled remote home
  task automatic directed_remote();
    int li;
    int lo;
    li = 1;
    lo = 2;
    if (is_own(li) || is_own(lo)) fail("lines 1 and 2 are homed at this socket");

    // granted S, so the core is filled in S
    grant_s_rate = 100;
    mark();
    run(0, 0, RS, li);
    expect_fill("remote ReadShared", 0, 0, CS, 0);
    expect_equal("remote ReadShared: RdShared", count_link_req[0] - base_link_req[0], 1);
    expect_equal("remote ReadShared: memory reads", count_mem_read - base_mem_read, 0);
    expect_equal("remote ReadShared: socket state", socket_state[li], LST_S);

    // an upgrade from another cluster escalates and invalidates the sharer
    mark();
    run(1, 0, RU, li);
    expect_fill("remote ReadUnique", 1, 0, CE, 0);
    expect_equal("remote ReadUnique: RdUnique", count_link_req[1] - base_link_req[1], 1);
    expect_snoops("remote ReadUnique", 0, 0, 0, 0, 1);
    expect_state("remote ReadUnique", 0, 0, li, CI);
    store(1, 0, li);

    // the dirty line goes back to its home
    mark();
    run(1, 0, WB, li);
    expect_equal("remote WriteBack: WriteBack", count_link_req[2] - base_link_req[2], 1);
    expect_equal("remote WriteBack: home value", remote_memory[li], latest[li]);
    expect_equal("remote WriteBack: socket state", socket_state[li], LST_I);

    // granted O, the core gets E, and its Evict leaves the socket
    grant_s_rate = 0;
    mark();
    run(2, 3, RS, lo);
    expect_fill("remote ReadShared granted O", 2, 3, CE, 0);
    mark();
    run(2, 3, EV, lo);
    expect_equal("remote Evict: Evict", count_link_req[3] - base_link_req[3], 1);
    expect_equal("remote Evict: socket state", socket_state[lo], LST_I);

    // a home snoop takes a dirty line from the socket
    mark();
    run(3, 5, RU, lo);
    expect_fill("remote ReadUnique from I", 3, 5, CE, 0);
    store(3, 5, lo);
    home_q[lo].push_back('{HT_SNOOP, `KMR_LOP_SNP_SHARED, link_of_home(home_of[lo]), 8'd0, cycle});
    home_start(lo);
    settle(BOUND);
    expect_state("remote SnpShared", 3, 5, lo, CI);
    expect_equal("remote SnpShared: home value", remote_memory[lo], latest[lo]);
    expect_equal("remote SnpShared: socket state", socket_state[lo], LST_I);
  endtask


  // array errors, placed through the snoop filter macro models
  localparam int SF_ENTRY_W = `KMR_SF_ENTRY_W;
`ifdef KMR_SMALL
  localparam int SF_MACRO_W = `KMR_SF_WAYS * SF_ENTRY_W;
`else
  localparam int SF_MACRO_W = 256;
`endif
  localparam int SF_COLUMNS = (`KMR_SF_WAYS * SF_ENTRY_W + SF_MACRO_W - 1) / SF_MACRO_W;
  localparam int SF_BANKS = `KMR_SF_BANKS;

  event flip_event;
  event peek_event;
  int flip_cluster;
  int flip_set;
  int flip_count;
  int flip_bit[2];
  logic [SF_COLUMNS*SF_MACRO_W-1:0] peek_row;

  for (genvar cl = 0; cl < CLUSTERS; cl++) begin : g_flip_cluster
    for (genvar bank = 0; bank < SF_BANKS; bank++) begin : g_flip_bank
      for (genvar column = 0; column < SF_COLUMNS; column++) begin : g_flip_column
        always @(flip_event) begin
          if (flip_cluster == cl && flip_set % SF_BANKS == bank) begin
            for (int flip = 0; flip < flip_count; flip++) begin
              if (flip_bit[flip] / SF_MACRO_W == column)
`ifdef KMR_SMALL
                dut.u_engine.u_lookup.g_cluster[cl].u_array.g_bank[bank].u_ram.g_flops
                    .storage_reg[flip_set/SF_BANKS][flip_bit[flip]] =
                    ~dut.u_engine.u_lookup.g_cluster[cl].u_array.g_bank[bank].u_ram.g_flops
                    .storage_reg[flip_set/SF_BANKS][flip_bit[flip]];
`else
                dut.u_engine.u_lookup.g_cluster[cl].u_array.g_bank[bank].u_ram.g_macros.g_row[0]
                    .g_column[column].g_256x256.u_macro.memory[flip_set/SF_BANKS][flip_bit[flip]%SF_MACRO_W] =
                    ~dut.u_engine.u_lookup.g_cluster[cl].u_array.g_bank[bank].u_ram.g_macros.g_row[0]
                    .g_column[column].g_256x256.u_macro.memory[flip_set/SF_BANKS][flip_bit[flip]%SF_MACRO_W];
`endif
            end
          end
        end
        always @(peek_event) begin
          if (flip_cluster == cl && flip_set % SF_BANKS == bank)
            peek_row[column*SF_MACRO_W+:SF_MACRO_W] =
`ifdef KMR_SMALL
                dut.u_engine.u_lookup.g_cluster[cl].u_array.g_bank[bank].u_ram.g_flops
                .storage_reg[flip_set/SF_BANKS];
`else
                dut.u_engine.u_lookup.g_cluster[cl].u_array.g_bank[bank].u_ram.g_macros.g_row[0]
                .g_column[column].g_256x256.u_macro.memory[flip_set/SF_BANKS];
`endif
        end
      end
    end
  end

  always @(posedge clk)
    if (!rst)
      for (int c = 0; c < CLUSTERS; c++)
        count_sf_ue += int'(err_sf_ue[c*`KMR_SF_ERR_W+:`KMR_SF_ERR_W]);

  // INJECT as the register drives it: ARM rises once and falls with the report

  always @(posedge clk) begin
    if (rst) begin
      inject_arm <= 0;
    end else if (inject_done) begin
      inject_arm <= 0;
      inject_reports++;
    end else if (inject_pending && !inject_arm) begin
      inject_arm <= 1;
      inject_pending = 0;
    end
  end

  // a double error for the write of a core's CompAck, armed when its fill arrives. The CompAck write
  // is the last one of the read, so nothing rewrites the way whole afterwards. The two bits stay
  // below the state field, so the lost way never reads as a broadcast way.
  task automatic arm_inject_at_fill(int c, int k, int set);
    inject_cluster = 2'(c);
    inject_bit = 6'($urandom_range(33));
    inject_double_bit = 1;
    injected_set[c][set] = 1;
    inject_fill_cluster = c;
    inject_fill_core = k;
  endtask

  task automatic expect_injected(string step, int reports_before);
    if (inject_arm || inject_reports != reports_before + 1)
      fail($sformatf("%s: armed error not injected (%0d reports, ARM %0d)", step,
                     inject_reports - reports_before, inject_arm));
  endtask

  // the broadcast ways of a set and the count of the last one, read from the macro rows
  task automatic read_broadcast(int c, int set, output int ways, output int count);
    logic [`KMR_SF_DATA_W-1:0] entry;
    flip_cluster = c;
    flip_set = set;
    ->peek_event;
    @(posedge clk);
    ways = 0;
    count = -1;
    for (int w = 0; w < `KMR_SF_WAYS; w++) begin
      entry = peek_row[w*SF_ENTRY_W+:`KMR_SF_DATA_W];
      if (entry[`KMR_SF_E_STATE] == `KMR_SF_ST_BCAST) begin
        ways++;
        count = int'(entry[7:0]);
      end
    end
  endtask

  task automatic expect_broadcast(string step, int c, int set, int ways, int count);
    int seen_ways;
    int seen_count;
    read_broadcast(c, set, seen_ways, seen_count);
    expect_equal({step, ": broadcast ways"}, seen_ways, ways);
    if (ways > 0) expect_equal({step, ": broadcast count"}, seen_count, count);
  endtask

  // an aliasing line whose lost entry cannot be mistaken for a lost broadcast way, so its count
  // does not saturate
  function automatic int distinct_alias(int from, int skip);
    for (int li = from; li < 3 + alias_count; li++)
      if (li != skip && $countones(lines[li][39:SF_SET_W+10]) >= 5) return li;
    return -1;
  endfunction

  // aliasing lines held by the cores of one cluster, leaving out two lines
  function automatic int held_in_cluster(int c, int skip_first, int skip_second);
    int held;
    bit cached;
    held = 0;
    for (int li = 3; li < 3 + alias_count; li++) begin
      cached = 0;
      for (int k = 0; k < CORES; k++) if (state[c][k][li] != CI) cached = 1;
      if (li != skip_first && li != skip_second) held += int'(cached);
    end
    return held;
  endfunction

  // two bits of one stored entry, which leaves it uncorrectable
  task automatic inject_double(int c, int set, int way);
    int first;
    first = $urandom_range(SF_ENTRY_W - 1);
    flip_cluster = c;
    flip_set = set;
    flip_count = 2;
    flip_bit[0] = way * SF_ENTRY_W + first;
    flip_bit[1] = way * SF_ENTRY_W + (first + 1 + $urandom_range(SF_ENTRY_W - 2)) % SF_ENTRY_W;
    ->flip_event;
    injected_set[c][set] = 1;
    count_injected++;
    if (trace) $display("%0d INJECT cluster %0d set %0h way %0d", cycle, c, set, way);
  endtask

  // the way that holds a line in one cluster, read from the macro rows, or -1
  task automatic find_way(int c, int li, output int way);
    logic [`KMR_SF_DATA_W-1:0] entry;
    flip_cluster = c;
    flip_set = `KMR_SF_SET_OF(lines[li]);
    ->peek_event;
    @(posedge clk);
    way = -1;
    for (int w = 0; w < `KMR_SF_WAYS; w++) begin
      entry = peek_row[w*SF_ENTRY_W+:`KMR_SF_DATA_W];
      if (entry[`KMR_SF_E_STATE] != 0 && entry[`KMR_SF_E_TAG] == `KMR_SF_TAG_OF(lines[li])) way = w;
    end
  endtask

  task automatic inject_random();
    int c;
    int li;
    c = $urandom_range(CLUSTERS - 1);
    li = alias_count > 0 ? 3 + $urandom_range(alias_count - 1) : $urandom_range(pool - 1);
    inject_double(c, `KMR_SF_SET_OF(lines[li]), $urandom_range(`KMR_SF_WAYS - 1));
  endtask

  // a core brings a line into the given state through ordinary requests
  task automatic make_state(int c, int k, int li, int st);
    if (state[c][k][li] == st) return;
    if (state[c][k][li] == CM) run(c, k, WB, li);
    else if (state[c][k][li] != CI) run(c, k, EV, li);
    if (st == CI) return;
    if (st == CS) begin
      run(c, k, RS, li);
      if (state[c][k][li] != CS) begin
        fail($sformatf("core %0d.%0d could not take line %0d in S", c, k, li));
        return;
      end
    end else begin
      run(c, k, RU, li);
      if (st == CM) store(c, k, li);
    end
  endtask

  task automatic race_snoop_arrives(int li);
    request_t r;
    r = request[race_cluster][race_core];
    if (mode == "wb_snoop" && (!r.active || r.line != li)) begin
      race_seen[2] = 1;
      return;
    end
    if (mode == "ru_owned_snoop" && li == race_line && race_snoop_cycle < 0) begin
      race_snoop_cycle = cycle;
      race_open_at_snoop = r.active && r.line == li && r.op == RU && !r.filled;
    end
    if (!r.active || r.line != li) return;
    if (mode == "wb_snoop" && r.op == WB) begin
      if (r.phase == 0) race_seen[0] = 1;
      else if (r.phase == 2) race_seen[1] = 1;
      else race_seen[2] = 1;
    end
    if (mode == "ru_snoop" && r.op == RU && !r.filled) race_seen[0] = 1;
  endtask

  task automatic start_home_snoop(int li, int op);
    home_item_t item;
    item = '{HT_SNOOP, op, link_of_home(home_of[li]), 8'd0, cycle};
    home_q[li].push_front(item);
    home_start(li);
  endtask

  // a dirty line written back while its home snoops it, with the snoop at every offset from
  // before WbGo to after the data has left the core
  task automatic directed_wb_snoop(int rounds);
    int li;
    int c;
    int k;
    int offset;
    int op;
    grant_s_rate = 0;
    for (int round = 0; round < rounds; round++) begin
      li = 1 + round % 2;
      c = round % CLUSTERS;
      k = (round / CLUSTERS) % CORES;
      make_state(c, k, li, CM);
      if (state[c][k][li] != CM) return;
      offset = round % 40;
      race_cluster = c;
      race_core = k;
      race_seen = '{default: 0};
      wb_crossed[li] = 0;
      issue(c, k, WB, li);
      repeat (offset) @(posedge clk);
      if (!home_txn[li].active) begin
        op = `KMR_LOP_SNP_SHARED + $urandom_range(2);
        if (socket_state[li] != LST_O) op = `KMR_LOP_SNP_INV;
        if (socket_state[li] != LST_I) start_home_snoop(li, op);
      end
      settle(BOUND);
      race_core = -1;
      if (request[c][k].active) fail($sformatf("WriteBack of core %0d.%0d did not end", c, k));
      expect_state("WriteBack under a home snoop", c, k, li, CI);
      expect_equal("WriteBack under a home snoop: home value", remote_memory[li], latest[li]);
      for (int window = 0; window < 3; window++) if (race_seen[window]) count_window[window]++;
      if (race_seen[2] && !wb_crossed[li] && trace)
        $display("%0d snoop after the WbData, answered before the WriteBack left", cycle);
    end
    $display("home snoops before WbGo %0d, between WbGo and WbData %0d, after WbData %0d",
             count_window[0], count_window[1], count_window[2]);
    for (int window = 0; window < 3; window++)
      if (count_window[window] == 0) fail($sformatf("race window %0d never reached", window));
  endtask

  // a ReadUnique from S escalates while the home invalidates the socket
  task automatic directed_ru_snoop(int rounds);
    int li;
    int c;
    int k;
    int other;
    int offset;
    grant_s_rate = 100;
    for (int round = 0; round < rounds; round++) begin
      li = 1 + round % 2;
      c = round % CLUSTERS;
      k = (round / CLUSTERS) % CORES;
      other = (c + 1 + round % 3) % CLUSTERS;
      make_state(c, k, li, CS);
      if (round % 2 == 0) make_state(other, k, li, CS);
      offset = round % 24;
      race_cluster = c;
      race_core = k;
      race_seen = '{default: 0};
      issue(c, k, RU, li);
      repeat (offset) @(posedge clk);
      if (!home_txn[li].active && socket_state[li] != LST_I)
        start_home_snoop(li, socket_state[li] == LST_O ? `KMR_LOP_SNP_UNIQUE : `KMR_LOP_SNP_INV);
      settle(BOUND);
      race_core = -1;
      if (request[c][k].active) fail($sformatf("ReadUnique of core %0d.%0d did not end", c, k));
      if (race_seen[0]) count_window[0]++;
      // the requester gives the line up before the next round
      if (state[c][k][li] == CE || state[c][k][li] == CM) make_state(c, k, li, CI);
    end
    $display("home snoops that met an open ReadUnique %0d of %0d", count_window[0], rounds);
    if (count_window[0] == 0) fail("no home snoop met an open ReadUnique");
  endtask

  // A ReadUnique from I or S, while the socket holds the line in O through cores of other clusters,
  // meets a home snoop sent from well before the request to after its fill, in half the rounds
  // behind a ReadShared of its own cluster. No core gives the line up in a round, so in either order
  // the snoop finds a holder and answers with HIT. A read served before the snoop needs no home, and
  // a read that the snoop passes may escalate only once the slice has taken the snoop.
  task automatic directed_ru_owned_snoop(int rounds);
    int li;
    int c;
    int k;
    int holder;
    int third;
    int j;
    int kind;
    int op;
    int offset;
    bit chained;
    int escalations;
    int served_first[2];
    int passed[2];
    grant_s_rate = 0;
    served_first = '{default: 0};
    passed = '{default: 0};
    for (int round = 0; round < rounds; round++) begin
      li = 1 + round % 2;
      c = round % CLUSTERS;
      k = (round / CLUSTERS) % CORES;
      holder = (c + 1 + round % 3) % CLUSTERS;
      third = (holder + 1) % CLUSTERS;
      if (third == c) third = (third + 1) % CLUSTERS;
      j = (k + 3) % CORES;
      kind = $urandom_range(3);
      op = `KMR_LOP_SNP_SHARED + $urandom_range(2);
      chained = $urandom_range(1);
      offset = round % 48 - 24;

      // the socket holds the line in O, in E or M of one core, or in S of two clusters, one of them
      // the requester
      foreach (state[cl, core]) if (state[cl][core][li] != CI) make_state(cl, core, li, CI);
      make_state(holder, j, li, kind == 1 ? CM : CE);
      if (kind >= 2) begin
        run(kind == 2 ? third : c, kind == 2 ? j : k, RS, li);
        expect_state("second sharer", holder, j, li, CS);
      end
      if (socket_state[li] != LST_O) begin
        fail($sformatf("round %0d: the home lists the socket as %0d, not O", round,
                       socket_state[li]));
        return;
      end

      mark();
      race_cluster = c;
      race_core = k;
      race_line = li;
      race_snoop_cycle = -1;
      race_open_at_snoop = 0;
      race_early = 0;
      last_snoop_hit[li] = 0;
      if (offset < 0) begin
        start_home_snoop(li, op);
        repeat (-offset) @(posedge clk);
      end
      if (chained) begin
        issue(c, (k + 1) % CORES, RS, li);
        repeat (1 + round % 3) @(posedge clk);
      end
      issue(c, k, RU, li);
      if (offset >= 0) begin
        repeat (offset) @(posedge clk);
        if (home_txn[li].active || home_q[li].size() > 0)
          fail($sformatf("round %0d: line %0d reached its home before any home snoop", round, li));
        else start_home_snoop(li, op);
      end
      settle(BOUND);
      race_core = -1;
      race_line = -1;

      escalations = count_link_req[`KMR_LOP_RD_SHARED] + count_link_req[`KMR_LOP_RD_UNIQUE]
          - base_link_req[`KMR_LOP_RD_SHARED] - base_link_req[`KMR_LOP_RD_UNIQUE];
      if (trace)
        $display("%0d ROUND %0d kind %0d snoop %0d offset %0d chained %0d escalations %0d open %0d",
                 cycle, round, kind, op, offset, chained, escalations, race_open_at_snoop);
      if (request[c][k].active || request[c][(k + 1) % CORES].active)
        fail($sformatf("round %0d: a read of cluster %0d did not end", round, c));
      if (race_snoop_cycle < 0)
        fail($sformatf("round %0d: the slice never took the home snoop", round));
      if (race_early != 0)
        fail($sformatf("round %0d: %0d reads of line %0d escalated before the slice took the home snoop, while the socket held it in O",
                       round, race_early, li));
      expect_equal($sformatf("round %0d: HIT of the home snoop", round), last_snoop_hit[li], 1);

      // a read served before the snoop is filled as the socket's holders give it
      if (!chained && escalations > 1)
        fail($sformatf("round %0d: %0d escalations of one ReadUnique", round, escalations));
      if (escalations == 0)
        expect_fill($sformatf("round %0d", round), c, k, kind == 1 ? CM : CE, chained && kind != 3);
      else if (!chained) expect_fill($sformatf("round %0d", round), c, k, CE, 0);
      if (escalations == 0 && race_open_at_snoop) served_first[chained]++;
      if (escalations != 0) passed[chained]++;
    end
    $display("ReadUniques served before a home snoop that came while they were open %0d alone and %0d chained, passed by the snoop %0d alone and %0d chained",
             served_first[0], served_first[1], passed[0], passed[1]);
    if (served_first[0] == 0 || served_first[1] == 0)
      fail("no ReadUnique was served in the socket while a home snoop of its line waited");
    if (passed[0] == 0) fail("no home snoop passed a ReadUnique");
  endtask

  // an operation on a set with a lost entry must snoop the whole cluster
  task automatic directed_bcast();
    int way;
    int ue;

    // a dirty own line whose entry is lost, then read from another cluster
    make_state(0, 0, 0, CM);
    settle(BOUND);
    find_way(0, 0, way);
    if (way < 0) fail("line 0 has no snoop filter entry in cluster 0");
    else inject_double(0, `KMR_SF_SET_OF(lines[0]), way);
    ue = count_sf_ue;
    mark();
    run(1, 0, RS, 0);
    expect_state("read after a lost dirty entry", 0, 0, 0, CI);
    if (count_sf_ue == ue) fail("no uncorrectable snoop filter error reported");

    // a dirty line of another home whose entry is lost, snooped by its home
    grant_s_rate = 0;
    make_state(2, 3, 1, CM);
    settle(BOUND);
    find_way(2, 1, way);
    if (way < 0) fail("line 1 has no snoop filter entry in cluster 2");
    else inject_double(2, `KMR_SF_SET_OF(lines[1]), way);
    start_home_snoop(1, `KMR_LOP_SNP_INV);
    settle(BOUND);
    expect_state("home snoop after a lost dirty entry", 2, 3, 1, CI);
    expect_equal("home snoop after a lost dirty entry: home value", remote_memory[1], latest[1]);

    // shared copies in two clusters, one entry lost, then a ReadUnique from a third
    for (int c = 0; c < CLUSTERS; c++)
      for (int k = 0; k < CORES; k++) if (state[c][k][0] != CI) make_state(c, k, 0, CI);
    run(3, 1, RS, 0);
    run(3, 2, RS, 0);
    run(1, 5, RS, 0);
    expect_state("shared copies", 3, 1, 0, CS);
    expect_state("shared copies", 3, 2, 0, CS);
    expect_state("shared copies", 1, 5, 0, CS);
    settle(BOUND);
    find_way(3, 0, way);
    if (way < 0) fail("line 0 has no snoop filter entry in cluster 3");
    else inject_double(3, `KMR_SF_SET_OF(lines[0]), way);
    run(2, 6, RU, 0);
    expect_state("ReadUnique after a lost shared entry", 3, 1, 0, CI);
    expect_state("ReadUnique after a lost shared entry", 3, 2, 0, CI);
    expect_state("ReadUnique after a lost shared entry", 1, 5, 0, CI);
    $display("uncorrectable snoop filter errors reported %0d, broadcast snoops to cores without the line %0d",
             count_sf_ue, count_bcast_stray);
  endtask

  // two lost entries in a set of aliasing lines: one broadcast way with count 2, which is never a
  // victim, releases one count per core that reports a lost line, and lets requests evict past it
  task automatic directed_ue_alias_set();
    int c;
    int other;
    int first;
    int second;
    int reports;
    int ue;
    int seen;
    int next;
    int busy;
    int rest[$];
    c = 1;
    other = 2;
    first = distinct_alias(3, -1);
    second = first < 0 ? -1 : distinct_alias(first + 1, -1);
    if (alias_count < `KMR_SF_WAYS + 2 || second < 0) begin
      fail("the test needs more aliasing lines than ways, two of them with tags far from a broadcast way");
      return;
    end

    // the entry of the first line is lost with its last write
    reports = inject_reports;
    arm_inject_at_fill(c, 0, alias_set);
    run(c, 0, RS, first);
    expect_injected("first lost entry", reports);

    // the next read of the set sees the lost way, snoops all eight cores and turns the way into the
    // broadcast way, and its own entry is lost in the same way
    seen = snoop_seen[c][second];
    ue = count_sf_ue;
    reports = inject_reports;
    arm_inject_at_fill(c, 1, alias_set);
    run(c, 1, RS, second);
    expect_injected("second lost entry", reports);
    if (count_sf_ue == ue) fail("second lost entry: no uncorrectable error reported");
    expect_equal("second lost entry: broadcast snoops", snoop_seen[c][second] - seen, CORES);
    expect_broadcast("second lost entry", c, alias_set, 1, 1);
    expect_held("second lost entry", c, 0, first);
    expect_held("second lost entry", c, 1, second);
    ue = count_sf_ue;

    // the other aliasing lines overfill the ways left, so requests evict and never park for good
    foreach (lines[li]) if (li >= 3 && li < 3 + alias_count && li != first && li != second) rest.push_back(li);
    mark();
    next = 0;
    busy = 1;
    while (next < rest.size() || busy) begin
      busy = 0;
      for (int k = 0; k < CORES; k++) begin
        if (!request[c][k].active && idle_after[c][k] <= cycle && next < rest.size()) begin
          issue(c, k, RS, rest[next]);
          next++;
        end
        if (request[c][k].active) busy = 1;
      end
      @(posedge clk);
    end
    settle(BOUND);
    if (count_sf_ue == ue) fail("overfilled set: second lost entry not reported");
    if (count_evict_snoop == 0) fail("overfilled set: no eviction");
    if (held_in_cluster(c, first, second) > `KMR_SF_WAYS - 1)
      fail($sformatf("overfilled set: %0d lines held beside the broadcast way, more than ways",
                     held_in_cluster(c, first, second)));
    expect_broadcast("overfilled set", c, alias_set, 1, 2);
    expect_held("overfilled set", c, 0, first);
    expect_held("overfilled set", c, 1, second);

    // a ReadUnique of another cluster finds the first lost line by broadcast, and the count falls
    seen = snoop_seen[c][first];
    run(other, 0, RU, first);
    expect_equal("ReadUnique of a lost line: broadcast snoops", snoop_seen[c][first] - seen, CORES);
    expect_state("ReadUnique of a lost line", c, 0, first, CI);
    expect_broadcast("ReadUnique of a lost line", c, alias_set, 1, 1);

    // the holder of the second lost line evicts it. The evicting core answers the Evict's own
    // broadcast as a miss, so the count stays and the way is kept.
    seen = snoop_seen[c][second];
    run(c, 1, EV, second);
    expect_equal("Evict of a lost line: broadcast snoops", snoop_seen[c][second] - seen, CORES);
    expect_state("Evict of a lost line", c, 1, second, CI);
    expect_broadcast("Evict of a lost line", c, alias_set, 1, 1);

    // a miss in the set still snoops the whole cluster
    seen = snoop_seen[c][second];
    run(c, 2, RS, second);
    expect_equal("read after the Evict: snoops of the line", snoop_seen[c][second] - seen, CORES);
    $display("evictions %0d, uncorrectable errors reported %0d, broadcast snoops to cores without the line %0d",
             count_evict_snoop, count_sf_ue, count_bcast_stray);
  endtask

  // a dirty line of core c.0 in the aliasing set whose entry is lost with its last write, or -1
  // where the set has too few aliasing lines
  task automatic lost_dirty_line(input int c, output int lost);
    int reports;
    lost = distinct_alias(3, -1);
    if (lost < 0 || alias_count < 2) begin
      fail("the test needs aliasing lines, one with a tag far from a broadcast way");
      lost = -1;
      return;
    end
    reports = inject_reports;
    arm_inject_at_fill(c, 0, alias_set);
    run(c, 0, RU, lost);
    expect_injected("lost dirty line", reports);
    store(c, 0, lost);
  endtask

  // an Evict whose entry a snoop removed first meets a set whose broadcast way covers a dirty lost
  // line. It snoops the whole cluster and releases nothing, and the dirty line is found later.
  task automatic directed_bcast_stale_evict(int rounds);
    int c;
    int other;
    int lost;
    int line;
    int offset;
    int seen;
    int total;
    int j;
    int k;
    int stale;
    c = 1;
    other = 3;

    // the first read of the set in the loop below turns the lost entry into the broadcast way
    lost_dirty_line(c, lost);
    if (lost < 0) return;

    stale = 0;
    for (int round = 0; round < rounds; round++) begin
      line = 3 + round % alias_count;
      if (line == lost) continue;
      j = 1 + round % (CORES - 1);
      k = round % CORES;
      offset = round % 12;

      // a tracked clean copy, then a ReadUnique of another cluster and the copy's Evict
      if (state[c][j][line] == CI) run(c, j, RS, line);
      expect_held($sformatf("round %0d", round), c, j, line);
      seen = snoop_seen[c][line];
      issue(other, k, RU, line);
      repeat (offset) @(posedge clk);
      if (state[c][j][line] == CS || state[c][j][line] == CE) issue(c, j, EV, line);
      settle(BOUND);
      total = snoop_seen[c][line] - seen;

      // Eight snoops mean the Evict came first and the ReadUnique broadcast, nine that the snoop came
      // first and the stale Evict broadcast, one that the snoop came before the Evict was sent.
      // Seventeen mean that the ReadUnique's SnpUnique found the core gone, so its repeated lookup
      // missed the freed entry and broadcast, and the stale Evict broadcast as well.
      if (total == CORES + 1 || total == 2 * CORES + 1) stale++;
      else if (total != CORES && total != 1)
        fail($sformatf("round %0d: %0d snoops of line %0d in cluster %0d", round, total, line, c));
      expect_state("after the Evict", c, j, line, CI);
      expect_broadcast($sformatf("round %0d", round), c, alias_set, 1, 1);
      make_state(other, k, line, CI);
    end
    $display("stale Evicts that broadcast %0d of %0d rounds", stale, rounds);
    if (stale == 0) fail("no Evict met the snoop that removed its line");

    // the dirty lost line is found by the next read of another cluster
    seen = snoop_seen[c][lost];
    run(other, 7, RS, lost);
    expect_equal("read of the lost dirty line: broadcast snoops",
                 snoop_seen[c][lost] - seen, CORES);
    expect_state("read of the lost dirty line", c, 0, lost, CI);
    expect_broadcast("read of the lost dirty line", c, alias_set, 0, 0);
  endtask

  // a broadcast snoop meets an Evict whose Comp still waits in the port. The core gave the line up
  // when it sent the Evict, so it answers without HIT whether the snoop comes before or after the
  // Comp, and the count that covers another, dirty lost line stays.
  task automatic directed_bcast_evict_comp(int rounds);
    int c;
    int other;
    int lost;
    int line;
    int waited;
    int held;
    c = 1;
    other = 2;
    lost_dirty_line(c, lost);
    if (lost < 0) return;

    held = 0;
    for (int round = 0; round < rounds; round++) begin
      line = 3 + round % alias_count;
      if (line == lost) continue;
      if (state[c][1][line] == CI) run(c, 1, RS, line);
      expect_broadcast($sformatf("round %0d", round), c, alias_set, 1, 1);

      // the Comp waits in the port while another cluster's read of the line broadcasts
      rspd_delay = 60;
      issue(c, 1, EV, line);
      waited = 0;
      while (rspd_q[c].size() == 0 && waited < BOUND) begin
        @(posedge clk);
        waited++;
      end
      issue(other, round % CORES, RS, line);
      settle(BOUND);
      rspd_delay = 0;
      held = count_comp_held + count_evict_miss;
      make_state(other, round % CORES, line, CI);
      if (held > 0) break;
    end
    if (held == 0) fail("no snoop met a core while its Evict was open");

    // the dirty lost line must still be found by the next read of another cluster
    run(other, 7, RS, lost);
    expect_state("read of the lost dirty line", c, 0, lost, CI);
    $display("snoops held behind an Evict's Comp %0d, answered as a miss during an Evict %0d",
             count_comp_held, count_evict_miss);
  endtask

  // A core is armed to give up a line as the given snoop of it comes. It sends Evict then, and the
  // snoop reaches it one cycle later, so it answers as a core in I with its Evict outstanding.
  task automatic arm_evict(int c, int k, int li, int op, bit rogue);
    if (request[c][k].active) fail($sformatf("armed core %0d.%0d has a request open", c, k));
    arm_cluster = c;
    arm_core = k;
    arm_line = li;
    arm_op = op;
    arm_rogue = rogue;
  endtask

  task automatic expect_armed(string step, int fired);
    expect_equal({step, ": armed snoops met"}, arm_fired, fired);
    arm_cluster = -1;
  endtask

  // Reads whose forwarding or data target sends Evict of the line as the snoop comes. Each read is
  // served from the holders left in the socket, or escalates to a home that still lists the socket,
  // and the target's Evict then finds the core gone and sends no socket Evict.
  task automatic directed_evict_target(int step);
    int li;
    li = 1;
    if (is_own(li)) fail("line 1 is homed at this socket");
    grant_s_rate = 0;

    // a forward whose target evicts, served by a holder of another cluster
    if (step == 0) begin
      make_state(0, 0, li, CE);
      run(1, 0, RS, li);
      expect_state("two holders", 0, 0, li, CS);
      mark();
      arm_evict(0, 0, li, `KMR_OP_SNP_FWD_SHARED, 0);
      run(0, 2, RS, li);
      expect_armed("forward to an evicting core", 1);
      expect_snoops("forward to an evicting core", 1, 0, 1, 0, 0);
      expect_fill("forward to an evicting core", 0, 2, CS, 0);
      expect_state("forward to an evicting core", 0, 0, li, CI);
      expect_equal("forward to an evicting core: answers as a miss",
                   count_evict_miss - base_evict_miss, 1);
      expect_equal("forward to an evicting core: link messages",
                   count_link_msgs - base_link_msgs, 0);
    end

    // the same with no holder left, which escalates to the home that lists the socket as owner
    if (step == 1) begin
      make_state(0, 0, li, CE);
      mark();
      base_listed_read = count_listed_read;
      arm_evict(0, 0, li, `KMR_OP_SNP_FWD_SHARED, 0);
      run(0, 1, RS, li);
      expect_armed("forward to the last holder as it evicts", 1);
      expect_snoops("forward to the last holder as it evicts", 1, 0, 0, 0, 0);
      expect_fill("forward to the last holder as it evicts", 0, 1, CE, 0);
      expect_state("forward to the last holder as it evicts", 0, 0, li, CI);
      // the Evict queued behind the read makes its escalation a RdUnique
      expect_equal("forward to the last holder as it evicts: RdShared",
                   count_link_req[0] - base_link_req[0], 0);
      expect_equal("forward to the last holder as it evicts: RdUnique",
                   count_link_req[1] - base_link_req[1], 1);
      expect_equal("forward to the last holder as it evicts: socket Evicts",
                   count_link_req[3] - base_link_req[3], 0);
      expect_equal("forward to the last holder as it evicts: reads from the listed socket",
                   count_listed_read - base_listed_read, 1);
    end

    // a SnpUnique whose data target evicts while another holder is invalidated
    if (step == 2) begin
      make_state(1, 0, li, CE);
      run(2, 0, RS, li);
      expect_state("two holders in other clusters", 1, 0, li, CS);
      mark();
      base_listed_read = count_listed_read;
      arm_evict(1, 0, li, `KMR_OP_SNP_UNIQUE, 0);
      run(0, 0, RU, li);
      expect_armed("SnpUnique to an evicting core", 1);
      expect_snoops("SnpUnique to an evicting core", 0, 0, 0, 1, 1);
      expect_fill("SnpUnique to an evicting core", 0, 0, CE, 0);
      expect_state("SnpUnique to an evicting core", 1, 0, li, CI);
      expect_state("SnpUnique to an evicting core", 2, 0, li, CI);
      expect_equal("SnpUnique to an evicting core: RdUnique",
                   count_link_req[1] - base_link_req[1], 1);
      expect_equal("SnpUnique to an evicting core: socket Evicts",
                   count_link_req[3] - base_link_req[3], 0);
      expect_equal("SnpUnique to an evicting core: reads from the listed socket",
                   count_listed_read - base_listed_read, 1);
    end
  endtask

  // A core answers a forward from I with no Evict outstanding. The slice logs a protocol error and
  // gives the read an error fill.
  task automatic directed_rogue_forward();
    int li;
    li = 1;
    grant_s_rate = 0;
    make_state(0, 0, li, CE);
    mark();
    arm_evict(0, 0, li, `KMR_OP_SNP_FWD_SHARED, 1);
    protocol_expected = 1;
    error_fill_expected[0][1] = 1;
    run(0, 1, RS, li);
    expect_armed("forward to a rogue core", 1);
    expect_snoops("forward to a rogue core", 1, 0, 0, 0, 0);
    expect_equal("forward to a rogue core: protocol errors", protocol_seen, 1);
    expect_equal("forward to a rogue core: error fill", error_fill_expected[0][1], 0);
    expect_equal("forward to a rogue core: fill state", request[0][1].fill_state, CI);
    expect_state("forward to a rogue core", 0, 1, li, CI);

    // the line is still served afterwards, from the home that lists the socket
    run(0, 2, RS, li);
    expect_held("read after the rogue answer", 0, 2, li);
  endtask

  // An answer and a Data beat with undefined opcodes reach the home in one cycle in even rounds, and
  // a WbGo that no writeback waits for and a Data beat for no remote tracker entry reach the remote
  // side in one cycle in odd rounds. Each is one protocol error, two of one unit in every round.
  task automatic directed_count_protocol();
    for (int round = 0; round < 4; round++) begin
      logic [63:0] msg;
      logic [HDR_W-1:0] hdr;
      longint due;
      logic [1:0] link;
      due  = cycle + 4;
      link = 2'(round % LINKS);
      msg  = '0;
      hdr  = '0;
      msg[`KMR_LMSG_LINE] = lines[0];
      msg[`KMR_LMSG_TAG] = 8'(SLICE << 6);
      msg[`KMR_LMSG_OP] = round % 2 == 0 ? 4'd14 : `KMR_LOP_WB_GO;
      hdr[`KMR_LDAT_TAG] = 8'((SLICE << 6) | 63);
      hdr[`KMR_LDAT_OP] = round % 2 == 0 ? 4'd14 : `KMR_LOP_DATA;
      in_rsp_q.push_back('{due, link, msg});
      in_dat_q.push_back('{due, link, hdr, '0});
      protocol_expected += 2;
      repeat (60) @(posedge clk);
    end
    expect_equal("protocol errors counted", protocol_seen, 8);
    expect_equal("protocol errors not counted", protocol_expected, 0);
  endtask

  // An upgrade from S escalates and its home answers with an error. The core keeps its S copy, so
  // its cluster's snoop filter must still cover it and a later home snoop must reach it.
  task automatic directed_upgrade_error();
    int li;
    li = 1;
    grant_s_rate = 100;
    make_state(0, 0, li, CS);
    make_state(0, 1, li, CS);
    make_state(1, 0, li, CS);
    expect_equal("sharers: socket state", socket_state[li], LST_S);

    // failed upgrade
    mark();
    home_fail[li] = 1;
    error_fill_expected[0][0] = 1;
    run(0, 0, RU, li);
    expect_equal("failed upgrade: RdUnique", count_link_req[1] - base_link_req[1], 1);
    expect_equal("failed upgrade: error fill", error_fill_expected[0][0], 0);
    expect_equal("failed upgrade: fill state", request[0][0].fill_state, CI);
    expect_equal("failed upgrade: socket state", socket_state[li], LST_S);
    expect_state("failed upgrade", 0, 0, li, CS);
    expect_state("failed upgrade", 0, 1, li, CI);
    expect_state("failed upgrade", 1, 0, li, CI);
    expect_covered("failed upgrade", 0, li, 8'h01);

    // a home invalidation still reaches the core
    mark();
    home_snoop(li, `KMR_LOP_SNP_INV);
    expect_snoops("home SnpInv", 0, 0, 0, 0, 1);
    expect_state("home SnpInv", 0, 0, li, CI);
    expect_answer("home SnpInv", li, LST_I, 1, 0);

    // the line is read again afterwards
    run(0, 0, RU, li);
    expect_fill("upgrade after the error", 0, 0, CE, 0);
  endtask

  // the snoop filter of one cluster holds the line in S for exactly the given cores
  task automatic expect_covered(string step, int c, int li, logic [CORES-1:0] presence);
    int way;
    logic [`KMR_SF_DATA_W-1:0] entry;
    find_way(c, li, way);
    if (way < 0) begin
      fail($sformatf("%s: no snoop filter way of cluster %0d holds line %0d", step, c, li));
      return;
    end
    entry = peek_row[way*SF_ENTRY_W+:`KMR_SF_DATA_W];
    expect_equal({step, ": way state"}, entry[`KMR_SF_E_STATE], `KMR_SF_ST_S);
    expect_equal({step, ": presence"}, entry[`KMR_SF_E_PRESENCE], presence);
  endtask

  // Every copy held in a cluster is named in the presence vector of its snoop filter way. Sets with
  // a placed error are left out, because a broadcast way may cover their lines instead.
  task automatic check_inclusion();
    int way;
    logic [CORES-1:0] held;
    logic [`KMR_SF_DATA_W-1:0] entry;
    for (int li = 0; li < pool; li++) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int k = 0; k < CORES; k++) held[k] = state[c][k][li] != CI;
        if (held == 0 || injected_set[c].exists(`KMR_SF_SET_OF(lines[li]))) continue;
        find_way(c, li, way);
        if (way < 0) begin
          fail($sformatf("line %0d held by cores %0h of cluster %0d without a snoop filter way", li,
                         held, c));
          continue;
        end
        entry = peek_row[way*SF_ENTRY_W+:`KMR_SF_DATA_W];
        if ((held & ~entry[`KMR_SF_E_PRESENCE]) != 0)
          fail($sformatf("line %0d held by cores %0h of cluster %0d, presence %0h", li, held, c,
                         entry[`KMR_SF_E_PRESENCE]));
      end
    end
  endtask

  task automatic expect_uncovered(string step, int c, int li);
    int way;
    find_way(c, li, way);
    if (way >= 0)
      fail($sformatf("%s: way %0d of cluster %0d still holds line %0d", step, way, c, li));
  endtask

  // the remote home behind a lost link drops its transactions with this socket
  task automatic drop_home(int link);
    for (int li = 0; li < pool; li++) begin
      if (is_own(li) || link_of_home(home_of[li]) != link) continue;
      home_q[li].delete();
      home_txn[li].active = 0;
    end
  endtask

  task automatic lose_link(int link);
    link_down[link] <= 1'b1;
    drop_peer(link);
    drop_home(link);
  endtask

  // An upgrade from S fails, in the first step because the home's link is lost while the RdUnique
  // waits for its grant, in the second because the home answers with an error before its link is
  // lost. The requester keeps its S copy, so the link-down walk must snoop it.
  task automatic directed_upgrade_link_lost();
    int li;
    int link;
    int waited;
    longint lost_at;
    grant_s_rate = 100;
    for (int step = 0; step < 2; step++) begin
      li = 1 + step;
      link = link_of_home(home_of[li]);
      make_state(0, 0, li, CS);
      make_state(1, 0, li, CS);

      // failed upgrade
      mark();
      error_fill_expected[0][0] = 1;
      error_fill_kept[0][0] = -1;
      if (step == 0) begin
        issue(0, 0, RU, li);
        waited = 0;
        while (count_link_req[1] == base_link_req[1] && waited < BOUND) begin
          @(posedge clk);
          waited++;
        end
        if (count_link_req[1] == base_link_req[1]) fail("lost link: no RdUnique left");
        lose_link(link);
        lost_at = cycle;
        waited = 0;
        while (request[0][0].active && waited < 2 * BOUND) begin
          @(posedge clk);
          waited++;
        end
        if (request[0][0].active) fail("lost link: the upgrade did not end");
      end else begin
        home_fail[li] = 1;
        run(0, 0, RU, li);
        expect_covered("error grant", 0, li, 8'h01);
        lose_link(link);
        lost_at = cycle;
      end
      expect_equal($sformatf("step %0d: RdUnique", step), count_link_req[1] - base_link_req[1], 1);
      expect_equal($sformatf("step %0d: error fill", step), error_fill_expected[0][0], 0);
      expect_equal($sformatf("step %0d: fill state", step), request[0][0].fill_state, CI);
      expect_equal($sformatf("step %0d: state kept at the error fill", step),
                   error_fill_kept[0][0], CS);
      expect_state($sformatf("step %0d", step), 1, 0, li, CI);

      // the walk takes the kept copy
      while (state[0][0][li] != CI && cycle - lost_at < WALK_BOUND) @(posedge clk);
      settle(BOUND);
      expect_state($sformatf("step %0d: after the walk", step), 0, 0, li, CI);
      expect_snoops($sformatf("step %0d: upgrade and walk", step), 0, 0, 0, 0, 2);
      expect_uncovered($sformatf("step %0d: after the walk", step), 0, li);
      expect_uncovered($sformatf("step %0d: after the walk", step), 1, li);

      // a new request for a line of the lost home fails at once
      mark();
      error_fill_expected[0][0] = 1;
      run(0, 0, RS, li);
      expect_equal($sformatf("step %0d: read of a lost line: error fill", step),
                   error_fill_expected[0][0], 0);
      expect_equal($sformatf("step %0d: read of a lost line: fill state", step),
                   request[0][0].fill_state, CI);
      expect_state($sformatf("step %0d: read of a lost line", step), 0, 0, li, CI);
    end
  endtask

  function automatic int peer_snoop_total();
    int total;
    total = 0;
    foreach (count_peer_snoop[link, op]) total += count_peer_snoop[link][op];
    return total;
  endfunction

  // A link that goes down while a request of its socket waits at the slice. The link switch then
  // withdraws the request in the cycle in which the slice sees the link go down, and drops every
  // later message of the link.
  int drop_link;
  bit drop_armed;
  bit drop_done;

  function automatic bit link_lost(logic [1:0] link);
    return link != 2'd3 && link_down[link];
  endfunction

  task automatic drop_peer(int link);
    in_req_q = in_req_q.find(item) with (item.link != 2'(link));
    in_snp_q = in_snp_q.find(item) with (item.link != 2'(link));
    in_rsp_q = in_rsp_q.find(item) with (item.link != 2'(link));
    in_dat_q = in_dat_q.find(item) with (item.link != 2'(link));
    for (int li = 0; li < pool; li++) begin
      if (peer_request[link][li].active) begin
        peer_request[link][li].active = 0;
        peer_open--;
      end
      peer_state[link][li] = LST_I;
      peer_dirty[link][li] = 0;
    end
    if (trace) $display("%0d LINK %0d DOWN", cycle, link);
  endtask

  // Each round, eight cores read lines of this socket that nobody holds, so that their requests
  // reach the home through the loopback, while the socket on link 1 sends a burst of reads of
  // other such lines. Its requests then meet the cores' at the home's input.
  task automatic directed_link_drop();
    int next_line;
    drop_link = 1;
    drop_armed = 1;
    next_line = 3;
    for (int round = 0; round < 6 && !drop_done && next_line + 15 < pool; round++) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int k = 0; k < 2; k++) begin
          issue(c, k, RS, next_line);
          next_line++;
        end
      end
      for (int count = 0; count < 7; count++) begin
        peer_send(drop_link, next_line, `KMR_LOP_RD_SHARED);
        in_req_q[in_req_q.size()-1].due = cycle + 4 + 4 * round;
        next_line++;
      end
      repeat (40) @(posedge clk);
      settle(BOUND);
    end
    if (!drop_done) fail("no request of another socket waited at the slice");
    settle(4 * BOUND);
    if (!quiet()) fail("the slice did not settle after the link went down");
  endtask

  // Every core takes line 0, which this socket homes, with ReadUnique and gives it up by Evict, or
  // by WriteBack when it was granted M, as soon as the read has ended, then asks again. The socket
  // on each link keeps a RdUnique for the line at the home: it stores to each grant and sends the
  // next RdUnique a few cycles after its CompAck, or once the home has snooped its copy away. With
  // +peer_release it writes the line back at once instead of waiting for the snoop.
  task automatic directed_home_loop(int cycles);
    foreach (peer_due[link]) peer_due[link] = 0;
    loop_fills = 0;
    loop_grants = 0;
    worst_unique = 0;
    loop_start = cycle;
    home_loop_on = 1;
    while (cycle < loop_start + longint'(cycles)) @(posedge clk);
    home_loop_on = 0;
    settle(2 * BOUND);
    $display(
        "MEASURED home_store_loop slowest ReadUnique %0d cycles (core %0d.%0d, sent at cycle %0d of the loop), %0d fills of the socket's cores and %0d grants to the other sockets in %0d cycles",
        worst_unique, worst_unique_cluster, worst_unique_core, worst_unique_sent - loop_start,
        loop_fills, loop_grants, cycles);
  endtask

  task automatic peer_run(int link, int op, int li);
    int waited;
    peer_send(link, li, op);
    waited = 0;
    while (peer_request[link][li].active && waited < 2 * BOUND) begin
      @(posedge clk);
      waited++;
    end
    if (peer_request[link][li].active)
      fail($sformatf("request op %0d of the socket on link %0d for line %0d did not end", op, link,
                     li));
    settle(BOUND);
  endtask

  task automatic expect_peer_snoops(string step, int link, int shared, int snoop_unique, int inv);
    expect_equal($sformatf("%s: SnpShared on link %0d", step, link),
                 count_peer_snoop[link][0] - base_peer_snoop[link][0], shared);
    expect_equal($sformatf("%s: SnpUnique on link %0d", step, link),
                 count_peer_snoop[link][1] - base_peer_snoop[link][1], snoop_unique);
    expect_equal($sformatf("%s: SnpInv on link %0d", step, link),
                 count_peer_snoop[link][2] - base_peer_snoop[link][2], inv);
  endtask

  // other sockets' requests for a line of this socket, met by the local cores' requests
  task automatic directed_peer_read();
    int li;
    li = 0;

    // a miss everywhere is read from memory and granted O
    mark();
    peer_run(0, `KMR_LOP_RD_SHARED, li);
    expect_equal("first RdShared: grant", peer_state[0][li], LST_O);
    expect_equal("first RdShared: memory reads", count_mem_read - base_mem_read, 1);
    for (int link = 0; link < LINKS; link++) expect_peer_snoops("first RdShared", link, 0, 0, 0);
    expect_snoops("first RdShared", 0, 0, 0, 0, 0);

    // a second socket's RdShared snoops the owner, which keeps S
    mark();
    peer_run(1, `KMR_LOP_RD_SHARED, li);
    expect_peer_snoops("second RdShared", 0, 1, 0, 0);
    expect_equal("second RdShared: grant", peer_state[1][li], LST_S);
    expect_equal("second RdShared: state of the first socket", peer_state[0][li], LST_S);

    // a local read of a line that two sockets share snoops neither
    mark();
    run(0, 0, RS, li);
    expect_fill("local ReadShared", 0, 0, CS, 0);
    for (int link = 0; link < LINKS; link++) expect_peer_snoops("local ReadShared", link, 0, 0, 0);

    // a local ReadUnique invalidates both sockets and the local sharer
    mark();
    run(1, 0, RU, li);
    expect_fill("local ReadUnique", 1, 0, CE, 0);
    expect_peer_snoops("local ReadUnique", 0, 0, 0, 1);
    expect_peer_snoops("local ReadUnique", 1, 0, 0, 1);
    expect_state("local ReadUnique", 0, 0, li, CI);
    expect_equal("local ReadUnique: state of the first socket", peer_state[0][li], LST_I);
    expect_equal("local ReadUnique: state of the second socket", peer_state[1][li], LST_I);
    store(1, 0, li);

    // RdUnique of a third socket takes the dirty line from the local core
    mark();
    peer_run(2, `KMR_LOP_RD_UNIQUE, li);
    expect_equal("RdUnique: grant", peer_state[2][li], LST_O);
    expect_state("RdUnique", 1, 0, li, CI);
    expect_snoops("RdUnique", 0, 0, 0, 0, 1);
    expect_equal("RdUnique: memory reads", count_mem_read - base_mem_read, 0);
    expect_equal("RdUnique: memory writes", count_mem_write - base_mem_write, 1);

    // the socket writes the line and writes it back
    peer_store(2, li);
    mark();
    peer_run(2, `KMR_LOP_WRITE_BACK, li);
    expect_equal("WriteBack: memory writes", count_mem_write - base_mem_write, 1);
    expect_equal("WriteBack: memory value", memory[li][63:0], latest[li]);
    expect_equal("WriteBack: state", peer_state[2][li], LST_I);

    // an Evict and a later read of one socket are served in that order
    peer_run(0, `KMR_LOP_RD_SHARED, li);
    mark();
    peer_send(0, li, `KMR_LOP_EVICT);
    peer_run(0, `KMR_LOP_RD_UNIQUE, li);
    expect_equal("RdUnique after Evict: grant", peer_state[0][li], LST_O);
    for (int link = 0; link < LINKS; link++)
      expect_peer_snoops("RdUnique after Evict", link, 0, 0, 0);

    // a local read snoops the owning socket, which keeps S
    mark();
    run(2, 0, RS, li);
    expect_fill("local ReadShared of an owned line", 2, 0, CS, 0);
    expect_peer_snoops("local ReadShared of an owned line", 0, 1, 0, 0);
    expect_equal("local ReadShared of an owned line: socket state", peer_state[0][li], LST_S);

    // a local ReadUnique that meets the socket's Evict
    mark();
    peer_send(0, li, `KMR_LOP_EVICT);
    run(3, 0, RU, li);
    expect_fill("ReadUnique against an Evict", 3, 0, CE, 0);
    expect_state("ReadUnique against an Evict", 2, 0, li, CI);
    $display("snoops of a socket after its Evict %0d", count_peer_miss - base_peer_miss);
  endtask

  // another socket's WriteBack meets a local ReadUnique of the line, in both orders at the home
  task automatic directed_peer_wb_snoop(int rounds);
    int li;
    int link;
    int c;
    int k;
    int offset;
    int cancels;
    li = 0;
    cancels = 0;
    for (int round = 0; round < rounds; round++) begin
      link = round % LINKS;
      c = round % CLUSTERS;
      k = (round / CLUSTERS) % CORES;
      offset = round % 32 - 12;

      // the socket holds the line dirty and no core holds it
      for (int cl = 0; cl < CLUSTERS; cl++)
        for (int j = 0; j < CORES; j++) if (state[cl][j][li] != CI) make_state(cl, j, li, CI);
      if (peer_state[link][li] != LST_O) peer_run(link, `KMR_LOP_RD_UNIQUE, li);
      peer_store(link, li);

      mark();
      if (offset < 0) begin
        issue(c, k, RU, li);
        repeat (-offset) @(posedge clk);
        if (peer_dirty[link][li]) peer_send(link, li, `KMR_LOP_WRITE_BACK);
      end else begin
        peer_send(link, li, `KMR_LOP_WRITE_BACK);
        repeat (offset) @(posedge clk);
        issue(c, k, RU, li);
      end
      settle(BOUND);
      if (request[c][k].active || peer_request[link][li].active)
        fail($sformatf("round %0d: ReadUnique or WriteBack did not end", round));
      expect_fill("ReadUnique against a WriteBack", c, k, CE, 0);
      expect_equal("ReadUnique against a WriteBack: socket state", peer_state[link][li], LST_I);
      expect_equal("ReadUnique against a WriteBack: memory value", memory[li][63:0], latest[li]);
      cancels += count_peer_cancel - base_peer_cancel;
      store(c, k, li);
    end
    $display("WriteBacks answered from the buffer %0d of %0d", cancels, rounds);
    if (cancels == 0) fail("no home snoop met a WriteBack waiting for WbGo");
    if (cancels == rounds) fail("no WriteBack reached the home before the ReadUnique");
  endtask

  task automatic home_snoop(int li, int op);
    start_home_snoop(li, op);
    settle(BOUND);
  endtask

  task automatic expect_answer(string step, int li, int kept, bit hit, bit with_data);
    expect_equal({step, ": socket keeps"}, socket_state[li], kept);
    expect_equal({step, ": HIT"}, last_snoop_hit[li], hit);
    expect_equal({step, ": answer with data"}, last_snoop_data[li], with_data);
  endtask

  // home snoops of lines of other homes, for each state in which the socket holds them
  task automatic directed_home_snoops();
    int li;
    int lo;
    li = 1;
    lo = 2;
    grant_s_rate = 0;

    // SnpShared leaves a line held in E shared
    make_state(0, 0, li, CE);
    home_snoop(li, `KMR_LOP_SNP_SHARED);
    expect_state("SnpShared of E", 0, 0, li, CS);
    expect_answer("SnpShared of E", li, LST_S, 1, 0);

    // and takes a line held in M
    make_state(1, 2, li, CM);
    home_snoop(li, `KMR_LOP_SNP_SHARED);
    expect_state("SnpShared of M", 1, 2, li, CI);
    expect_answer("SnpShared of M", li, LST_I, 1, 1);

    // SnpUnique of M and of E
    make_state(2, 4, li, CM);
    home_snoop(li, `KMR_LOP_SNP_UNIQUE);
    expect_state("SnpUnique of M", 2, 4, li, CI);
    expect_answer("SnpUnique of M", li, LST_I, 1, 1);
    make_state(3, 7, li, CE);
    home_snoop(li, `KMR_LOP_SNP_UNIQUE);
    expect_state("SnpUnique of E", 3, 7, li, CI);
    expect_answer("SnpUnique of E", li, LST_I, 1, 0);

    // shared copies in two clusters of an owned line stay on SnpShared and go on SnpInv
    make_state(2, 0, lo, CE);
    run(3, 1, RS, lo);
    expect_state("second reader", 2, 0, lo, CS);
    expect_state("second reader", 3, 1, lo, CS);
    home_snoop(lo, `KMR_LOP_SNP_SHARED);
    expect_state("SnpShared of two sharers", 2, 0, lo, CS);
    expect_state("SnpShared of two sharers", 3, 1, lo, CS);
    expect_answer("SnpShared of two sharers", lo, LST_S, 1, 0);
    home_snoop(lo, `KMR_LOP_SNP_INV);
    expect_state("SnpInv of two sharers", 2, 0, lo, CI);
    expect_state("SnpInv of two sharers", 3, 1, lo, CI);
    expect_answer("SnpInv of two sharers", lo, LST_I, 1, 0);

    // a line granted S and held in two cores of one cluster
    grant_s_rate = 100;
    run(1, 3, RS, lo);
    run(1, 6, RS, lo);
    expect_state("shared grant", 1, 3, lo, CS);
    expect_state("shared grant", 1, 6, lo, CS);
    home_snoop(lo, `KMR_LOP_SNP_INV);
    expect_state("SnpInv of a shared grant", 1, 3, lo, CI);
    expect_state("SnpInv of a shared grant", 1, 6, lo, CI);
    expect_answer("SnpInv of a shared grant", lo, LST_I, 1, 0);

    // a snoop that finds the socket after its Evict has left
    grant_s_rate = 0;
    make_state(0, 5, lo, CE);
    run(0, 5, EV, lo);
    home_snoop(lo, `KMR_LOP_SNP_INV);
    expect_answer("SnpInv after the Evict", lo, LST_I, 0, 0);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops_total)) ops_total = 2000;
    if (!$value$plusargs("lines=%d", pool)) pool = 16;
    if (!$value$plusargs("snoop_rate=%d", snoop_rate)) snoop_rate = 0;
    if (!$value$plusargs("ready=%d", ready_rate)) ready_rate = 80;
    if (!$value$plusargs("remote=%d", remote_rate)) remote_rate = 30;
    if (!$value$plusargs("grant_s=%d", grant_s_rate)) grant_s_rate = 50;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    if (!$value$plusargs("stray_ok=%d", stray_ok)) stray_ok = 0;
    if (!$value$plusargs("alias=%d", alias_count)) alias_count = 0;
    if (!$value$plusargs("dir_alias=%d", dir_alias_count)) dir_alias_count = 0;
    if (!$value$plusargs("inject=%d", inject_period)) inject_period = 0;
    if (!$value$plusargs("wb_delay=%d", wb_delay)) wb_delay = 0;
    if (!$value$plusargs("home_wb_delay=%d", home_wb_delay)) home_wb_delay = 0;
    if (!$value$plusargs("reads=%d", read_rate)) read_rate = 0;
    if (!$value$plusargs("rspd_delay=%d", rspd_delay)) rspd_delay = 0;
    if (!$value$plusargs("peer=%d", peer_rate)) peer_rate = 0;
    if (!$value$plusargs("evicts=%d", local_evicts)) local_evicts = 1;
    if (!$value$plusargs("link_min=%d", link_min)) link_min = 6;
    if (!$value$plusargs("link_max=%d", link_max)) link_max = 16;
    peer_release = $test$plusargs("peer_release");
    if (!$value$plusargs("mem_min=%d", mem_min)) mem_min = 4;
    if (!$value$plusargs("mem_max=%d", mem_read_max)) mem_read_max = 12;
    if (!$value$plusargs("mem_max=%d", mem_write_max)) mem_write_max = 20;
    home_loop_on = 0;
    race_core = -1;
    race_line = -1;
    inject_fill_core = -1;
    last_end = 0;
    hang_seen = 0;
    alias_held_most = 0;
    void'($urandom(seed));
    alias_set = SF_SET_W'($urandom);
    dir_set = DIR_SET_W'($urandom);
    errors = 0;
    cycle = 0;
    version = 0;
    worst_latency = 0;
    for (int li = 0; li < MAX_LINES; li++) begin
      handed_valid[li] = 0;
      if (li == 0) home_of[li] = SOCKET;
      else if (li < 3) home_of[li] = (SOCKET + li) % 4;
      else if ($urandom_range(99) < remote_rate) home_of[li] = (SOCKET + $urandom_range(3, 1)) % 4;
      else home_of[li] = SOCKET;
      do begin
        if (li >= 3 && li < 3 + alias_count) lines[li] = make_alias_line(home_of[li], alias_set);
        else if (li >= 3 && li < 3 + dir_alias_count)
          lines[li] = make_dir_alias_line(home_of[li], dir_set);
        else lines[li] = make_line(home_of[li]);
      end while (line_of.exists(lines[li]));
      line_of[lines[li]] = li;
      version++;
      latest[li] = version;
      memory[li] = line_data(version);
      remote_memory[li] = version;
      socket_state[li] = LST_I;
    end
    foreach (state[c, k, li]) state[c][k][li] = CI;
    foreach (peer_state[link, li]) peer_state[link][li] = LST_I;
    req_valid = '0;
    rspu_valid = '0;
    datu_valid = '0;
    snp_ready = '0;
    rspd_ready = '0;
    datd_ready = '0;
    lreq_ready = '0;
    lsnp_ready = 0;
    lrsp_ready = 0;
    ldat_ready = 0;
    in_req_valid = 0;
    link_down = '0;
    drop_link = 0;
    drop_armed = 0;
    drop_done = 0;
    in_snp_valid = 0;
    in_rsp_valid = 0;
    in_dat_valid = 0;
    mem_rd_ready = 0;
    mem_wr_ready = 0;
    rdata_valid = 0;
    wresp_valid = 0;
    inject_arm = 0;
    inject_double_bit = 0;
    inject_cluster = '0;
    inject_bit = '0;
    repeat (5) @(posedge clk);
    rst <= 0;
    fork
      wait (init_done && home_open);
      begin
        repeat (6000) @(posedge clk);
        fail("the slice did not finish its initialization and open its home");
        $finish;
      end
    join_any
    disable fork;
    case (mode)
      "rs_own": directed_own(1);
      "rs_second": directed_own(2);
      "ru_inv": directed_own(3);
      "wb_read": directed_own(4);
      "evict": directed_own(5);
      "remote": directed_remote();
      "wb_snoop": directed_wb_snoop(ops_total);
      "ru_snoop": directed_ru_snoop(ops_total);
      "ru_owned_snoop": directed_ru_owned_snoop(ops_total);
      "bcast": directed_bcast();
      "ue_alias_set": directed_ue_alias_set();
      "bcast_stale_evict": directed_bcast_stale_evict(ops_total);
      "bcast_evict_comp": directed_bcast_evict_comp(ops_total);
      "peer_read": directed_peer_read();
      "peer_wb_snoop": directed_peer_wb_snoop(ops_total);
      "home_snoops": directed_home_snoops();
      "evict_forward": directed_evict_target(0);
      "evict_forward_last": directed_evict_target(1);
      "evict_snp_unique": directed_evict_target(2);
      "rogue_forward": directed_rogue_forward();
      "count_protocol": directed_count_protocol();
      "upgrade_error": directed_upgrade_error();
      "upgrade_link_lost": directed_upgrade_link_lost();
      "link_drop": directed_link_drop();
      "home_loop": directed_home_loop(ops_total);
      "random": begin
        fork
          begin
            wait (ops_issued >= ops_total);
            snoop_rate = 0;
            settle(2 * BOUND);
          end
          begin
            repeat (400 * ops_total + 20000) @(posedge clk);
            fail($sformatf("hang: %0d of %0d operations done", ops_done, ops_issued));
          end
          wait (hang_seen);
        join_any
      end
      default: fail({"unknown mode ", mode});
    endcase
    foreach (request[c, k])
      if (request[c][k].active)
        fail($sformatf("request of core %0d.%0d (op %0d line %0d) still open", c, k,
                       request[c][k].op, request[c][k].line));
    foreach (peer_request[link, li])
      if (peer_request[link][li].active)
        fail($sformatf("request op %0d of the socket on link %0d for line %0d still open",
                       peer_request[link][li].op, link, li));

    check_inclusion();

    // memory holds the latest value of every own line that nobody holds dirty
    for (int li = 0; li < pool; li++) begin
      bit dirty;
      dirty = 0;
      foreach (state[c, k]) if (state[c][k][li] == CM) dirty = 1;
      for (int link = 0; link < LINKS; link++) if (peer_dirty[link][li]) dirty = 1;
      if (is_own(li) && !dirty && memory[li] !== line_data(latest[li]))
        fail($sformatf("memory of line %0d holds %0h, latest %0h", li, memory[li][63:0],
                       latest[li]));
    end
    if (err_protocol != 0 && protocol_expected == 0) fail("protocol error reported");
    $display("ops %0d forwards %0d bridge fills %0d dataless %0d wbgo %0d comp %0d cancels %0d",
             ops_done, count_forward, count_bridge_fill, count_dataless, count_wbgo, count_comp,
             count_cancel);
    $display("memory reads %0d writes %0d, link requests %0d %0d %0d %0d, remote snoops %0d",
             count_mem_read, count_mem_write, count_link_req[0], count_link_req[1],
             count_link_req[2], count_link_req[3], count_remote_snoop);
    $display("worst completion %0d cycles, %0d cycles run, %0d snoops to cores without the line",
             worst_latency, cycle, count_stray);
    $display("other sockets: requests %0d %0d %0d %0d, snoops %0d, of them without the line %0d, cancelled WbData %0d",
             count_peer_req[0], count_peer_req[1], count_peer_req[2], count_peer_req[3],
             peer_snoop_total(), count_peer_miss, count_peer_cancel);
    $display("snoops answered as a miss by a core with an open Evict %0d, snoops of other sockets without a request %0d",
             count_evict_miss, count_back_inval);
    if (mode == "random" && dir_alias_count > `KMR_DIR_WAYS && count_back_inval == 0)
      fail("no directory eviction in a set shared by more lines than ways");
    $display("eviction snoops %0d, injected errors %0d, uncorrectable errors reported %0d, broadcast snoops to cores without the line %0d",
             count_evict_snoop, count_injected, count_sf_ue, count_bcast_stray);
    if (alias_count > 0)
      $display("aliasing lines %0d, most of them held in one cluster at once %0d",
               alias_count, alias_held_most);
    if (mode == "random" && alias_count > `KMR_SF_WAYS && count_evict_snoop == 0)
      fail("no snoop filter eviction in a set shared by more lines than ways");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // protocol errors are counted per cycle, so they are caught as they happen
  always @(posedge clk) begin
    if (!rst && err_protocol != 0) begin
      if (protocol_expected >= int'(err_protocol)) begin
        protocol_expected -= int'(err_protocol);
        protocol_seen += int'(err_protocol);
      end else begin
        fail($sformatf("the slice reported %0d protocol errors, %0d expected", err_protocol,
                       protocol_expected));
        protocol_expected = 0;
      end
    end
  end
  always @(posedge clk)
    if (!rst && (err_timeout || err_lost || contain_link != 0 || contain_core != 0))
      fail($sformatf("timeout, lost line or containment reported (line %0h, cores %0h)",
                     err_timeout ? err_timeout_line : err_lost_line, contain_core));

endmodule
