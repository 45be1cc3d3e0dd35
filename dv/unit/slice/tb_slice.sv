`include "kmr_defs.vh"

module tb_slice;

  localparam int CLUSTERS = `KMR_CLUSTERS;
  localparam int CORES = `KMR_CORES;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int BEAT_W = `KMR_BEAT_W;
  localparam int HDR_W = `KMR_LDAT_HDR_W;
  localparam int MAX_LINES = 64;
  localparam int SLICE = 2;
  localparam int SOCKET = 1;
  localparam longint BOUND = 4000;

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
  logic lreq_valid;
  logic lreq_ready;
  logic [1:0] lreq_link;
  logic [63:0] lreq_msg;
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
  logic in_req_ready;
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
  logic [CLUSTERS-1:0] err_sf_ce;
  logic [CLUSTERS-1:0] err_sf_ue;
  logic [CLUSTERS*11-1:0] err_sf_set;
  logic err_dir_ce;
  logic err_dir_ue;
  logic [LINE_W-1:0] err_dir_line;
  logic err_protocol;
  logic [CLUSTERS-1:0] perf_lookup;

  kmr_slice dut (
      .clk(clk),
      .rst(rst),
      .slice_id(2'(SLICE)),
      .socket_id(2'(SOCKET)),
      .cfg_scrub_interval(24'd1024),
      .cfg_hold(16'd128),
      .link_up(3'b111),
      .link_down(3'b000),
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
      .m_ln_req_link(lreq_link),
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
      .s_ln_req_valid(1'b0),
      .s_ln_req_ready(in_req_ready),
      .s_ln_req_link(2'd0),
      .s_ln_req_msg(64'd0),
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
      .m_err_dir_line(err_dir_line),
      .m_err_protocol(err_protocol),
      .m_perf_lookup(perf_lookup)
  );

  // knobs
  int seed;
  int ops_total;
  int pool;
  int snoop_rate;
  int ready_rate;
  int remote_rate;
  int grant_s_rate;
  int stray_ok;
  string mode;
  longint cycle;
  int errors;
  int trace;

  task automatic fail(string text);
    errors++;
    $display("TEST FAILED at cycle %0d: %s", cycle, text);
    if (errors > 5) $finish;
  endtask

  // lines of this slice, their home and their latest value
  logic [LINE_W-1:0] lines[MAX_LINES];
  int home_of[MAX_LINES];
  longint latest[MAX_LINES];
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
  int reqid_next[CLUSTERS];
  int ops_issued;
  int ops_done;
  longint idle_after[CLUSTERS][CORES];

  typedef struct {
    logic [`KMR_CREQ_W-1:0] msg;
    longint due;
  } req_item_t;
  typedef struct {
    logic [`KMR_CRSPU_W-1:0] msg;
    longint due;
    int core;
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
  longint worst_latency;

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

  // a link keeps each channel in order, so a message never arrives before an earlier one
  function automatic longint link_arrival(int link);
    longint due;
    due = cycle + $urandom_range(16, 6);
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
      if (exclusive > 1 || exclusive == 1 && shared > 0)
        fail($sformatf("line %0d: %0d exclusive and %0d shared holders", li, exclusive, shared));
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
  endtask

  task automatic completed(int c, int k);
    longint latency;
    latency = cycle - request[c][k].issued;
    request[c][k].completed = 1;
    if (latency > worst_latency) worst_latency = latency;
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
    case (state[c][k][li])
      CI: op = ($urandom_range(1)) ? RU : RS;
      CS: op = ($urandom_range(2) == 0) ? EV : RU;
      CE: begin
        if ($urandom_range(1)) begin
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
    rsp_q[c].push_back('{msg, cycle + delay, k});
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
    request[c][k].fill_state = st;
    completed(c, k);
    if (error) begin
      fail($sformatf("error fill to core %0d.%0d line %0d", c, k, li));
      state[c][k][li] = CI;
    end else begin
      if (data !== line_data(latest[li]))
        fail($sformatf("core %0d.%0d line %0d read %0h, latest %0h", c, k, li, data[63:0],
                       latest[li]));
      if (request[c][k].op == RU && !(st == CE || st == CM))
        fail($sformatf("core %0d.%0d ReadUnique filled in %0d", c, k, st));
      if (st == CI) fail($sformatf("core %0d.%0d filled in I without an error", c, k));
      state[c][k][li] = st;
      value[c][k][li] = data[63:0];
    end
    send_rsp(c, `KMR_OP_COMP_ACK, request[c][k].reqid, k, 0, 0, 0, 0, $urandom_range(2, 1));
    request[c][k].phase = 2;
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
    if (snpid[8:7] != SLICE) fail("snoop id of another slice");
    if (snoop_out[c][k][li]) fail($sformatf("second snoop for line %0d at core %0d.%0d", li, c, k));
    if (request[c][k].active && request[c][k].line == li && request[c][k].filled
        && request[c][k].phase == 2)
      fail($sformatf("snoop overtook the CompAck of core %0d.%0d", c, k));
    st = state[c][k][li];
    data = line_data(value[c][k][li]);
    delay = $urandom_range(4, 1);
    if (st == CI) begin
      count_stray++;
      if (!stray_ok)
        fail($sformatf("snoop %0d to core %0d.%0d that does not hold line %0d", op, c, k, li));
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
        send_rsp(c, `KMR_OP_WB_DATA, request[c][k].reqid, k, 0, 0, 1, 0, 1);
        count_cancel++;
      end else begin
        send_rsp(c, `KMR_OP_WB_DATA, request[c][k].reqid, k, 0, 0, 0, 0, 1);
        send_data(c, request[c][k].reqid, 1, line_data(value[c][k][li]), $urandom_range(3));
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
    if (msg[`KMR_CDATD_POISON]) fail($sformatf("poisoned fill beat to core %0d.%0d", c, k));
    request[c][k].beats[beat] = 1;
    request[c][k].data[beat*256+:256] = msg[`KMR_CDATD_DATA];
    if (request[c][k].beats == 2'b11) begin
      count_bridge_fill++;
      fill_done(c, k, msg[`KMR_CDATD_STATE], request[c][k].data, msg[`KMR_CDATD_ERR], 0);
    end
  endtask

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
      headers = 0;
      beats = 0;
      foreach (rsp_q[c][i]) if (rsp_q[c][i].core == k) headers++;
      foreach (dat_q[c][i])
        if (dat_q[c][i].msg[`KMR_CDATU_WB] && dat_q[c][i].msg[263:258] == request[c][k].reqid)
          beats++;
      fail($sformatf("done before the last message of core %0d.%0d (op %0d phase %0d, %0d RSP and %0d DAT not yet taken)",
                     c, k, request[c][k].op, request[c][k].phase, headers, beats));
    end
    if (trace) $display("%0d DONE %0d.%0d", cycle, c, k);
    request[c][k].active = 0;
    ops_done++;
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
    due = cycle + $urandom_range(12, 4);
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
    if (data !== line_data(latest[li]))
      fail($sformatf("memory write of line %0d with %0h, latest %0h", li, data[63:0], latest[li]));
    write_tag_open[tag] = 1;
    write_open[li]++;
    memory[li] = data;
    wresp_q.push_back('{cycle + $urandom_range(20, 4), tag, li});
  endtask

  // remote homes: one transaction per line at a time, in arrival order
  task automatic home_send_data(int li, int link, logic [7:0] tag, int st);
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
    case (item.kind)
      HT_READ: begin
        if (item.op == `KMR_LOP_RD_SHARED && socket_state[li] != LST_I)
          fail($sformatf("RdShared of line %0d from a socket listed as %0d", li, socket_state[li]));
        if (item.op == `KMR_LOP_RD_UNIQUE && socket_state[li] == LST_O)
          fail($sformatf("RdUnique of line %0d from the owner", li));
        home_txn[li].granted = (item.op == `KMR_LOP_RD_SHARED
                                && $urandom_range(99) < grant_s_rate) ? LST_S : LST_O;
        socket_state[li] = home_txn[li].granted;
        home_send_data(li, item.link, item.src_tag, home_txn[li].granted);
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
                           : HT_READ, op, link, msg[`KMR_LMSG_SRC_TAG], link_arrival(link)});
  endtask

  task automatic link_response(logic [1:0] link, logic [63:0] msg);
    int li;
    int op;
    op = msg[`KMR_LMSG_OP];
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
      if (home_txn[li].beats == 2'b11) home_snoop_end(li, LST_I, 1, home_txn[li].data);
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
      if (snp_valid[c] && snp_ready[c]) snoop_arrives(c, snp_msg[c*`KMR_CSNP_W+:`KMR_CSNP_W]);
      if (rspd_valid[c] && rspd_ready[c]) completion(c, rspd_msg[c*`KMR_CRSPD_W+:`KMR_CRSPD_W]);
      if (datd_valid[c] && datd_ready[c]) fill_beat(c, datd_msg[c*`KMR_CDATD_W+:`KMR_CDATD_W]);
    end

    // WbData has left once its header and beats are taken
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int k = 0; k < CORES; k++) begin
        if (request[c][k].active && request[c][k].op == WB && request[c][k].phase == 2) begin
          bit pending;
          pending = 0;
          foreach (rsp_q[c][i]) if (rsp_q[c][i].core == k) pending = 1;
          foreach (dat_q[c][i])
            if (dat_q[c][i].msg[`KMR_CDATU_WB] && dat_q[c][i].msg[263:258] == request[c][k].reqid)
              pending = 1;
          if (!pending) request[c][k].phase = 3;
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
    if (lreq_valid && lreq_ready) link_request(lreq_link, lreq_msg);
    if (lsnp_valid && lsnp_ready) begin
      count_link_msgs++;
      fail($sformatf("snoop on link %0d, but no other socket holds a line of this socket", lsnp_link));
    end
    if (lrsp_valid && lrsp_ready) link_response(lrsp_link, lrsp_msg);
    if (ldat_valid && ldat_ready) link_data(ldat_link, ldat_hdr, ldat_beat);
    if (in_snp_valid && in_snp_ready) void'(in_snp_q.pop_front());
    if (in_rsp_valid && in_rsp_ready) void'(in_rsp_q.pop_front());
    if (in_dat_valid && in_dat_ready) void'(in_dat_q.pop_front());
    home_step();
    if (snoop_rate > 0 && $urandom_range(999) < snoop_rate) remote_snoop_start();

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

    check_lines();
    check_bound();
  endtask

  // drive
  int pick;

  always @(posedge clk) begin
    if (!rst && init_done) begin
      cycle_step();
      for (int c = 0; c < CLUSTERS; c++) begin
        req_valid[c] <= req_q[c].size() > 0 && req_q[c][0].due <= cycle;
        if (req_q[c].size() > 0) req_msg[c*`KMR_CREQ_W+:`KMR_CREQ_W] <= req_q[c][0].msg;
        rspu_valid[c] <= rsp_q[c].size() > 0 && rsp_q[c][0].due <= cycle;
        if (rsp_q[c].size() > 0) rspu_msg[c*`KMR_CRSPU_W+:`KMR_CRSPU_W] <= rsp_q[c][0].msg;
        datu_valid[c] <= dat_q[c].size() > 0 && dat_q[c][0].due <= cycle;
        if (dat_q[c].size() > 0) datu_msg[c*`KMR_CDATU_W+:`KMR_CDATU_W] <= dat_q[c][0].msg;
        snp_ready[c] <= $urandom_range(99) < ready_rate;
        rspd_ready[c] <= $urandom_range(99) < ready_rate;
        datd_ready[c] <= $urandom_range(99) < ready_rate;
      end
      lreq_ready <= $urandom_range(99) < ready_rate;
      lsnp_ready <= $urandom_range(99) < ready_rate;
      lrsp_ready <= $urandom_range(99) < ready_rate;
      ldat_ready <= $urandom_range(99) < ready_rate;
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
      if (req_q[c].size() || rsp_q[c].size() || dat_q[c].size() || fwd_q[c].size()) return 0;
      for (int k = 0; k < CORES; k++) if (request[c][k].active) return 0;
    end
    for (int li = 0; li < pool; li++) if (home_txn[li].active || home_q[li].size()) return 0;
    return !(in_snp_q.size() || in_rsp_q.size() || in_dat_q.size() || rdata_q.size()
             || wresp_q.size());
  endfunction

  task automatic settle(int limit);
    int waited;
    waited = 0;
    while (!quiet() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (60) @(posedge clk);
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

  task automatic mark();
    base_snoop = count_snoop;
    base_forward = count_forward;
    base_bridge_fill = count_bridge_fill;
    base_dataless = count_dataless;
    base_mem_read = count_mem_read;
    base_mem_write = count_mem_write;
    base_link_req = count_link_req;
    base_link_msgs = count_link_msgs;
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
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    version = 0;
    worst_latency = 0;
    for (int li = 0; li < MAX_LINES; li++) begin
      if (li == 0) home_of[li] = SOCKET;
      else if (li < 3) home_of[li] = (SOCKET + li) % 4;
      else if ($urandom_range(99) < remote_rate) home_of[li] = (SOCKET + $urandom_range(3, 1)) % 4;
      else home_of[li] = SOCKET;
      lines[li] = make_line(home_of[li]);
      while (line_of.exists(lines[li])) lines[li] = make_line(home_of[li]);
      line_of[lines[li]] = li;
      version++;
      latest[li] = version;
      memory[li] = line_data(version);
      remote_memory[li] = version;
      socket_state[li] = LST_I;
    end
    foreach (state[c, k, li]) state[c][k][li] = CI;
    req_valid = '0;
    rspu_valid = '0;
    datu_valid = '0;
    snp_ready = '0;
    rspd_ready = '0;
    datd_ready = '0;
    lreq_ready = 0;
    lsnp_ready = 0;
    lrsp_ready = 0;
    ldat_ready = 0;
    in_snp_valid = 0;
    in_rsp_valid = 0;
    in_dat_valid = 0;
    mem_rd_ready = 0;
    mem_wr_ready = 0;
    rdata_valid = 0;
    wresp_valid = 0;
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
        join_any
      end
      default: fail({"unknown mode ", mode});
    endcase
    foreach (request[c, k])
      if (request[c][k].active)
        fail($sformatf("request of core %0d.%0d (op %0d line %0d) still open", c, k,
                       request[c][k].op, request[c][k].line));
    if (err_protocol) fail("protocol error reported");
    $display("ops %0d forwards %0d bridge fills %0d dataless %0d wbgo %0d comp %0d cancels %0d",
             ops_done, count_forward, count_bridge_fill, count_dataless, count_wbgo, count_comp,
             count_cancel);
    $display("memory reads %0d writes %0d, link requests %0d %0d %0d %0d, remote snoops %0d",
             count_mem_read, count_mem_write, count_link_req[0], count_link_req[1],
             count_link_req[2], count_link_req[3], count_remote_snoop);
    $display("worst completion %0d cycles, %0d cycles run, %0d snoops to cores without the line",
             worst_latency, cycle, count_stray);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // protocol errors are pulses, so they are caught as they happen
  always @(posedge clk) if (!rst && err_protocol) fail("the slice reported a protocol error");

endmodule
