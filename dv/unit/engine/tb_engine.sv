`include "kmr_defs.vh"

module tb_engine;

  localparam int CLUSTERS = `KMR_CLUSTERS;
  localparam int CORES = `KMR_CORES;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int BEAT_W = `KMR_BEAT_W;
  localparam int MAX_LINES = 64;
  localparam int WB_SLOTS = 32;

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

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  // ports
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
  logic hsnp_valid;
  logic hsnp_ready;
  logic [1:0] hsnp_link;
  logic [63:0] hsnp_msg;
  logic lrsp_valid;
  logic lrsp_ready;
  logic [1:0] lrsp_link;
  logic [63:0] lrsp_msg;
  logic ldat_valid;
  logic ldat_ready;
  logic [1:0] ldat_link;
  logic [`KMR_LDAT_HDR_W-1:0] ldat_hdr;
  logic [BEAT_W-1:0] ldat_beat;
  logic esc_valid;
  logic esc_ready;
  logic [5:0] esc_index;
  logic [LINE_W-1:0] esc_line;
  logic esc_unique;
  logic upgrade_valid;
  logic [5:0] upgrade_index;
  logic upgrade_unique;
  logic grant_valid;
  logic grant_ready;
  logic [5:0] grant_index;
  logic [1:0] grant_state;
  logic grant_err;
  logic grant_beat;
  logic [BEAT_W-1:0] grant_data;
  logic grant_poison;
  logic ack_valid;
  logic ack_ready;
  logic [5:0] ack_index;
  logic wb_valid;
  logic wb_ready;
  logic [LINE_W-1:0] wb_line;
  logic wb_beat;
  logic [BEAT_W-1:0] wb_data;
  logic wb_poison;
  logic evict_valid;
  logic evict_ready;
  logic [LINE_W-1:0] evict_line;
  logic [LINE_W-1:0] wbq_line;
  logic wbq_hit;
  logic [4:0] wbq_index;
  logic wbsnp_valid;
  logic wbsnp_ready;
  logic [4:0] wbsnp_index;
  logic [1:0] wbsnp_link;
  logic [7:0] wbsnp_tag;
  logic [7:0] wbsnp_src_tag;
  logic init_done;
  logic dir_scrub_valid;
  logic [11:0] dir_scrub_set;
  logic [CLUSTERS*`KMR_SF_ERR_W-1:0] err_ce;
  logic [CLUSTERS*`KMR_SF_ERR_W-1:0] err_ue;
  logic [CLUSTERS*11-1:0] err_set;
  logic [`KMR_ENGINE_ERR_SOURCES-1:0] err_protocol;
  logic poison_cluster_valid;
  logic [1:0] poison_cluster;
  logic [LINE_W-1:0] poison_cluster_line;
  logic poison_link_valid;
  logic [1:0] poison_link;
  logic [LINE_W-1:0] poison_link_line;
  logic [CLUSTERS-1:0] perf_lookup;
  logic [CLUSTERS*CORES-1:0] contain_mask;
  logic [CLUSTERS*CORES-1:0] contain_request;
  logic timeout_valid;
  logic timeout_ready;
  logic [1:0] timeout_cluster;
  logic [2:0] timeout_core;
  logic [LINE_W-1:0] timeout_line;
  logic lost_valid;
  logic lost_ready;
  logic [LINE_W-1:0] lost_line;
  int to_core;
  logic [2:0] link_down;

  kmr_engine dut (
      .clk(clk),
      .rst(rst),
      .slice_id(2'd0),
      .socket_id(2'd0),
      .cfg_scrub_interval(24'd1024),
      .cfg_inject_arm(1'b0),
      .cfg_inject_cluster(2'd0),
      .cfg_inject_bit(6'd0),
      .cfg_inject_double(1'b0),
      .m_inject_done(),
      .link_down(link_down),
      .cfg_timeout_core(24'(to_core)),
      .contain_core_mask(contain_mask),
      .m_init_done(init_done),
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
      .s_ln_snp_valid(hsnp_valid),
      .s_ln_snp_ready(hsnp_ready),
      .s_ln_snp_link(hsnp_link),
      .s_ln_snp_msg(hsnp_msg),
      .m_ln_rsp_valid(lrsp_valid),
      .m_ln_rsp_ready(lrsp_ready),
      .m_ln_rsp_link(lrsp_link),
      .m_ln_rsp_msg(lrsp_msg),
      .m_ln_dat_valid(ldat_valid),
      .m_ln_dat_ready(ldat_ready),
      .m_ln_dat_link(ldat_link),
      .m_ln_dat_hdr(ldat_hdr),
      .m_ln_dat_beat(ldat_beat),
      .m_esc_valid(esc_valid),
      .m_esc_ready(esc_ready),
      .m_esc_index(esc_index),
      .m_esc_line(esc_line),
      .m_esc_unique(esc_unique),
      .m_upgrade_valid(upgrade_valid),
      .m_upgrade_index(upgrade_index),
      .m_upgrade_unique(upgrade_unique),
      .s_grant_valid(grant_valid),
      .s_grant_ready(grant_ready),
      .s_grant_index(grant_index),
      .s_grant_state(grant_state),
      .s_grant_err(grant_err),
      .s_grant_beat(grant_beat),
      .s_grant_data(grant_data),
      .s_grant_poison(grant_poison),
      .m_ack_valid(ack_valid),
      .m_ack_ready(ack_ready),
      .m_ack_index(ack_index),
      .m_wb_valid(wb_valid),
      .m_wb_ready(wb_ready),
      .m_wb_line(wb_line),
      .m_wb_beat(wb_beat),
      .m_wb_data(wb_data),
      .m_wb_poison(wb_poison),
      .s_wb_room(!wb_hold),
      .m_evict_valid(evict_valid),
      .m_evict_ready(evict_ready),
      .m_evict_line(evict_line),
      .m_wbq_line(wbq_line),
      .s_wbq_hit(wbq_hit),
      .s_wbq_index(wbq_index),
      .m_wbsnp_valid(wbsnp_valid),
      .m_wbsnp_ready(wbsnp_ready),
      .m_wbsnp_index(wbsnp_index),
      .m_wbsnp_link(wbsnp_link),
      .m_wbsnp_tag(wbsnp_tag),
      .m_wbsnp_src_tag(wbsnp_src_tag),
      .m_dir_scrub_valid(dir_scrub_valid),
      .m_dir_scrub_set(dir_scrub_set),
      .m_err_sf_ce(err_ce),
      .m_err_sf_ue(err_ue),
      .m_err_sf_set(err_set),
      .m_err_protocol(err_protocol),
      .m_err_poison_cluster(poison_cluster_valid),
      .m_err_poison_cluster_id(poison_cluster),
      .m_err_poison_cluster_line(poison_cluster_line),
      .m_err_poison_link(poison_link_valid),
      .m_err_poison_link_id(poison_link),
      .m_err_poison_link_line(poison_link_line),
      .m_perf_lookup(perf_lookup),
      .m_contain_core(contain_request),
      .m_timeout_valid(timeout_valid),
      .m_timeout_ready(timeout_ready),
      .m_timeout_cluster(timeout_cluster),
      .m_timeout_core(timeout_core),
      .m_timeout_line(timeout_line),
      .m_lost_valid(lost_valid),
      .m_lost_ready(lost_ready),
      .m_lost_line(lost_line)
  );

  // the RAS unit holds a requested containment from the next cycle until reset
  bit contained[CLUSTERS][CORES];
  longint contained_at[CLUSTERS][CORES];
  int contain_pulses[CLUSTERS][CORES];
  logic [CLUSTERS*CORES-1:0] contain_force;

  always @(posedge clk) begin
    if (rst) begin
      contain_mask <= '0;
    end else begin
      contain_mask <= contain_mask | contain_request | contain_force;
    end
  end

  // reports of the core timeout and of lines poisoned by containment
  typedef struct {
    int cluster;
    int core;
    int line;
    longint at;
  } timeout_item_t;
  timeout_item_t timeout_q[$];
  int lost_q[$];
  longint lost_at[$];


  // knobs
  int seed;
  int ops_total;
  int pool;
  int snoop_rate;
  int ready_rate;
  int own_home_rate;
  int alias_set;
  int grant_o_rate;
  int evict_delay;
  int answer_delay;
  int ack_delay;
  string mode;
  longint cycle;
  int errors;
  int trace;

  task automatic fail(string text);
    errors++;
    $display("TEST FAILED at cycle %0d: %s", cycle, text);
    if (errors > 5) $finish;
  endtask

  // error events as the engine reports them, per cycle and cluster for the snoop filter
  int protocol_expected;
  int protocol_seen;
  int sf_ce_seen;
  int sf_ue_seen;
  int sf_ce_most;
  int sf_ue_most;

  function automatic int sf_events(logic [CLUSTERS*`KMR_SF_ERR_W-1:0] report, int c);
    return int'(report[c*`KMR_SF_ERR_W+:`KMR_SF_ERR_W]);
  endfunction

  task automatic count_events();
    for (int c = 0; c < CLUSTERS; c++) begin
      sf_ce_seen += sf_events(err_ce, c);
      sf_ue_seen += sf_events(err_ue, c);
      if (sf_events(err_ce, c) > sf_ce_most) sf_ce_most = sf_events(err_ce, c);
      if (sf_events(err_ue, c) > sf_ue_most) sf_ue_most = sf_events(err_ue, c);
    end
    protocol_seen += $countones(err_protocol);
    if (err_protocol != 0 && protocol_seen > protocol_expected)
      fail("protocol error reported by the engine");
  endtask

  // lines of slice 0 and their latest value
  logic [LINE_W-1:0] lines[MAX_LINES];
  longint latest[MAX_LINES];
  longint memory[MAX_LINES];
  bit mem_poison[MAX_LINES];
  bit line_poisoned[MAX_LINES];
  int socket_state[MAX_LINES];
  int line_of[logic [LINE_W-1:0]];
  longint version;

  function automatic logic [LINE_W-1:0] make_line(int home);
    logic [LINE_W-1:0] l;
    logic [1:0] slice;
    l = {$urandom, $urandom};
    l[39:38] = home[1:0];
    l[1:0] = 2'b00;
    slice = `KMR_SLICE_OF(l);
    l[1:0] = slice;
    return l;
  endfunction

  // a line of slice 0 in snoop filter set alias_set, by the rule of the Addresses section
  function automatic logic [LINE_W-1:0] make_alias_line(int home);
    logic [LINE_W-1:0] l;
    l = {$urandom, $urandom};
    l[39:38] = home[1:0];
    l[12:2] = 11'(alias_set) ^ l[23:13] ^ l[34:24];
    l[1:0] = 2'b00;
    l[1:0] = `KMR_SLICE_OF(l);
    return l;
  endfunction

  // a line of slice 0 in a given snoop filter set
  function automatic logic [LINE_W-1:0] make_set_line(int home, int set);
    logic [LINE_W-1:0] l;
    l = {$urandom, $urandom};
    l[39:38] = home[1:0];
    l[12:2] = 11'(set) ^ l[23:13] ^ l[34:24];
    l[1:0] = 2'b00;
    l[1:0] = `KMR_SLICE_OF(l);
    return l;
  endfunction

  function automatic logic [511:0] line_data(longint value);
    return {8{value}};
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
    int fill_state;
    bit cancel;
    bit filled;
    longint issued;
    longint sent_at;
    bit done_early;
    bit poisoned;
  } request_t;

  int state[CLUSTERS][CORES][MAX_LINES];
  longint value[CLUSTERS][CORES][MAX_LINES];
  request_t request[CLUSTERS][CORES];
  bit snoop_out[CLUSTERS][CORES][MAX_LINES];
  int reqid_next[CLUSTERS];
  bit stall_snoop[CLUSTERS][CORES];
  bit stall_ack[CLUSTERS][CORES];
  bit stall_wb[CLUSTERS][CORES];
  bit expect_contain;
  bit snp_hold[CLUSTERS];
  bit poison_beat;
  bit rspd_hold;
  bit wb_hold;
  bit report_hold;
  int late_beats[CLUSTERS][CORES];
  logic [`KMR_CSNP_W-1:0] held_msg_q[$];
  bit poison_ok[MAX_LINES];
  int poisoned_wb[MAX_LINES];
  int poisoned_answer[MAX_LINES];
  int error_fills;
  int error_comps;
  bit wb_beat0_poison;
  longint snp_appeared[CLUSTERS];
  bit snp_was_valid[CLUSTERS];
  bit snp_was_taken[CLUSTERS];
  longint fill_done_at[CLUSTERS][CORES];
  longint ack_at[CLUSTERS][CORES];

  // store loop of the hand-off tests
  localparam int LOOP_ROUNDS = 8;
  localparam int COMPLETION_LIMIT = 4000;
  localparam int HANDOFF_LIMIT = 25;
  bit loop_on;
  bit loop_due[CLUSTERS][CORES];
  int loop_sent[CLUSTERS][CORES];
  longint loop_snooped_at[CLUSTERS][CORES];
  longint loop_completion[$];
  longint loop_acks[$];
  longint loop_worst;
  string loop_worst_core;
  longint loop_gap;
  longint wbgo_at[CLUSTERS][CORES];
  typedef struct {
    int cluster;
    int core;
    int snpid;
    longint at;
  } held_t;
  held_t held_q[$];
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
    int line;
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

  // statistics
  int count_forward;
  int count_cross;
  int count_escalate;
  int count_home_snoop;
  int count_wb;
  int count_evict;
  int count_dataless;
  longint latency_measured;

  // snoop filter evictions seen at the ports, for the directed tests
  int count_evict_snoop;
  int evict_line_q[$];
  longint evict_seen_at[MAX_LINES];
  int sent_evict_q[$];
  longint sent_evict_at[MAX_LINES];
  int sent_wb_q[$];
  longint sent_wb_at[MAX_LINES];
  longint sent_esc_at[MAX_LINES];
  int snoop_answer_data[MAX_LINES];
  int count_wbsnp;
  longint evict_answered_at;
  int inject_snoop;
  int inject_op;
  longint snoop_ended_at[MAX_LINES];

  // remote side
  typedef struct {
    int index;
    int line;
    bit wants_unique;
    longint due;
  } esc_item_t;
  typedef struct {
    bit active;
    int op;
    int tag;
    int link;
    bit [1:0] beats;
  } home_snoop_t;
  typedef struct {
    bit valid;
    logic [LINE_W-1:0] line;
    longint expires;
  } wb_slot_t;

  esc_item_t esc_q[$];
  bit line_busy[MAX_LINES];
  int esc_line_of[64];
  bit esc_out[MAX_LINES];
  home_snoop_t home_snoop[MAX_LINES];
  int grant_beat_q[$];
  int grant_index_q[$];
  int grant_line_q[$];
  int grant_state_q[$];
  wb_slot_t wb_slot[WB_SLOTS];
  int wb_expect_beat;
  int wb_last_beat0_line;
  int acks;
  bit evict_pending[MAX_LINES];
  bit grant_hold[MAX_LINES];
  bit grant_fail[MAX_LINES];
  bit esc_hold;
  bit ack_hold;
  bit lrsp_hold;
  bit esc_unique_of[MAX_LINES];

  // The writeback buffer answers a search in the cycle after it sees the line. The answer is taken
  // in the middle of the search cycle, after the model's updates of that cycle.
  logic search_hit;
  logic [4:0] search_index;

  always @(negedge clk) begin
    search_hit = 1'b0;
    search_index = 5'd0;
    for (int slot = 0; slot < WB_SLOTS; slot++) begin
      if (wb_slot[slot].valid && wb_slot[slot].line == wbq_line) begin
        search_hit = 1'b1;
        search_index = 5'(slot);
      end
    end
  end

  always @(posedge clk) begin
    wbq_hit <= search_hit;
    wbq_index <= search_index;
  end

  function automatic int holders_of(int li, output int exclusive, output int shared);
    exclusive = 0;
    shared = 0;
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int k = 0; k < CORES; k++) begin
        if (contained[c][k]) continue;
        if (state[c][k][li] == CE || state[c][k][li] == CM) exclusive++;
        if (state[c][k][li] == CS) shared++;
      end
    end
    return exclusive + shared;
  endfunction

  // single writer, multiple readers, and the socket covered by the home
  task automatic check_lines();
    int exclusive;
    int shared;
    int total;
    for (int li = 0; li < pool; li++) begin
      total = holders_of(li, exclusive, shared);
      if (evict_pending[li] && total == 0) begin
        evict_pending[li] = 0;
        socket_state[li] = LST_I;
      end
      if (exclusive > 1 || exclusive == 1 && shared > 0)
        fail($sformatf("line %0d: %0d exclusive and %0d shared holders", li, exclusive, shared));
      if (exclusive > 0 && socket_state[li] != LST_O)
        fail($sformatf("line %0d held E or M while the socket holds %0d", li, socket_state[li]));
      if (total > 0 && socket_state[li] == LST_I)
        fail($sformatf("line %0d cached while the home lists the socket as I", li));
    end
  endtask

  // new core operations
  task automatic start_operation(int c, int k);
    int li;
    int op;
    int st;
    logic [`KMR_CREQ_W-1:0] msg;
    li = $urandom_range(pool - 1);
    st = state[c][k][li];
    case (st)
      CI: op = ($urandom_range(1)) ? RU : RS;
      CS: op = ($urandom_range(2) == 0) ? EV : RU;
      CE: begin
        if ($urandom_range(1)) begin
          state[c][k][li] = CM;
          version++;
          value[c][k][li] = version;
          latest[li] = version;
          return;
        end
        op = EV;
      end
      default: begin
        if ($urandom_range(1)) begin
          version++;
          value[c][k][li] = version;
          latest[li] = version;
          return;
        end
        op = WB;
      end
    endcase
    request[c][k] = '{default: 0};
    request[c][k].active = 1;
    request[c][k].op = op;
    request[c][k].line = li;
    request[c][k].reqid = k + 8 * reqid_next[c];
    request[c][k].issued = cycle;
    reqid_next[c] = (reqid_next[c] + 1) % 8;
    msg = '0;
    msg[`KMR_CREQ_LINE] = lines[li];
    msg[`KMR_CREQ_REQID] = 6'(request[c][k].reqid);
    msg[`KMR_CREQ_CORE] = 3'(k);
    msg[`KMR_CREQ_OP] = 2'(op);
    req_q[c].push_back('{msg, cycle});
    ops_issued++;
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
      msg[`KMR_CDATU_POISON] = poison_beat;
      dat_q[c].push_back('{msg, cycle + delay});
    end
  endtask

  // a read completes with its line
  task automatic fill_done(int c, int k, int st, logic [511:0] data, bit error);
    int li;
    li = request[c][k].line;
    if (trace) $display("%0d FILL %0d.%0d state %0d line %0d err %0d", cycle, c, k, st, li, error);
    if (!request[c][k].active || request[c][k].op > RU)
      fail($sformatf("core %0d.%0d filled without a read", c, k));
    if (request[c][k].filled) fail($sformatf("core %0d.%0d filled twice", c, k));
    request[c][k].filled = 1;
    request[c][k].fill_state = st;
    // an error fill grants nothing, so a core that asked from S keeps its copy
    if (error) begin
      if (!request[c][k].poisoned) fail($sformatf("error fill of core %0d.%0d not poisoned", c, k));
    end else begin
      if (line_poisoned[li]) begin
        if (!request[c][k].poisoned) fail($sformatf("fill of poisoned line %0d without poison", li));
      end else if (request[c][k].poisoned) begin
        fail($sformatf("fill of line %0d poisoned", li));
      end else if (data !== line_data(latest[li]))
        fail($sformatf("core %0d.%0d line %0d read %0h, latest %0h", c, k, li, data[63:0],
                       latest[li]));
      if (request[c][k].op == RU && !(st == CE || st == CM))
        fail($sformatf("core %0d.%0d ReadUnique filled in %0d", c, k, st));
      state[c][k][li] = st;
      value[c][k][li] = data[63:0];
      if (request[c][k].op == RU
          && !(mode == "visit" && st == CE && $urandom_range(99) >= visit_store)) begin
        version++;
        state[c][k][li] = CM;
        value[c][k][li] = version;
        latest[li] = version;
      end
    end
    if (error) error_fills++;
    fill_done_at[c][k] = cycle;
    if (mode == "visit" && visit_on) visit_filled(c, k);
    if (mode == "handoff_loop" && loop_on) begin
      loop_completion.push_back(cycle - request[c][k].issued);
      if (cycle - request[c][k].issued > loop_worst) begin
        loop_worst = cycle - request[c][k].issued;
        loop_worst_core = $sformatf("%0d.%0d", c, k);
      end
    end
    if (!stall_ack[c][k] && !contained[c][k])
      send_rsp(c, `KMR_OP_COMP_ACK, request[c][k].reqid, k, 0, 0, 0, 0,
               ack_delay > 0 ? ack_delay : $urandom_range(2, 1));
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
    snoops_to[c][li]++;
    if (contained[c][k] && snp_appeared[c] > contained_at[c][k] + 1)
      fail($sformatf("snoop to core %0d.%0d, contained since cycle %0d", c, k, contained_at[c][k]));
    if (stall_snoop[c][k] || contained[c][k]) begin
      if (trace) $display("%0d SNP %0d.%0d op %0d line %0d held", cycle, c, k, op, li);
      held_q.push_back('{c, k, snpid, cycle});
      held_msg_q.push_back(msg);
      return;
    end
    if (trace) $display("%0d SNP %0d.%0d op %0d line %0d id %0d state %0d for %0d", cycle, c, k,
                        op, li, snpid, state[c][k][li], rk);
    if (snpid[8:7] != 0) fail("snoop id of another slice");
    if (snpid[6:0] >= `KMR_LTT_REQ_ENTRIES + `KMR_LTT_SNP_ENTRIES) begin
      if (op != `KMR_OP_SNP_INV) fail("eviction snoop other than SnpInv");
      if (state[c][k][li] == CI)
        fail($sformatf("eviction SnpInv to core %0d.%0d without line %0d", c, k, li));
      count_evict_snoop++;
      if (evict_seen_at[li] == 0) evict_line_q.push_back(li);
      evict_seen_at[li] = cycle;
    end
    if (snoop_out[c][k][li]) fail($sformatf("second snoop for line %0d at core %0d.%0d", li, c, k));
    if (request[c][k].active && request[c][k].line == li && request[c][k].filled
        && request[c][k].phase == 2)
      fail($sformatf("snoop overtook the CompAck of core %0d.%0d", c, k));
    st = state[c][k][li];
    data = line_data(value[c][k][li]);
    delay = answer_delay > 0 ? answer_delay : $urandom_range(4, 1);
    if (evict_delay > 0 && snpid[6:0] >= `KMR_LTT_REQ_ENTRIES + `KMR_LTT_SNP_ENTRIES)
      delay = evict_delay;
    if (st == CI && op != `KMR_OP_SNP_INV)
      fail($sformatf("snoop %0d to core %0d.%0d that does not hold line %0d", op, c, k, li));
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
        if (request[c][rk].active && request[c][rk].line == li && st != CI)
          fwd_q[c].push_back('{rk, given, data, cycle + delay + 1});
        else if (st != CI) fail("forward to a core without a read");
        if (request[c][k].active && request[c][k].op == WB && request[c][k].line == li
            && state[c][k][li] == CI)
          request[c][k].cancel = 1;
        send_rsp(c, st == CI ? `KMR_OP_SNP_RESP : `KMR_OP_SNP_RESP_FWDED, snpid, k,
                 state[c][k][li], 0, 0, st != CI, delay);
        count_forward++;
      end
      `KMR_OP_SNP_SHARED, `KMR_OP_SNP_UNIQUE: begin
        state[c][k][li] = (op == `KMR_OP_SNP_SHARED && st != CM) ? CS : CI;
        if (st == CI) begin
          send_rsp(c, `KMR_OP_SNP_RESP, snpid, k, CI, 0, 0, 0, delay);
        end else begin
          send_rsp(c, `KMR_OP_SNP_RESP_DATA, snpid, k, state[c][k][li], st == CM, 0, 1, delay);
          send_data(c, snpid, 0, data, late_beats[c][k] > 0 ? late_beats[c][k]
                    : answer_delay > 0 ? delay : delay + $urandom_range(2));
        end
      end
      default: begin
        state[c][k][li] = CI;
        if (st == CM) begin
          send_rsp(c, `KMR_OP_SNP_RESP_DATA, snpid, k, CI, 1, 0, 1, delay);
          send_data(c, snpid, 0, data, late_beats[c][k] > 0 ? late_beats[c][k]
                                                         : delay + $urandom_range(2));
        end else begin
          send_rsp(c, `KMR_OP_SNP_RESP, snpid, k, CI, 0, 0, st != CI, delay);
        end
      end
    endcase
    if (request[c][k].active && request[c][k].op == WB && request[c][k].line == li
        && state[c][k][li] == CI)
      request[c][k].cancel = 1;
    snoop_out[c][k][li] = 1;
    if (mode == "handoff_loop" && loop_on && st != CI && state[c][k][li] == CI
        && loop_sent[c][k] < LOOP_ROUNDS) begin
      loop_due[c][k] = 1;
      loop_snooped_at[c][k] = cycle;
    end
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
    if (trace) $display("%0d RSPD %0d.%0d op %0d state %0d line %0d", cycle, c, k,
                        msg[`KMR_CRSPD_OP], msg[`KMR_CRSPD_STATE], li);
    if (msg[`KMR_CRSPD_ERR]) begin
      error_comps++;
      if (!contained[c][k] || msg[`KMR_CRSPD_OP] != `KMR_OP_COMP || request[c][k].op < WB
          || msg[`KMR_CRSPD_STATE] != CI)
        fail($sformatf("completion with ERR to core %0d.%0d op %0d", c, k, request[c][k].op));
      request[c][k].phase = 3;
    end else if (contained[c][k] && request[c][k].op >= WB && request[c][k].issued > contained_at[c][k]) begin
      fail($sformatf("contained core %0d.%0d got a completion without ERR", c, k));
    end else if (msg[`KMR_CRSPD_OP] == `KMR_OP_WB_GO) begin
      if (request[c][k].op != WB || request[c][k].phase != 0) fail("WbGo without a WriteBack");
      wbgo_at[c][k] = cycle;
      if (stall_wb[c][k] || contained[c][k]) begin
        // the WbData never comes
        request[c][k].phase = 1;
      end else begin
        if (request[c][k].cancel || state[c][k][li] != CM) begin
          send_rsp(c, `KMR_OP_WB_DATA, request[c][k].reqid, k, 0, 0, 1, 0, 1);
        end else begin
          send_rsp(c, `KMR_OP_WB_DATA, request[c][k].reqid, k, 0, 0, 0, 0, 1);
          send_data(c, request[c][k].reqid, 1, line_data(value[c][k][li]),
                    late_beats[c][k] > 0 ? late_beats[c][k] : $urandom_range(3));
          count_wb++;
        end
        state[c][k][li] = CI;
        request[c][k].phase = 2;
      end
    end else if (request[c][k].op == EV) begin
      if (msg[`KMR_CRSPD_STATE] != CI) fail("Comp of an Evict with a state");
      state[c][k][li] = CI;
      request[c][k].phase = 3;
      count_evict++;
      if (request[c][k].done_early) done_arrives(c, request[c][k].reqid);
    end else if (request[c][k].op == RU) begin
      if (msg[`KMR_CRSPD_STATE] != CE || state[c][k][li] != CS)
        fail($sformatf("dataless Comp in %0d to core %0d.%0d in %0d", msg[`KMR_CRSPD_STATE], c,
                       k, state[c][k][li]));
      count_dataless++;
      fill_done(c, k, CE, line_data(value[c][k][li]), 0);
    end else begin
      fail("Comp for a ReadShared");
    end
  endtask

  task automatic fill_beat(int c, logic [`KMR_CDATD_W-1:0] msg);
    int k;
    int beat;
    k = core_of_reqid(c, msg[`KMR_CDATD_REQID]);
    if (k < 0 && extra[c][msg[`KMR_CDATD_REQID]].active) begin
      extra_fill_beat(c, msg[`KMR_CDATD_REQID], msg);
      return;
    end
    if (k < 0 || k != msg[`KMR_CDATD_CORE]) begin
      fail($sformatf("fill for no request, port %0d id %0d", c, msg[`KMR_CDATD_REQID]));
      return;
    end
    beat = msg[`KMR_CDATD_BEAT];
    if (beat == 1 && !request[c][k].beats[0]) fail("fill beat 1 before beat 0");
    if (request[c][k].beats[beat]) fail("fill beat twice");
    request[c][k].beats[beat] = 1;
    request[c][k].data[beat*256+:256] = msg[`KMR_CDATD_DATA];
    if (msg[`KMR_CDATD_POISON]) request[c][k].poisoned = 1;
    if (request[c][k].beats == 2'b11)
      fill_done(c, k, msg[`KMR_CDATD_STATE], request[c][k].data, msg[`KMR_CDATD_ERR]);
  endtask

  task automatic done_arrives(int c, int reqid);
    int k;
    k = core_of_reqid(c, reqid);
    if (k < 0 && extra[c][reqid].active) begin
      if (extra[c][reqid].phase != 3) fail("done before the CompAck of a further read");
      extra[c][reqid].active = 0;
      extra[c][reqid].finished = cycle;
      extra_open--;
      return;
    end
    if (k < 0) begin
      fail($sformatf("done for no request, port %0d id %0d", c, reqid));
      return;
    end
    // an Evict or WriteBack ends at the port with its Comp or WbGo, so its done never comes first
    if ((request[c][k].op == EV || request[c][k].op == WB) && request[c][k].phase == 0) begin
      fail($sformatf("done of core %0d.%0d op %0d before its completion", c, k, request[c][k].op));
      request[c][k].done_early = 1;
      return;
    end
    if (request[c][k].phase != 3 && !contained[c][k])
      fail($sformatf("done before the last message of core %0d.%0d (phase %0d)", c, k,
                     request[c][k].phase));
    request[c][k].active = 0;
    ops_done++;
    idle_after[c][k] = cycle + $urandom_range(6);
  endtask

  // remote side
  task automatic home_snoop_start();
    int li;
    li = $urandom_range(pool - 1);
    if (line_busy[li] || home_snoop[li].active) return;
    home_snoop_issue(li, $urandom_range(2));
  endtask

  task automatic home_snoop_issue(int li, int op);
    logic [63:0] msg;
    msg = '0;
    msg[`KMR_LMSG_LINE] = lines[li];
    msg[`KMR_LMSG_SRC_TAG] = 8'(li);
    msg[`KMR_LMSG_OP] = op == 0 ? `KMR_LOP_SNP_SHARED : op == 1 ? `KMR_LOP_SNP_UNIQUE
        : `KMR_LOP_SNP_INV;
    home_snoop[li] = '{1, op, li, $urandom_range(3), 2'b00};
    line_busy[li] = 1;
    if (trace) $display("%0d HOME SNOOP line %0d op %0d", cycle, li, op);
    hsnp_msg <= msg;
    hsnp_link <= 2'(home_snoop[li].link);
    hsnp_valid <= 1;
    count_home_snoop++;
  endtask

  task automatic home_snoop_end(int li, int kept, bit with_data);
    int exclusive;
    int shared;
    int total;
    if (mode == "visit" && visit_on && li == 0) visit_snoop_answered(with_data);
    total = holders_of(li, exclusive, shared);
    if (trace) $display("%0d HOME SNOOP END line %0d op %0d kept %0d data %0d", cycle, li,
                        home_snoop[li].op, kept, with_data);
    if (home_snoop[li].op != 0 && total != 0)
      fail($sformatf("line %0d still cached after SnpUnique or SnpInv", li));
    // dirty data that no core holds any more must have reached the home, or come with the answer
    if (!with_data && total == 0 && memory[li] != latest[li])
      fail($sformatf("line %0d answered without its dirty data", li));
    if (exclusive != 0) fail($sformatf("line %0d held E or M after a home snoop", li));
    if (kept == LST_S && home_snoop[li].op != 0) fail("socket kept S after an invalidation");
    if (kept == LST_I && total != 0) fail($sformatf("line %0d answered I while cached", li));
    socket_state[li] = (socket_state[li] == LST_I) ? LST_I : kept;
    snoop_ended_at[li] = cycle;
    home_snoop[li].active = 0;
    line_busy[li] = 0;
  endtask

  // stream state driven toward the engine
  bit hsnp_pending;

  task automatic cycle_step();
    if (mode == "rate") begin
      rate_step();
      return;
    end

    // containment, timeout and lost-line reports of the cycle that ended
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int k = 0; k < CORES; k++) begin
        if (contain_request[c*CORES+k]) begin
          contain_pulses[c][k]++;
          if (!expect_contain) fail($sformatf("containment of core %0d.%0d requested", c, k));
        end
        if (contain_mask[c*CORES+k] && !contained[c][k]) begin
          contained[c][k] = 1;
          contained_at[c][k] = cycle;
          if (trace) $display("%0d CONTAINED %0d.%0d", cycle, c, k);
        end
      end
      if (snp_valid[c] && contain_mask[c*CORES+snp_msg[c*`KMR_CSNP_W+58+:3]])
        fail($sformatf("snoop offered to contained core %0d.%0d", c,
                       snp_msg[c*`KMR_CSNP_W+58+:3]));
      if (snp_valid[c] && (!snp_was_valid[c] || snp_was_taken[c])) snp_appeared[c] = cycle;
      snp_was_valid[c] = snp_valid[c];
      snp_was_taken[c] = snp_valid[c] && snp_ready[c];
    end
    if (timeout_valid && timeout_ready) begin
      timeout_q.push_back('{timeout_cluster, timeout_core,
                           line_of.exists(timeout_line) ? line_of[timeout_line] : -1, cycle});
      if (trace) $display("%0d TIMEOUT %0d.%0d line %0d", cycle, timeout_cluster, timeout_core,
                          line_of.exists(timeout_line) ? line_of[timeout_line] : -1);
      if (!expect_contain) fail("core timeout reported");
    end
    if (lost_valid && lost_ready) begin
      lost_q.push_back(line_of.exists(lost_line) ? line_of[lost_line] : -1);
      lost_at.push_back(cycle);
      if (!expect_contain) fail("lost line reported");
    end

    // handshakes of the cycle that ended
    for (int c = 0; c < CLUSTERS; c++) begin
      if (req_valid[c] && req_ready[c]) begin
        int k;
        k = req_q[c][0].msg[`KMR_CREQ_CORE];
        if (trace) $display("%0d REQ %0d.%0d op %0d line %0d id %0d", cycle, c, k,
                            req_q[c][0].msg[`KMR_CREQ_OP], line_of[req_q[c][0].msg[39:0]],
                            req_q[c][0].msg[`KMR_CREQ_REQID]);
        request[c][k].sent_at = cycle - 1;
        if (mode == "latency" && request[c][k].op == RS) latency_measured = -(cycle - 1);
        void'(req_q[c].pop_front());
      end
      if (rspu_valid[c] && rspu_ready[c]) begin
        rsp_item_t item;
        int k;
        item = rsp_q[c].pop_front();
        k = item.core;
        if (trace) $display("%0d RSPU %0d.%0d op %0d id %0d state %0d dirty %0d", cycle, c, k,
                            item.msg[`KMR_CRSPU_OP], item.msg[`KMR_CRSPU_ID],
                            item.msg[`KMR_CRSPU_STATE], item.msg[`KMR_CRSPU_DIRTY]);
        if (item.msg[`KMR_CRSPU_OP] <= `KMR_OP_SNP_RESP_FWDED) snoop_out[c][k] = '{default: 0};
        if (item.msg[`KMR_CRSPU_OP] <= `KMR_OP_SNP_RESP_FWDED
            && item.msg[6:0] >= `KMR_LTT_REQ_ENTRIES + `KMR_LTT_SNP_ENTRIES)
          evict_answered_at = cycle;
        if (item.msg[`KMR_CRSPU_OP] == `KMR_OP_COMP_ACK) begin
          ack_at[c][k] = cycle;
          if (mode == "handoff_loop" && loop_on) loop_acks.push_back(cycle);
          if (!(request[c][k].active && request[c][k].reqid == item.msg[5:0])
              && extra[c][item.msg[5:0]].active)
            extra[c][item.msg[5:0]].phase = 3;
          else request[c][k].phase = 3;
        end
      end
      if (datu_valid[c] && datu_ready[c]) begin
        if (trace) $display("%0d DATU %0d id %0d wb %0d beat %0d", cycle, c,
                            dat_q[c][0].msg[`KMR_CDATU_ID], dat_q[c][0].msg[`KMR_CDATU_WB],
                            dat_q[c][0].msg[`KMR_CDATU_BEAT]);
        void'(dat_q[c].pop_front());
      end
      if (snp_valid[c] && snp_ready[c]) begin
        if (mode == "latency" && latency_measured < 0) latency_measured += cycle - 1;
        snoop_arrives(c, snp_msg[c*`KMR_CSNP_W+:`KMR_CSNP_W]);
      end
      if (rspd_valid[c] && rspd_ready[c]) completion(c, rspd_msg[c*`KMR_CRSPD_W+:`KMR_CRSPD_W]);
      if (datd_valid[c] && datd_ready[c]) fill_beat(c, datd_msg[c*`KMR_CDATD_W+:`KMR_CDATD_W]);
      if (done_valid[c]) begin
        if (trace) $display("%0d DONE %0d id %0d", cycle, c, done_reqid[c*6+:6]);
        done_arrives(c, done_reqid[c*6+:6]);
      end
    end

    // WbData phases: the request is complete once the header and its beats have left, whatever
    // snoop answers of the core for other lines still wait behind them
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int k = 0; k < CORES; k++) begin
        if (request[c][k].active && request[c][k].op == WB && request[c][k].phase == 2) begin
          bit pending;
          pending = 0;
          foreach (rsp_q[c][i])
            if (rsp_q[c][i].msg[`KMR_CRSPU_OP] == `KMR_OP_WB_DATA
                && rsp_q[c][i].msg[5:0] == 6'(request[c][k].reqid))
              pending = 1;
          foreach (dat_q[c][i])
            if (dat_q[c][i].msg[`KMR_CDATU_WB] && dat_q[c][i].msg[263:258] == request[c][k].reqid)
              pending = 1;
          if (!pending) request[c][k].phase = 3;
        end
      end
    end

    // forwarded data inside the clusters
    for (int c = 0; c < CLUSTERS; c++) begin
      while (fwd_q[c].size() > 0 && fwd_q[c][0].due <= cycle) begin
        fwd_item_t item;
        item = fwd_q[c].pop_front();
        fill_done(c, item.core, item.state, item.data, 0);
      end
    end

    // remote side handshakes
    if (hsnp_valid && hsnp_ready) hsnp_valid <= 0;
    // the remote side model sends every escalation as the engine hands it over
    if (upgrade_valid && int'(upgrade_index) >= `KMR_LTT_REQ_ENTRIES)
      fail($sformatf("%s asked for an entry that is not a request",
                     upgrade_unique ? "RdUnique" : "RdShared"));
    if (esc_valid && esc_ready) begin
      int li;
      li = line_of.exists(esc_line) ? line_of[esc_line] : -1;
      if (li < 0) fail("escalation of an unknown line");
      else begin
        if (esc_out[li]) fail($sformatf("second escalation of line %0d", li));
        begin
          int exclusive;
          int shared;
          if (socket_state[li] == LST_O && holders_of(li, exclusive, shared) > 0)
            fail($sformatf("line %0d escalated while the socket holds it in O", li));
        end
        esc_out[li] = 1;
        sent_esc_at[li] = cycle;
        if (trace) $display("%0d ESC index %0d line %0d unique %0d", cycle, esc_index, li, esc_unique);
        esc_line_of[esc_index] = li;
        esc_unique_of[li] = esc_unique;
        esc_q.push_back('{esc_index, li, esc_unique, cycle + $urandom_range(40, 8)});
        count_escalate++;
        if (mode == "visit" && visit_on && li == 0) visit_escalated();
      end
    end
    if (grant_valid && grant_ready) begin
      void'(grant_beat_q.pop_front());
      void'(grant_index_q.pop_front());
      void'(grant_line_q.pop_front());
      void'(grant_state_q.pop_front());
    end
    if (ack_valid && ack_ready) begin
      int li;
      li = esc_line_of[ack_index];
      if (!line_busy[li] || !esc_out[li]) fail("m_ack without a grant");
      line_busy[li] = 0;
      esc_out[li] = 0;
      acks++;
    end
    if (wb_valid && wb_ready) begin
      int li;
      li = line_of[wb_line];
      if (wb_beat != 1'(wb_expect_beat)) fail("m_wb beats out of order");
      if (wb_beat == 0) begin
        wb_last_beat0_line = li;
        wb_beat0_poison = wb_poison;
        if (wb_poison) begin
          if (!poison_ok[li]) fail($sformatf("m_wb of line %0d poisoned", li));
        end else if (wb_data !== line_data(latest[li])[255:0]) fail("m_wb data is not the latest");
      end else begin
        if (wb_last_beat0_line != li) fail("m_wb beat 1 of another line");
        if (wb_poison != wb_beat0_poison) fail("m_wb with one beat poisoned");
        sent_wb_q.push_back(li);
        sent_wb_at[li] = cycle;
        memory[li] = latest[li];
        mem_poison[li] = wb_poison;
        if (wb_poison) begin
          poisoned_wb[li]++;
          line_poisoned[li] = 1;
        end
        socket_state[li] = LST_I;
        for (int slot = 0; slot < WB_SLOTS; slot++) begin
          if (!wb_slot[slot].valid) begin
            wb_slot[slot] = '{1, lines[li], cycle + 60};
            break;
          end
        end
      end
      wb_expect_beat = 1 - wb_expect_beat;
    end else if (wb_expect_beat == 1) begin
      fail("m_wb beats not back to back");
    end
    if (evict_valid && evict_ready) begin
      int li;
      li = line_of[evict_line];
      if (esc_out[li]) fail($sformatf("Evict of line %0d behind its escalation", li));
      evict_pending[li] = 1;
      sent_evict_q.push_back(li);
      sent_evict_at[li] = cycle;
    end
    if (wbsnp_valid && wbsnp_ready) begin
      int li;
      li = wbsnp_tag;
      count_wbsnp++;
      if (!home_snoop[li].active) fail("m_wbsnp without a snoop");
      else home_snoop_end(li, LST_I, 1);
    end
    if (lrsp_valid && lrsp_ready) begin
      int li;
      li = lrsp_msg[`KMR_LMSG_TAG];
      if (!home_snoop[li].active || lrsp_msg[`KMR_LMSG_LINE] != lines[li]) fail("SnpResp without a snoop");
      else if (lrsp_link != 2'(home_snoop[li].link)) fail("SnpResp on another link");
      else home_snoop_end(li, lrsp_msg[`KMR_LMSG_STATE], 0);
    end
    if (ldat_valid && ldat_ready) begin
      int li;
      int beat;
      li = ldat_hdr[`KMR_LDAT_TAG];
      beat = ldat_hdr[`KMR_LDAT_BEAT];
      if (!home_snoop[li].active) fail("SnpRespData without a snoop");
      else begin
        if (ldat_hdr[`KMR_LDAT_POISON]) begin
          if (!poison_ok[li]) fail($sformatf("SnpRespData of line %0d poisoned", li));
        end else if (ldat_beat !== line_data(latest[li])[beat*256+:256])
          fail($sformatf("SnpRespData of line %0d is not the latest", li));
        home_snoop[li].beats[beat] = 1;
        if (home_snoop[li].beats == 2'b11) begin
          memory[li] = latest[li];
          mem_poison[li] = ldat_hdr[`KMR_LDAT_POISON];
          if (ldat_hdr[`KMR_LDAT_POISON]) begin
            poisoned_answer[li]++;
            line_poisoned[li] = 1;
          end
          snoop_answer_data[li]++;
          home_snoop_end(li, LST_I, 1);
        end
      end
    end
    for (int slot = 0; slot < WB_SLOTS; slot++)
      if (wb_slot[slot].valid && wb_slot[slot].expires < cycle) wb_slot[slot].valid = 0;

    // grants
    if (grant_beat_q.size() == 0) begin
      foreach (esc_q[i]) begin
        if (esc_q[i].due <= cycle && !line_busy[esc_q[i].line] && !grant_hold[esc_q[i].line]) begin
          int li;
          int st;
          li = esc_q[i].line;
          if (grant_o_rate == 50) st = (esc_q[i].wants_unique || $urandom_range(1)) ? LST_O : LST_S;
          else st = (esc_q[i].wants_unique || $urandom_range(99) < grant_o_rate) ? LST_O : LST_S;
          line_busy[li] = 1;
          if (grant_fail[li]) st = LST_I;
          else socket_state[li] = st;
          evict_pending[li] = 0;
          if (trace)
            $display("%0d GRANT line %0d state %0d err %0d", cycle, li, st, grant_fail[li]);
          // the home has finished the socket's writeback of the line before it grants it again
          for (int slot = 0; slot < WB_SLOTS; slot++)
            if (wb_slot[slot].valid && wb_slot[slot].line == lines[li]) wb_slot[slot].valid = 0;
          for (int beat = 0; beat < 2; beat++) begin
            grant_beat_q.push_back(beat);
            grant_index_q.push_back(esc_q[i].index);
            grant_line_q.push_back(li);
            grant_state_q.push_back(st);
          end
          esc_q.delete(i);
          break;
        end
      end
    end

    // home snoops, a scripted SnpUnique first
    if (!hsnp_valid && inject_snoop >= 0) begin
      home_snoop_issue(inject_snoop, inject_op);
      inject_snoop = -1;
    end else if (!hsnp_valid && snoop_rate > 0 && $urandom_range(999) < snoop_rate) home_snoop_start();

    if (mode == "visit" && visit_on) visit_step();

    // a looping core stores again once its copy is gone and its last request has ended
    if (mode == "handoff_loop" && loop_on) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int k = 0; k < CORES; k++) begin
          if (loop_due[c][k] && !request[c][k].active) begin
            loop_due[c][k] = 0;
            if (cycle - loop_snooped_at[c][k] > loop_gap) loop_gap = cycle - loop_snooped_at[c][k];
            loop_sent[c][k]++;
            issue(c, k, RU, 0);
          end
        end
      end
    end

    // new operations
    if (ops_issued < ops_total) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int k = 0; k < CORES; k++) begin
          if (!request[c][k].active && idle_after[c][k] <= cycle && ops_issued < ops_total
              && $urandom_range(99) < 20) begin
            if (mode != "latency") start_operation(c, k);
          end
        end
      end
    end

    check_lines();
  endtask

  // decisions, traced, and the requests that repeat a lookup that an ending operation of their
  // line made stale
  int count_stale;

  always @(posedge clk) begin
    if (!rst && dut.u_ltt.decide && int'(dut.u_ltt.s_rec_index) < `KMR_LTT_REQ_ENTRIES
        && dut.u_ltt.u_decision.u_decide.s_stale && dut.u_ltt.d_phase == 3'd2)
      count_stale++;
    if (trace && dut.u_ltt.decide)
      $display("%0d DECIDE entry %0d line %0d phase %0d cluster %0d core %0d op %0d snoop %h spec %0d.%0d op %0d esc %0d presence %h state %h hit %b cam %0d first %0d",
               cycle, dut.u_ltt.s_rec_index,
               line_of.exists(dut.u_ltt.s_rec_line) ? line_of[dut.u_ltt.s_rec_line] : -1,
               dut.u_ltt.d_phase, dut.u_ltt.u_decision.u_decide.s_cluster, dut.u_ltt.u_decision.u_decide.s_core,
               dut.u_ltt.u_decision.u_decide.s_op, dut.u_ltt.d_snoop, dut.u_ltt.d_spec_cluster,
               dut.u_ltt.d_spec_core, dut.u_ltt.d_spec_op, dut.u_ltt.d_escalated,
               dut.u_ltt.s_rec_presence, dut.u_ltt.s_rec_state, dut.u_ltt.s_rec_hit,
               dut.u_ltt.s_rec_cam_hit, dut.u_ltt.u_decision.u_decide.s_first);
  end

  always @(posedge clk) begin
    if (trace >= 2 && dut.u_lookup.search)
      $display("%0d SEARCH entry %0d line %0d hit %0d", cycle, dut.u_lookup.c_index,
               line_of.exists(dut.u_lookup.c_line) ? line_of[dut.u_lookup.c_line] : -1,
               dut.u_lookup.cam_hit);
    if (trace >= 2 && dut.remove_valid)
      $display("%0d REMOVE entry %0d", cycle, dut.remove_index);
    if (trace >= 2 && dut.u_ltt.m_upd_valid && dut.u_ltt.s_upd_space)
      $display("%0d UPD cluster %0d set %0h way %0d mask %h value %h", cycle,
               dut.u_ltt.m_upd_cluster, dut.u_ltt.m_upd_set, dut.u_ltt.m_upd_way,
               dut.u_ltt.m_upd_mask, dut.u_ltt.m_upd_value);
    if (trace >= 2 && |dut.u_ltt.m_dec_write_valid)
      $display("%0d DECWRITE valid %b way %h mask %h value %h", cycle, dut.u_ltt.m_dec_write_valid,
               dut.u_ltt.m_dec_write_way, dut.u_ltt.m_dec_write_mask, dut.u_ltt.m_dec_write_value);
  end

  // drive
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
        snp_ready[c] <= !snp_hold[c] && $urandom_range(99) < ready_rate;
        rspd_ready[c] <= !rspd_hold && $urandom_range(99) < ready_rate;
        datd_ready[c] <= $urandom_range(99) < ready_rate;
      end
      grant_valid <= grant_beat_q.size() > 0;
      if (grant_beat_q.size() > 0) begin
        grant_index <= 6'(grant_index_q[0]);
        grant_beat <= 1'(grant_beat_q[0]);
        grant_state <= 2'(grant_state_q[0]);
        grant_data <= line_data(memory[grant_line_q[0]])[grant_beat_q[0]*256+:256];
        grant_err <= 0;
        grant_poison <= mem_poison[grant_line_q[0]];
        // error completion: no state, zero data, both beats poisoned
        if (grant_fail[grant_line_q[0]]) begin
          grant_data <= '0;
          grant_err <= 1;
          grant_poison <= 1;
        end
      end
      esc_ready <= !esc_hold && $urandom_range(99) < ready_rate;
      ack_ready <= !ack_hold && $urandom_range(99) < ready_rate;
      wb_ready <= wb_expect_beat == 1 || !wb_hold && $urandom_range(99) < ready_rate;
      evict_ready <= $urandom_range(99) < ready_rate;
      timeout_ready <= !report_hold && $urandom_range(99) < ready_rate;
      lost_ready <= $urandom_range(99) < ready_rate;
      wbsnp_ready <= $urandom_range(99) < ready_rate;
      lrsp_ready <= !lrsp_hold && $urandom_range(99) < ready_rate;
      ldat_ready <= $urandom_range(99) < ready_rate;
      cycle++;
      count_events();
      if ((mode.substr(0, 4) == "evict" || mode.substr(0, 4) == "bcast" || mode == "park_cycle"
          || mode == "park_order" || mode.substr(0, 10) == "snoop_order"
          || mode.substr(0, 8) == "lost_home" || mode == "error_grant"
          || mode == "poison_line" || mode == "unique_snoop" || mode.substr(0, 5) == "count_"
          || mode.substr(0, 6) == "handoff"
          || mode.substr(0, 7) == "straddle" || mode == "visit" || mode == "kept_fill"
          || expect_contain)
          && cycle > 200000) begin
        fail("directed test still running after 200000 cycles");
        $finish;
      end
    end
  end

  // the intra-cluster forward, measured from the request on the port to the snoop on the port
  task automatic latency_test();
    int li;
    li = 0;
    // core 0 of cluster 1 takes the line in M
    request[1][0] = '{default: 0};
    request[1][0].active = 1;
    request[1][0].op = RU;
    request[1][0].line = li;
    request[1][0].reqid = 0;
    req_q[1].push_back('{{2'(RU), 3'd0, 6'd0, lines[li]}, cycle});
    ops_issued++;
    wait (ops_done == 1);
    repeat (50) @(posedge clk);
    latency_measured = 0;
    request[1][3] = '{default: 0};
    request[1][3].active = 1;
    request[1][3].op = RS;
    request[1][3].line = li;
    request[1][3].reqid = 3;
    req_q[1].push_back('{{2'(RS), 3'd3, 6'd3, lines[li]}, cycle});
    ops_issued++;
    wait (ops_done == 2);
    repeat (20) @(posedge clk);
    $display("idle intra-cluster forward: %0d cycles from s_cl_req_valid to m_cl_snp_valid",
             latency_measured);
    if (latency_measured <= 0 || latency_measured > 11)
      fail($sformatf("forward latency %0d cycles exceeds the engine's share of 11",
                     latency_measured));
  endtask

  // a double-bit error in one snoop filter entry of cluster 0, through the macro storage
  localparam int SF_ENTRY_W = 44;
  localparam int SF_BANKS = 8;
  localparam int SF_COLUMNS = 4;

  event inject_event;
  int flip_bank;
  int flip_row;
  int flip_count;
  int flip_column[4];
  int flip_bit[4];

  for (genvar bank = 0; bank < SF_BANKS; bank++) begin : g_inject_bank
    for (genvar column = 0; column < SF_COLUMNS; column++) begin : g_inject_column
      always @(inject_event) begin
        for (int flip = 0; flip < flip_count; flip++) begin
          if (flip_bank == bank && flip_column[flip] == column) begin
            dut.u_lookup.g_cluster[0].u_array.g_bank[bank].u_ram.g_macros.g_row[0].g_column[column]
                .g_256x256.u_macro.memory[flip_row][flip_bit[flip]] =
                ~dut.u_lookup.g_cluster[0].u_array.g_bank[bank].u_ram.g_macros.g_row[0]
                .g_column[column].g_256x256.u_macro.memory[flip_row][flip_bit[flip]];
          end
        end
      end
    end
  end

  // two flipped tag bits make the entry of one way of the alias set uncorrectable
  task automatic flip_way(int way);
    flip_ways(way, way + 1, 2);
  endtask

  // tag bits 0 to bits-1 flipped in each way from first up to last-1, all at once
  task automatic flip_ways(int first, int last, int bits);
    flip_bank  = alias_set % SF_BANKS;
    flip_row   = alias_set / SF_BANKS;
    flip_count = 0;
    for (int way = first; way < last; way++) begin
      for (int flip = 0; flip < bits; flip++) begin
        flip_column[flip_count] = (way * SF_ENTRY_W + flip) / 256;
        flip_bit[flip_count] = (way * SF_ENTRY_W + flip) % 256;
        flip_count++;
      end
    end
    ->inject_event;
  endtask

  // snoops for each line and cluster, for the broadcast test
  int snoops_to[CLUSTERS][MAX_LINES];

  // scripted requests for the directed tests
  task automatic issue(int c, int k, int op, int li);
    request[c][k] = '{default: 0};
    request[c][k].active = 1;
    request[c][k].op = op;
    request[c][k].line = li;
    request[c][k].reqid = k + 8 * reqid_next[c];
    request[c][k].issued = cycle;
    reqid_next[c] = (reqid_next[c] + 1) % 8;
    req_q[c].push_back('{{2'(op), 3'(k), 6'(request[c][k].reqid), lines[li]}, cycle});
    ops_issued++;
  endtask

  // further reads of a core to other lines, keyed by request id, for the parking test
  typedef struct {
    bit active;
    int core;
    int line;
    int phase;
    bit [1:0] beats;
    logic [511:0] data;
    longint issued;
    longint finished;
  } extra_t;
  extra_t extra[CLUSTERS][64];
  int extra_reqid[CLUSTERS];
  int extra_open;

  task automatic issue_extra(int c, int k, int li);
    int id;
    id = 16 + extra_reqid[c];
    extra_reqid[c] = (extra_reqid[c] + 1) % 48;
    if (extra[c][id].active) fail("request id of a further read still in use");
    extra[c][id] = '{1, k, li, 0, 2'b00, '0, cycle, 0};
    extra_open++;
    req_q[c].push_back('{{2'(RS), 3'(k), 6'(id), lines[li]}, cycle});
  endtask

  task automatic extra_fill_beat(int c, int id, logic [`KMR_CDATD_W-1:0] msg);
    int k;
    int li;
    int beat;
    k = extra[c][id].core;
    li = extra[c][id].line;
    beat = msg[`KMR_CDATD_BEAT];
    if (msg[`KMR_CDATD_CORE] != k) fail("fill of a further read to another core");
    if (extra[c][id].beats[beat]) fail("fill beat twice");
    extra[c][id].beats[beat] = 1;
    extra[c][id].data[beat*256+:256] = msg[`KMR_CDATD_DATA];
    if (extra[c][id].beats != 2'b11) return;
    if (trace) $display("%0d FILL %0d.%0d state %0d line %0d id %0d", cycle, c, k,
                        msg[`KMR_CDATD_STATE], li, id);
    if (msg[`KMR_CDATD_ERR]) fail("error fill of a further read");
    if (extra[c][id].data !== line_data(latest[li]))
      fail($sformatf("core %0d.%0d line %0d read %0h, latest %0h", c, k, li,
                     extra[c][id].data[63:0], latest[li]));
    state[c][k][li] = msg[`KMR_CDATD_STATE];
    value[c][k][li] = extra[c][id].data[63:0];
    send_rsp(c, `KMR_OP_COMP_ACK, id, k, 0, 0, 0, 0, $urandom_range(2, 1));
    extra[c][id].phase = 2;
  endtask

  task automatic wait_quiet();
    bit busy;
    do begin
      @(posedge clk);
      busy = ops_done < ops_issued || hsnp_valid || extra_open > 0;
      for (int li = 0; li < pool; li++) if (home_snoop[li].active) busy = 1;
    end while (busy);
    repeat (100) @(posedge clk);
  endtask

  // Twenty lines fill the twenty ways of one set in cluster 0 and a read of a twenty-first line
  // evicts one of them. Variant "snoop" sends a home SnpUnique for the victim and variant "request"
  // a read of the victim from cluster 1, both while its back-invalidation is still unanswered.
  task automatic evict_test(bit dirty, string variant);
    int victim;
    bit own;
    own = lines[0][39:38] == 2'd0;
    for (int li = 0; li < 20; li++) begin
      issue(0, li % CORES, dirty ? RU : RS, li);
      wait_quiet();
    end
    if (count_evict_snoop != 0) fail("eviction before the set was full");
    if (variant != "none") evict_delay = 30;
    issue(0, 0, RS, 20);
    if (variant != "none") begin
      wait (evict_line_q.size() > 0);
      if (variant == "snoop") inject_snoop = evict_line_q[0];
      else issue(1, 0, RS, evict_line_q[0]);
    end
    wait_quiet();

    if (evict_line_q.size() != 1) begin
      fail($sformatf("%0d lines evicted instead of one", evict_line_q.size()));
      return;
    end
    victim = evict_line_q[0];
    $display("victim line %0d, %0d eviction snoops, %0d Evicts, %0d writebacks", victim,
             count_evict_snoop, sent_evict_q.size(), sent_wb_q.size());
    if (victim >= 20) fail("the new line was evicted");
    if (count_evict_snoop != 1) fail("the victim's single holder was not snooped exactly once");
    for (int k = 0; k < CORES; k++)
      if (state[0][k][victim] != CI) fail("the victim is still cached in cluster 0");
    if (state[0][0][20] == CI) fail("the new line was not filled");
    if (variant == "snoop") begin
      if (snoop_ended_at[victim] <= evict_answered_at)
        fail("the home snoop was answered before the back-invalidation");
      if (dirty && snoop_answer_data[victim] != 1)
        fail("the home snoop was not answered with the eviction's data");
      if (dirty && (sent_wb_q.size() != 0 || count_wbsnp != 0))
        fail("the eviction wrote back a line that the home snoop took");
    end else if (dirty) begin
      if (sent_wb_q.size() != 1 || sent_wb_q[0] != victim) fail("dirty victim not written back");
      if (sent_evict_q.size() != 0) fail("Evict for a dirty victim");
    end else if (own) begin
      if (sent_wb_q.size() != 0 || sent_evict_q.size() != 0)
        fail("a clean victim of a home line left the socket with a message");
    end else begin
      if (sent_evict_q.size() != 1 || sent_evict_q[0] != victim) fail("no Evict for the clean victim");
      if (sent_wb_q.size() != 0) fail("writeback of a clean victim");
    end
    if (variant == "request") begin
      if (state[1][0][victim] == CI) fail("the read of the victim was not filled");
      if (dirty && !(sent_esc_at[victim] > sent_wb_at[victim]))
        fail("the read of the victim escalated before the eviction's writeback");
      if (!dirty && !own && !(sent_esc_at[victim] > sent_evict_at[victim]))
        fail("the read of the victim escalated before the eviction's Evict");
    end
  endtask

  // Core 0.0 reads line 0, its entry in way 0 of the set then takes a double-bit error, and a
  // ReadUnique of core 1.0 must snoop all eight cores of cluster 0 before it escalates.
  task automatic bcast_test();
    issue(0, 0, RS, 0);
    wait_quiet();
    if (state[0][0][0] == CI) fail("line 0 not filled");
    repeat (200) @(posedge clk);
    flip_way(0);
    for (int k = 0; k < CORES; k++) snoops_to[0][0] = 0;
    issue(1, 0, RU, 0);
    wait_quiet();
    $display("broadcast: %0d snoops to cluster 0, %0d Evicts, %0d escalations", snoops_to[0][0],
             sent_evict_q.size(), count_escalate);
    if (snoops_to[0][0] != CORES) fail("the broadcast snoop did not reach the eight cores once each");
    if (state[0][0][0] != CI) fail("core 0.0 still holds the line");
    if (state[1][0][0] != CE && state[1][0][0] != CM) fail("the ReadUnique was not filled");
    if (sent_evict_q.size() != 1 || sent_evict_q[0] != 0) fail("no Evict for the socket's last copy");
    else if (!(sent_esc_at[0] > sent_evict_at[0])) fail("escalated before the Evict");
  endtask

  // Twenty reads of cluster 1 hold every way of the alias set while their grants are held back, and
  // the entry of line 21 in way 0 of cluster 0 is lost. A read of line 20 from cluster 1 snoops
  // cluster 0 whole and parks. Core 0.5 then reads line 20, is granted O and takes way 1 of cluster
  // 0, whose entry is lost in turn. When a way comes free, the parked read must snoop cluster 0
  // whole again and find core 0.5 instead of escalating.
  task automatic bcast_park_test();
    int id_parked;
    int escalations_before;
    int snoops_before;
    issue(0, 0, RS, 21);
    wait_quiet();
    repeat (200) @(posedge clk);
    flip_way(0);
    for (int li = 0; li < 20; li++) grant_hold[li] = 1;
    escalations_before = count_escalate;
    for (int li = 0; li < 20; li++) issue_extra(1, li % CORES, li);
    wait (count_escalate == escalations_before + 20);
    repeat (50) @(posedge clk);

    // the read that snoops cluster 0 and parks
    id_parked = 16 + extra_reqid[1];
    issue_extra(1, 0, 20);
    repeat (300) @(posedge clk);
    if (snoops_to[0][20] != CORES) fail("the read of line 20 did not snoop cluster 0 whole");
    if (extra[1][id_parked].phase != 0) fail("the read of line 20 did not park");

    // core 0.5 takes the line, and its entry is lost
    issue(0, 5, RS, 20);
    wait (!request[0][5].active);
    if (state[0][5][20] != CE) fail("core 0.5 was not filled in E");
    repeat (200) @(posedge clk);
    flip_way(1);
    snoops_before = snoops_to[0][20];

    grant_hold[0] = 0;
    wait (extra[1][id_parked].phase != 0);
    for (int li = 0; li < 20; li++) grant_hold[li] = 0;
    wait_quiet();
    $display("bcast_park: %0d snoops of line 20 to cluster 0 after core 0.5 took it, %0d escalations",
             snoops_to[0][20] - snoops_before, count_escalate - escalations_before);
    if (snoops_to[0][20] - snoops_before != CORES)
      fail("the woken read did not snoop cluster 0 whole again");
    if (state[0][5][20] == CE || state[0][5][20] == CM) fail("core 0.5 kept the line in E");
  endtask

  // Cores 0.0 and 0.1 hold line 0 and core 0.3 holds line 1 when both entries of cluster 0 are
  // lost, so the broadcast way counts two lines. A ReadUnique of line 0 finds it at both cores in
  // one broadcast snoop, which lowers the count once, so line 1 stays covered and a ReadUnique of
  // line 1 from cluster 2 must still snoop all eight cores of cluster 0.
  task automatic bcast_two_test();
    issue(0, 0, RS, 0);
    wait_quiet();
    issue(0, 1, RS, 0);
    wait_quiet();
    if (state[0][0][0] != CS || state[0][1][0] != CS) fail("line 0 not held in S by cores 0.0 and 0.1");
    repeat (200) @(posedge clk);
    flip_way(0);
    issue(1, 0, RS, 2);
    wait_quiet();

    issue(0, 3, RU, 1);
    wait_quiet();
    if (state[0][3][1] != CM) fail("line 1 not held in M by core 0.3");
    repeat (200) @(posedge clk);
    flip_way(1);
    issue(1, 1, RS, 3);
    wait_quiet();

    for (int c = 0; c < CLUSTERS; c++) snoops_to[c][0] = 0;
    issue(1, 2, RU, 0);
    wait_quiet();
    $display("line 0: %0d snoops to cluster 0", snoops_to[0][0]);
    if (snoops_to[0][0] != CORES) fail("line 0 was not snooped at the eight cores of cluster 0");
    if (state[0][0][0] != CI || state[0][1][0] != CI) fail("line 0 is still cached in cluster 0");

    for (int c = 0; c < CLUSTERS; c++) snoops_to[c][1] = 0;
    issue(2, 0, RU, 1);
    wait_quiet();
    $display("line 1: %0d snoops to cluster 0", snoops_to[0][1]);
    if (snoops_to[0][1] != CORES) fail("line 1 was not snooped at the eight cores of cluster 0");
    if (state[0][3][1] != CI) fail("core 0.3 still holds line 1");
    if (state[2][0][1] != CM) fail("the ReadUnique of line 1 was not filled");
  endtask

  // Line 0 is homed here. Core 0.0 reads it with ReadUnique, is granted O and stores, and the
  // ReadShared reads of cores 0.1 and 2.0 wait behind it, so the first read keeps its clean line
  // when it ends. Core 0.0 passes its dirty copy to core 0.1 by the forward, and the entry of the
  // line in cluster 0 is made uncorrectable before core 0.0 answers. The read of core 2.0 then
  // finds only the broadcast way, takes the dirty line from core 0.1 in its broadcast snoop and
  // sends it home, and must be filled with the value of that store, not with the kept line.
  task automatic bcast_kept_test();
    if (lines[0][39:38] != 2'd0) fail("line 0 is not homed at this socket");
    grant_hold[0] = 1;
    issue(0, 0, RU, 0);
    wait (esc_out[0]);
    issue(0, 1, RS, 0);
    repeat (30) @(posedge clk);
    issue(2, 0, RS, 0);
    repeat (30) @(posedge clk);

    stall_snoop[0][0] = 1;
    grant_hold[0] = 0;
    wait (held_q.size() == 1);
    if (state[0][0][0] != CM) fail("core 0.0 did not store to line 0");
    repeat (50) @(posedge clk);
    flip_way(0);
    repeat (5) @(posedge clk);
    release_snoop(0);
    wait_quiet();

    $display("kept line: %0d snoops to cluster 0, %0d writebacks, %0d escalations",
             snoops_to[0][0], sent_wb_q.size(), count_escalate);
    if (state[0][1][0] != CI) fail("core 0.1 still holds line 0");
    if (sent_wb_q.size() != 1 || sent_wb_q[0] != 0) fail("the dirty line of core 0.1 did not go home");
    if (state[2][0][0] == CI) fail("the read of core 2.0 was not filled");
    else if (value[2][0][0] != latest[0])
      fail($sformatf("core 2.0 holds %0d, latest %0d", value[2][0][0], latest[0]));
    if (error_fills != 0) fail("error fill");
  endtask

  // Lines 0 and 1 take two ways of the alias set in cluster 0, and both entries then take a
  // single-bit error at once. The read of line 2 finds both in one set read, and each is counted.
  // Double errors placed in the same two ways are found by the read of line 3 in the same way.
  task automatic count_ways_test();
    logic [10:0] set_seen;
    issue(0, 0, RS, 0);
    wait_quiet();
    issue(0, 1, RS, 1);
    wait_quiet();
    repeat (200) @(posedge clk);
    flip_ways(0, 2, 1);
    issue(0, 2, RS, 2);
    wait_quiet();
    $display("single errors in two ways: %0d SF_CE events, at most %0d in one cycle", sf_ce_seen,
             sf_ce_most);
    if (sf_ce_seen != 2 || sf_ce_most != 2)
      fail("two corrected ways of one set read were not counted as two events of one cycle");
    if (sf_ue_seen != 0) fail("an uncorrectable error reported for single-bit errors");
    if (state[0][2][2] == CI) fail("line 2 not filled");

    repeat (200) @(posedge clk);
    flip_ways(0, 2, 2);
    issue(0, 3, RS, 3);
    wait_quiet();
    $display("double errors in two ways: %0d SF_UE events, at most %0d in one cycle", sf_ue_seen,
             sf_ue_most);
    if (sf_ue_seen != 2 || sf_ue_most != 2)
      fail("two uncorrectable ways of one set read were not counted as two events of one cycle");
    if (sf_ce_seen != 2) fail("a corrected error reported for double-bit errors");
    if (state[0][3][3] == CI) fail("line 3 not filled");
  endtask

  // A RSP up with an undefined opcode and a home snoop with an undefined opcode are two protocol
  // errors of the engine. They are offered at nine offsets around each other, so that in some
  // rounds both are found in one cycle, and all eighteen must be counted.
  task automatic count_protocol_test();
    for (int offset = -4; offset <= 4; offset++) begin
      protocol_expected += 2;
      fork
        begin
          logic [`KMR_CRSPU_W-1:0] msg;
          if (offset > 0) repeat (offset) @(posedge clk);
          msg = '0;
          msg[`KMR_CRSPU_OP] = 3'd7;
          rsp_q[0].push_back('{msg, cycle, 0, 0});
        end
        begin
          logic [63:0] msg;
          if (offset < 0) repeat (-offset) @(posedge clk);
          msg = '0;
          msg[`KMR_LMSG_LINE] = lines[0];
          msg[`KMR_LMSG_OP] = 4'd15;
          hsnp_msg <= msg;
          hsnp_link <= 2'd1;
          hsnp_valid <= 1;
        end
      join
      repeat (50) @(posedge clk);
    end
    $display("%0d protocol errors given, %0d counted", protocol_expected, protocol_seen);
    if (protocol_seen != protocol_expected) fail("protocol errors of one cycle were not all counted");
  endtask

  // Cluster 0 holds lines 0 to 19 and cluster 1 lines 20 to 39 in one set, and cluster 2 holds
  // lines 0 to 19 too. Sixteen reads of cluster 2 take every eviction entry with slow
  // back-invalidations, and then cluster 1 reads lines 0 to 19 while cluster 0 reads lines 20 to
  // 39, so that every way of both sets belongs to a line that a waiting read of the other cluster
  // wants. Every read must finish.
  task automatic park_cycle_test();
    longint start;
    longint worst;
    for (int li = 0; li < 20; li++) begin
      issue(0, li % CORES, RS, li);
      wait_quiet();
    end
    for (int li = 20; li < 40; li++) begin
      issue(1, li % CORES, RS, li);
      wait_quiet();
    end
    for (int li = 0; li < 20; li++) begin
      issue(2, li % CORES, RS, li);
      wait_quiet();
    end
    evict_delay = 1500;
    for (int n = 0; n < 16; n++) issue_extra(2, n % CORES, 40 + n);
    repeat (200) @(posedge clk);
    evict_delay = 0;
    start = cycle;
    for (int li = 0; li < 20; li++) begin
      issue_extra(1, li % CORES, li);
      issue_extra(0, li % CORES, 20 + li);
    end
    wait_quiet();
    worst = 0;
    foreach (extra[c, id])
      if (extra[c][id].finished - extra[c][id].issued > worst)
        worst = extra[c][id].finished - extra[c][id].issued;
    $display("parking: %0d eviction snoops, last read done %0d cycles after the burst, longest read %0d cycles",
             count_evict_snoop, cycle - start, worst);
    if (worst > 4000) fail($sformatf("a read took %0d cycles", worst));
  endtask

  // Twenty reads of cluster 0 hold every way of one set while their grants are held back. Read A
  // parks, and read B parks after it in a lower request entry, which the retry arbiter serves
  // first. When one grant is let through and its way can be evicted, A must take it before B.
  task automatic park_order_test();
    int id_a;
    int id_b;
    int id_x;
    for (int li = 0; li < 20; li++) grant_hold[li] = 1;
    for (int li = 0; li < 20; li++) issue_extra(0, li % CORES, li);
    wait (count_escalate == 20);
    repeat (50) @(posedge clk);
    id_x = 16 + extra_reqid[1];
    issue_extra(1, 0, 40);
    repeat (4) @(posedge clk);
    id_a = 16 + extra_reqid[0];
    issue_extra(0, 0, 20);
    wait (!extra[1][id_x].active);
    id_b = 16 + extra_reqid[0];
    issue_extra(0, 1, 21);
    repeat (300) @(posedge clk);
    if (extra[0][id_a].phase != 0 || extra[0][id_b].phase != 0) fail("a read did not park");
    grant_hold[0] = 0;
    wait (extra[0][id_a].phase != 0 || extra[0][id_b].phase != 0);
    $display("parking: read A %0s, read B %0s when the first way came free",
             extra[0][id_a].phase != 0 ? "filled" : "parked",
             extra[0][id_b].phase != 0 ? "filled" : "parked");
    if (extra[0][id_a].phase == 0) fail("the younger parked read took the way first");
    for (int li = 0; li < 20; li++) grant_hold[li] = 0;
    wait_quiet();
  endtask

  // Reads of three other clusters wait behind an escalated read of one line, and a home SnpUnique
  // for the line arrives just after the first read's CompAck has gone home. When the grant gave the
  // socket O, the waiting reads arrived before the snoop and are served first. In the shared
  // variant the socket was granted S, so the ReadUnique at the head of the chain needs the home and
  // must not hold the snoop.
  task automatic snoop_order_test(bit shared);
    int li;
    int order[5][2];
    longint injected;
    longint previous;
    li = 0;
    order = '{'{0, 0}, '{1, 0}, '{2, 0}, '{3, 0}, '{1, 1}};
    grant_hold[li] = 1;
    issue(0, 0, shared ? RS : RU, li);
    wait (count_escalate == 1);
    for (int n = 1; n < 5; n++) issue(order[n][0], order[n][1], (shared && n > 1) ? RS : RU, li);
    repeat (100) @(posedge clk);
    grant_hold[li] = 0;
    wait (acks == 1);
    inject_snoop = li;
    injected = cycle;
    wait_quiet();
    previous = fill_done_at[0][0];
    for (int n = 1; n < 5; n++) begin
      $display("snoop order: read %0d of core %0d.%0d filled at %0d, %0d cycles after the one before",
               n, order[n][0], order[n][1], fill_done_at[order[n][0]][order[n][1]],
               fill_done_at[order[n][0]][order[n][1]] - previous);
      previous = fill_done_at[order[n][0]][order[n][1]];
    end
    $display("snoop order: snoop sent at %0d and answered at %0d, %0d escalations", injected,
             snoop_ended_at[li], count_escalate);
    if (shared) begin
      if (snoop_ended_at[li] > fill_done_at[1][0])
        fail("the home snoop waited for a read that needs the home");
      if (count_escalate != 2) fail($sformatf("%0d escalations instead of 2", count_escalate));
    end else begin
      for (int n = 1; n < 5; n++)
        if (fill_done_at[order[n][0]][order[n][1]] > snoop_ended_at[li])
          fail($sformatf("the home snoop passed the earlier read of core %0d.%0d", order[n][0],
                         order[n][1]));
      if (count_escalate != 1) fail($sformatf("%0d escalations instead of 1", count_escalate));
    end
  endtask

  // The ReadShared of core 0.0 escalates and waits before the remote side. A home SnpUnique of the
  // line passes it, and its answer waits behind the answer of a snoop of line 1, which the link
  // holds, when a read of core 1.0 arrives and is chained behind the snoop. The read of core 1.0 is
  // queued behind the escalation, which leaves as RdUnique, and core 1.0 is then served inside the
  // socket.
  task automatic unique_snoop_test();
    int li;
    li = 0;
    esc_hold = 1;
    lrsp_hold = 1;
    issue(0, 0, RS, li);
    repeat (100) @(posedge clk);
    inject_snoop = 1;
    repeat (100) @(posedge clk);
    inject_snoop = li;
    repeat (100) @(posedge clk);
    if (!home_snoop[li].active) fail("the home snoop was answered before the second read");
    issue(1, 0, RS, li);
    repeat (100) @(posedge clk);
    lrsp_hold = 0;
    repeat (100) @(posedge clk);
    if (home_snoop[li].active) fail("the home snoop waited for the escalated read");
    esc_hold = 0;
    wait_quiet();
    if (count_escalate != 1) fail($sformatf("%0d escalations instead of 1", count_escalate));
    else if (!esc_unique_of[li]) fail("the escalation left as RdShared with a read queued behind it");
    if (state[0][0][li] == CI || state[1][0][li] == CI) fail("a read was not served");
  endtask

  // The ReadShared of core 0.0 escalates and waits before the remote side while a read of core 1.0
  // is chained behind it. Core 1.0 is contained, and its read fails and leaves the chain, so no
  // request is queued behind the escalation when it leaves, as RdShared.
  task automatic contain_successor_test();
    int li;
    li = 0;
    esc_hold = 1;
    issue(0, 0, RS, li);
    repeat (100) @(posedge clk);
    issue(1, 0, RS, li);
    repeat (100) @(posedge clk);
    if (!request[1][0].active || request[1][0].filled) fail("the read of core 1.0 did not wait");
    contain_now(1, 0);
    repeat (200) @(posedge clk);
    if (request[1][0].active || error_fills != 1) fail("the chained read of core 1.0 did not fail");
    esc_hold = 0;
    wait_quiet();
    if (count_escalate != 1) fail($sformatf("%0d escalations instead of 1", count_escalate));
    else if (esc_unique_of[li]) fail("the escalation left as RdUnique with no request queued behind it");
    if (state[0][0][li] == CI) fail("the read of core 0.0 was not served");
    if (timeout_q.size() != 0) fail("core timeout reported");
  endtask

  // the report of a core timeout, against the wait that it ended
  task automatic check_timeout(int c, int k, int li, longint began, string what);
    longint delay;
    if (timeout_q.size() != 1) begin
      fail($sformatf("%0d core timeouts reported instead of one", timeout_q.size()));
      return;
    end
    if (timeout_q[0].cluster != c || timeout_q[0].core != k || timeout_q[0].line != li)
      fail($sformatf("timeout reported for core %0d.%0d line %0d", timeout_q[0].cluster,
                     timeout_q[0].core, timeout_q[0].line));
    delay = timeout_q[0].at - began;
    $display("%s: timeout reported %0d cycles after the wait began, limit %0d", what, delay, to_core);
    if (delay < to_core - 4 || delay > to_core + 512 + 8)
      fail($sformatf("timeout after %0d cycles, outside %0d to %0d", delay, to_core,
                     to_core + 512));
    foreach (contain_pulses[cl, co])
      if (contain_pulses[cl][co] != ((cl == c && co == k) ? 1 : 0))
        fail($sformatf("%0d containment requests for core %0d.%0d", contain_pulses[cl][co], cl,
                       co));
    if (!contained[c][k]) fail("the core was not contained");
  endtask

  // Core 0.0 holds line 0 in S and never answers the SnpShared of a read by core 1.0. The core is
  // contained, the read completes with an error fill, the answer that the core sends late is
  // dropped, and a later read escalates without snooping the contained core.
  task automatic contain_snoop_test();
    issue(0, 0, RS, 0);
    wait_quiet();
    if (state[0][0][0] != CS) fail("line 0 not held in S");
    stall_snoop[0][0] = 1;
    issue(1, 0, RS, 0);
    wait_quiet();
    if (held_q.size() != 1) fail($sformatf("%0d snoops to the stalled core", held_q.size()));
    else check_timeout(0, 0, 0, held_q[0].at, "snoop");
    if (error_fills != 1 || state[1][0][0] != CI) fail("the read of core 1.0 did not fail");
    if (lost_q.size() != 0 || sent_wb_q.size() != 0) fail("a clean line was reported lost");
    if (held_q.size() > 0) send_rsp(0, `KMR_OP_SNP_RESP, held_q[0].snpid, 0, CI, 0, 0, 1, 1);
    repeat (100) @(posedge clk);
    issue(2, 0, RS, 0);
    wait_quiet();
    if (held_q.size() != 1) fail("the contained core was snooped again");
    if (state[2][0][0] == CI || error_fills != 1) fail("the later read of core 2.0 failed");
  endtask

  // Core 0.0 never sends the CompAck of its fill in O. The CompAck is taken as received, the
  // grant is acknowledged to the home, and a home SnpUnique of the line is answered with two
  // poisoned beats because the contained core was the socket's only holder.
  task automatic contain_ack_test();
    stall_ack[0][0] = 1;
    issue(0, 0, RS, 0);
    wait_quiet();
    check_timeout(0, 0, 0, fill_done_at[0][0], "CompAck");
    if (acks != 1) fail("the grant was not acknowledged to the home");
    if (error_fills != 0 || lost_q.size() != 0) fail("error fill or lost line");
    poison_ok[0] = 1;
    inject_snoop = 0;
    wait_quiet();
    if (poisoned_answer[0] != 1) fail("the home snoop was not answered with poisoned data");
    if (lost_q.size() != 1 || lost_q[0] != 0) fail("the poisoned line was not reported lost");
  endtask

  // Core 0.0 never sends the WbData of its WriteBack. Two poisoned beats go home instead.
  task automatic contain_wb_test();
    issue(0, 0, RU, 0);
    wait_quiet();
    if (state[0][0][0] != CM) fail("line 0 not held in M");
    stall_wb[0][0] = 1;
    poison_ok[0] = 1;
    issue(0, 0, WB, 0);
    wait_quiet();
    check_timeout(0, 0, 0, wbgo_at[0][0], "WbData");
    if (sent_wb_q.size() != 1 || poisoned_wb[0] != 1) fail("no poisoned writeback of line 0");
    if (lost_q.size() != 1 || lost_q[0] != 0) fail("the poisoned line was not reported lost");
    issue(1, 0, RS, 0);
    wait_quiet();
    if (state[1][0][0] == CI) fail("the later read of core 1.0 failed");
  endtask

  // Core 0.0 is the only holder of line 0, which the socket holds in O, when it is contained. A
  // read of core 1.0 fails and the line goes home poisoned. Then the contained core's own read,
  // WriteBack and Evict complete with errors.
  task automatic contain_owned_test();
    issue(0, 0, RU, 0);
    wait_quiet();
    if (state[0][0][0] != CM) fail("line 0 not held in M");
    poison_ok[0] = 1;
    contain_force[0] = 1'b1;
    repeat (2) @(posedge clk);
    contain_force[0] = 1'b0;
    repeat (10) @(posedge clk);
    issue(1, 0, RS, 0);
    wait_quiet();
    if (held_q.size() != 0) fail("the contained core was snooped");
    if (error_fills != 1 || state[1][0][0] != CI) fail("the read of core 1.0 did not fail");
    if (sent_wb_q.size() != 1 || poisoned_wb[0] != 1) fail("no poisoned writeback of line 0");
    if (lost_q.size() != 1 || lost_q[0] != 0) fail("the poisoned line was not reported lost");
    issue(0, 0, RS, 1);
    wait_quiet();
    if (error_fills != 2) fail("the read of the contained core did not fail");
    issue(0, 0, WB, 0);
    wait_quiet();
    issue(0, 0, EV, 2);
    wait_quiet();
    if (error_comps != 2) fail("WriteBack and Evict of the contained core not completed with ERR");
    if (timeout_q.size() != 0) fail("core timeout reported");
    foreach (contain_pulses[cl, co])
      if (contain_pulses[cl][co] != 0) fail("containment requested by the engine");
  endtask

  // Core 1.0 and core 0.0 hold line 0 in S under the socket's O. A ReadUnique of core 2.0 sends
  // SnpUnique to core 0.0 and SnpInv to core 1.0, which never answers and is contained. Core 2.0 is
  // filled in E with the data of core 0.0, the made-up answer of core 1.0 carries no data, and the
  // socket keeps the line.
  task automatic contain_other_holder_test();
    issue(1, 0, RS, 0);
    wait_quiet();
    if (state[1][0][0] != CE) fail("line 0 not held in E by core 1.0");
    issue(0, 0, RS, 0);
    wait_quiet();
    if (state[0][0][0] != CS || state[1][0][0] != CS) fail("line 0 not held in S by cores 0.0 and 1.0");
    stall_snoop[1][0] = 1;
    issue(2, 0, RU, 0);
    wait_quiet();
    if (held_q.size() != 1) fail($sformatf("%0d snoops to the stalled core", held_q.size()));
    else check_timeout(1, 0, 0, held_q[0].at, "snoop");
    if (!request[2][0].filled || error_fills != 0) fail("the ReadUnique of core 2.0 failed");
    if (request[2][0].poisoned) fail("the ReadUnique of core 2.0 was filled with poison");
    if (request[2][0].fill_state != CE)
      fail($sformatf("the ReadUnique of core 2.0 was filled in %0d, expected E",
                     request[2][0].fill_state));
    if (sent_wb_q.size() != 0 || lost_q.size() != 0) fail("the line went home or was reported lost");
    if (socket_state[0] != LST_O) fail("the socket gave up the line");
    issue(3, 0, RS, 0);
    wait_quiet();
    if (state[3][0][0] == CI || error_fills != 0) fail("the later read of core 3.0 failed");
  endtask

  // holds containment of core c.k for two cycles, after which the engine holds it
  task automatic contain_now(int c, int k);
    contain_force[c*CORES+k] = 1'b1;
    repeat (2) @(posedge clk);
    contain_force[c*CORES+k] = 1'b0;
  endtask

  // a held snoop is answered as the core's state gives
  task automatic release_snoop(int index);
    stall_snoop[held_q[index].cluster][held_q[index].core] = 0;
    snoop_arrives(held_q[index].cluster, held_msg_q[index]);
  endtask

  // Core 0.0 holds line 0 in S. The SnpShared of a read by core 1.0 waits at the port, which
  // takes no snoop, when core 0.0 is contained. The snoop never reaches the core, its answer is
  // made up, the read fails, and a later read of core 2.0 escalates without snooping core 0.0.
  task automatic contain_queued_test();
    issue(0, 0, RS, 0);
    wait_quiet();
    if (state[0][0][0] != CS) fail("line 0 not held in S");
    snp_hold[0] = 1;
    issue(1, 0, RS, 0);
    wait (snp_valid[0]);
    repeat (20) @(posedge clk);
    if (!snp_valid[0]) fail("the snoop did not wait at the port");
    contain_now(0, 0);
    repeat (20) @(posedge clk);
    snp_hold[0] = 0;
    wait_quiet();
    if (snoops_to[0][0] != 0 || held_q.size() != 0) fail("the queued snoop reached core 0.0");
    if (error_fills != 1 || state[1][0][0] != CI) fail("the read of core 1.0 did not fail");
    if (lost_q.size() != 0 || sent_wb_q.size() != 0) fail("a clean line was reported lost");
    issue(2, 0, RS, 0);
    wait_quiet();
    if (snoops_to[0][0] != 0) fail("the contained core was snooped");
    if (state[2][0][0] == CI || error_fills != 1) fail("the later read of core 2.0 failed");
    if (timeout_q.size() != 0) fail("core timeout reported");
    foreach (contain_pulses[cl, co])
      if (contain_pulses[cl][co] != 0) fail("containment requested by the engine");
  endtask

  // Core 0.0 holds line 0 in M when core 1.0 reads it. Core 1.0 is contained while its read waits
  // for the SnpRespData of core 0.0, so its fill fails and its CompAck is made up. Core 1.0 is
  // then the line's only holder in the socket, which holds the line in O, so the read of core 2.0
  // fails as well and the line goes home poisoned.
  task automatic contain_requester_test();
    issue(0, 0, RU, 0);
    wait_quiet();
    if (state[0][0][0] != CM) fail("line 0 not held in M");
    stall_snoop[0][0] = 1;
    issue(1, 0, RS, 0);
    wait (held_q.size() == 1);
    contain_now(1, 0);
    poison_ok[0] = 1;
    release_snoop(0);
    wait_quiet();
    if (state[0][0][0] != CI) fail("core 0.0 kept the line");
    if (error_fills != 1 || !request[1][0].filled) fail("the read of core 1.0 did not fail");
    if (lost_q.size() != 0 || sent_wb_q.size() != 0) fail("line 0 went home before it was snooped");
    issue(2, 0, RS, 0);
    wait_quiet();
    if (snoops_to[1][0] != 0) fail("the contained core was snooped");
    if (error_fills != 2 || state[2][0][0] != CI) fail("the read of core 2.0 did not fail");
    if (sent_wb_q.size() != 1 || poisoned_wb[0] != 1) fail("no poisoned writeback of line 0");
    if (lost_q.size() != 1 || lost_q[0] != 0) fail("the poisoned line was not reported lost");
  endtask

  // Core 2.0 keeps the SnpShared of the read of core 1.0 for line 0. A read of the contained core
  // 0.0 for line 0 fails at once, and so does a read of core 3.0 that waited in the line's chain
  // when core 3.0 was contained. The read of core 1.0 then completes.
  task automatic contain_chained_test();
    issue(2, 0, RS, 0);
    wait_quiet();
    contain_now(0, 0);
    stall_snoop[2][0] = 1;
    issue(1, 0, RS, 0);
    wait (held_q.size() == 1);
    issue(0, 0, RS, 0);
    repeat (200) @(posedge clk);
    if (request[0][0].active || error_fills != 1) fail("the read of core 0.0 did not fail at once");
    issue(3, 0, RS, 0);
    repeat (200) @(posedge clk);
    if (!request[3][0].active || request[3][0].filled) fail("the read of core 3.0 did not wait");
    contain_now(3, 0);
    repeat (200) @(posedge clk);
    if (request[3][0].active || error_fills != 2) fail("the chained read of core 3.0 did not fail");
    if (!request[1][0].active || request[1][0].filled) fail("the read of core 1.0 did not wait");
    release_snoop(0);
    wait_quiet();
    if (state[1][0][0] != CS || error_fills != 2) fail("the read of core 1.0 failed");
    if (lost_q.size() != 0 || timeout_q.size() != 0) fail("lost line or timeout reported");
  endtask

  // Core 0.0 holds line 0 in M and answers the SnpShared of a read by core 1.0 with its
  // SnpRespData header, but sends the beats late, after it was contained. The missing beats are
  // made up poisoned, core 1.0 is filled in M with them, the line is reported lost once, and
  // the late beats are dropped while the read waits for the CompAck.
  task automatic contain_late_data_test();
    issue(0, 0, RU, 0);
    wait_quiet();
    late_beats[0][0] = 300;
    stall_ack[1][0] = 1;
    line_poisoned[0] = 1;
    issue(1, 0, RS, 0);
    wait (request[1][0].active && state[0][0][0] == CI && rsp_q[0].size() == 0);
    contain_now(0, 0);
    wait (request[1][0].filled);
    if (!request[1][0].poisoned || state[1][0][0] != CM) fail("core 1.0 not filled poisoned in M");
    if (dat_q[0].size() != 2) fail("the late beats left too early");
    wait (dat_q[0].size() == 0);
    repeat (20) @(posedge clk);
    send_rsp(1, `KMR_OP_COMP_ACK, request[1][0].reqid, 0, 0, 0, 0, 0, 1);
    wait_quiet();
    if (lost_q.size() != 1 || lost_q[0] != 0) fail("line 0 not reported lost once");
    if (error_fills != 0 || timeout_q.size() != 0) fail("error fill or timeout");
  endtask

  // Core 0.0 sends the WbData header of its WriteBack of line 0 and the beats late, after it was
  // contained. Two poisoned beats go home, the line is reported lost once, and the late beats are
  // dropped while the writeback waits for the home.
  task automatic contain_late_wb_test();
    issue(0, 0, RU, 0);
    wait_quiet();
    late_beats[0][0] = 100;
    poison_ok[0] = 1;
    wb_hold = 1;
    issue(0, 0, WB, 0);
    wait (request[0][0].phase == 2 && rsp_q[0].size() == 0);
    contain_now(0, 0);
    wait (dat_q[0].size() == 0);
    repeat (20) @(posedge clk);
    if (sent_wb_q.size() != 0) fail("the writeback left while held");
    wb_hold = 0;
    wait_quiet();
    if (sent_wb_q.size() != 1 || poisoned_wb[0] != 1) fail("no poisoned writeback of line 0");
    if (lost_q.size() != 1 || lost_q[0] != 0) fail("line 0 not reported lost once");
    if (timeout_q.size() != 0) fail("core timeout reported");
  endtask

  // Core 0.0 sends a WriteBack of line 0 while the SnpUnique of a read by core 1.0 waits at the
  // core. The snoop takes the line, and the WriteBack finds that core 0.0 no longer holds it.
  // Core 0.0 is contained after WbGo, and its made-up WbData is cancelled, so nothing goes home
  // and core 1.0 keeps the latest data.
  task automatic contain_wb_cancel_test();
    issue(0, 0, RU, 0);
    wait_quiet();
    stall_snoop[0][0] = 1;
    issue(1, 0, RU, 0);
    wait (held_q.size() == 1);
    stall_wb[0][0] = 1;
    issue(0, 0, WB, 0);
    repeat (50) @(posedge clk);
    if (wbgo_at[0][0] != 0) fail("WbGo before the snoop was answered");
    release_snoop(0);
    wait (wbgo_at[0][0] != 0);
    contain_now(0, 0);
    wait_quiet();
    if (state[1][0][0] != CM) fail("core 1.0 does not hold line 0 in M");
    if (sent_wb_q.size() != 0 || lost_q.size() != 0) fail("a cancelled WbData went home");
    issue(2, 0, RS, 0);
    wait_quiet();
    if (state[2][0][0] == CI || error_fills != 0) fail("the later read of core 2.0 failed");
  endtask

  // Core 0.0 never answers the SnpShared of a read by core 1.0, and its TIMEOUT report waits
  // until a read of core 2.0 for line 1 has completed. The report still names line 0.
  task automatic contain_report_held_test();
    issue(0, 0, RS, 0);
    wait_quiet();
    stall_snoop[0][0] = 1;
    report_hold = 1;
    issue(1, 0, RS, 0);
    wait (request[1][0].filled && !request[1][0].active);
    issue(2, 0, RS, 1);
    wait (request[2][0].filled && !request[2][0].active);
    repeat (50) @(posedge clk);
    report_hold = 0;
    wait_quiet();
    if (timeout_q.size() != 1) fail($sformatf("%0d core timeouts reported", timeout_q.size()));
    else if (timeout_q[0].cluster != 0 || timeout_q[0].core != 0 || timeout_q[0].line != 0)
      fail($sformatf("timeout reported for core %0d.%0d line %0d", timeout_q[0].cluster,
                     timeout_q[0].core, timeout_q[0].line));
    if (error_fills != 1 || state[2][0][1] == CI) fail("wrong outcome of the reads");
  endtask

  // Core 0.0 reads line 0 through the bridge while a read of core 0.1 is chained behind it, so
  // the line is kept when the first read ends. Core 0.0 then evicts the line and holds the
  // forward of the second read. Meanwhile contained core 2.0 reads line 0 and fails, and reads of
  // lines 1 and 2 take the free entries and their grants. The answer of core 0.0 as evicting must
  // still fill core 0.1 with line 0.
  task automatic contain_kept_test();
    contain_now(2, 0);
    repeat (10) @(posedge clk);
    esc_hold = 1;
    issue(0, 0, RS, 0);
    repeat (50) @(posedge clk);
    issue(0, 1, RS, 0);
    repeat (50) @(posedge clk);
    stall_snoop[0][0] = 1;
    esc_hold = 0;
    wait (held_q.size() > 0 && !request[0][0].active);
    if (request[0][0].fill_state != CE) fail("the read of core 0.0 was not filled in E");

    // the evicting core's Evict waits behind the forward
    issue(0, 0, EV, 0);
    repeat (50) @(posedge clk);
    issue(2, 0, RS, 0);
    wait (!request[2][0].active);
    if (error_fills != 1) fail("the read of the contained core did not fail");

    // reads of other lines through the bridge
    issue(3, 0, RS, 1);
    issue(3, 1, RS, 2);
    wait (!request[3][0].active && !request[3][1].active);
    repeat (20) @(posedge clk);
    if (request[0][1].filled) fail("core 0.1 was filled before the answer of core 0.0");

    state[0][0][0] = CI;
    stall_snoop[0][0] = 0;
    send_rsp(0, `KMR_OP_SNP_RESP, held_q[0].snpid, 0, CI, 0, 1, 0, 1);
    wait_quiet();
    if (!request[0][1].filled) fail("the read of core 0.1 was not served");
    else if (request[0][1].fill_state != CS)
      fail($sformatf("core 0.1 was filled in %0d, expected S", request[0][1].fill_state));
    if (state[3][0][1] == CI || state[3][1][2] == CI) fail("a read of lines 1 and 2 was not served");
    if (error_fills != 1) fail($sformatf("%0d error fills instead of one", error_fills));
    if (held_q.size() != 1) fail($sformatf("%0d snoops held at core 0.0", held_q.size()));
    if (timeout_q.size() != 0) fail("core timeout reported");
  endtask

  // decisions of requests that looked up while the read ahead of them owed its CompAck
  int early_decisions;

  always @(posedge clk) begin
    if (!rst && dut.u_ltt.decide && dut.u_ltt.u_decision.u_decide.s_hand) early_decisions++;
  end

  // cycles in which a read decided early waits for the read ahead after an evicting answer
  int missed_holds;
  wire [`KMR_LTT_ENTRIES-1:0] missed_hold;

  for (genvar e = 0; e < `KMR_LTT_ENTRIES; e++) begin : g_missed_hold
    assign missed_hold[e] = dut.u_ltt.g_entry[e].u_entry.missed
        && dut.u_ltt.g_entry[e].u_entry.missed_hold;
  end

  always @(posedge clk) begin
    if (!rst && |missed_hold) missed_holds++;
  end

  // An escalated read ends only once its CompAck has gone on to the home, so holding the ACK
  // channel keeps it open.
  task automatic hold_acks(int cycles);
    ack_hold = 1;
    fork
      begin
        repeat (cycles) @(posedge clk);
        ack_hold = 0;
      end
    join_none
  endtask

  // the 24 reads of other lines whose CompAcks come as a burst, then the read of core 0.0 of line 0
  task automatic open_read_ahead();
    for (int c = 1; c < CLUSTERS; c++) begin
      for (int k = 0; k < CORES; k++) begin
        stall_ack[c][k] = 1;
        issue(c, k, RS, 2 + (c - 1) * CORES + k);
      end
    end
    for (int c = 1; c < CLUSTERS; c++)
      for (int k = 0; k < CORES; k++) wait (request[c][k].filled);

    stall_ack[0][0] = 1;
    issue(0, 0, RS, 0);
    wait (request[0][0].filled);
  endtask

  task automatic release_other_reads();
    for (int c = 1; c < CLUSTERS; c++) begin
      for (int k = 0; k < CORES; k++) begin
        stall_ack[c][k] = 0;
        send_rsp(c, `KMR_OP_COMP_ACK, request[c][k].reqid, k, 0, 0, 0, 0, 1);
      end
    end
  endtask

  // Core 0.0 reads line 0 through the home and is granted O, and the read of core 0.1 is decided
  // early as a forward from core 0.0. Core 0.0 answers that forward as evicting while the ACK
  // channel is held, so the read ahead is still open when that answer arrives. Core 0.0 holds no
  // copy from then on, and its containment must not turn the clean line into an error fill or a
  // lost line.
  task automatic contain_early_evict_test();
    open_read_ahead();
    if (request[0][0].fill_state != CE) fail("the read of core 0.0 was not filled in E");
    issue(0, 1, RS, 0);
    repeat (60) @(posedge clk);
    if (early_decisions == 0) fail("the read of core 0.1 was not decided early");

    // the CompAck of core 0.0 among a burst of CompAcks on the other ports
    stall_snoop[0][0] = 1;
    hold_acks(24);
    send_rsp(0, `KMR_OP_COMP_ACK, request[0][0].reqid, 0, 0, 0, 0, 0, 1);
    release_other_reads();
    wait (held_q.size() == 1);
    state[0][0][0] = CI;
    send_rsp(0, `KMR_OP_SNP_RESP, held_q[0].snpid, 0, CI, 0, 1, 0, 1);

    // the Evict of core 0.0 once its read is done at the port, and its containment later
    wait (!request[0][0].active);
    issue(0, 0, EV, 0);
    repeat (40) @(posedge clk);
    contain_now(0, 0);
    wait_quiet();
    $display("%0d early decisions, %0d snoops held at core 0.0", early_decisions, held_q.size());
    $display("%0d cycles with core 0.1 waiting for the read ahead", missed_holds);
    if (early_decisions < 2 && missed_holds == 0)
      fail("core 0.0 did not answer as evicting before the read ahead ended");
    if (!request[0][1].filled) fail("the read of core 0.1 was not served");
    else if (request[0][1].poisoned) fail("core 0.1 received an error fill of a clean line");
    if (error_fills != 0) fail($sformatf("%0d error fills", error_fills));
    if (lost_q.size() != 0) fail($sformatf("%0d lines reported lost", lost_q.size()));
    if (timeout_q.size() != 0) fail("core timeout reported");
  endtask

  // Core 0.0 is granted line 0 in E, the read of core 0.1 is decided early as a forward from it, and
  // core 0.0 answers that forward as evicting while the held ACK channel keeps the read ahead
  // open. Core 0.1 must wait for that read to end and be filled from the line it keeps, because a
  // second escalation turns the hand-off into a socket visit.
  task automatic handoff_early_evict_test();
    int escalations_before;
    longint handoff;
    open_read_ahead();
    if (request[0][0].fill_state != CE) fail("the read of core 0.0 was not filled in E");
    escalations_before = count_escalate;
    issue(0, 1, RS, 0);
    repeat (60) @(posedge clk);
    if (early_decisions == 0) fail("the read of core 0.1 was not decided early");

    // the CompAck of core 0.0 among a burst of CompAcks on the other ports
    stall_snoop[0][0] = 1;
    hold_acks(24);
    send_rsp(0, `KMR_OP_COMP_ACK, request[0][0].reqid, 0, 0, 0, 0, 0, 1);
    release_other_reads();
    wait (held_q.size() == 1);
    state[0][0][0] = CI;
    send_rsp(0, `KMR_OP_SNP_RESP, held_q[0].snpid, 0, CI, 0, 1, 0, 1);

    wait (!request[0][0].active);
    issue(0, 0, EV, 0);
    wait_quiet();
    handoff = ack_at[0][1] - ack_at[0][0];
    $display("%0d early decisions, hand-off from core 0.0 to core 0.1: %0d cycles, %0d escalations",
             early_decisions, handoff, count_escalate - escalations_before);
    $display("%0d cycles with core 0.1 waiting for the read ahead", missed_holds);
    if (!request[0][1].filled) fail("the read of core 0.1 was not served");
    else if (request[0][1].poisoned) fail("core 0.1 received an error fill of a clean line");
    if (count_escalate != escalations_before)
      fail("the read of core 0.1 escalated instead of filling from the kept line");
    if (handoff > 22 + 37)
      fail($sformatf("hand-off of %0d cycles, over the 59 that the completion bound allows", handoff));
    if (error_fills != 0) fail($sformatf("%0d error fills", error_fills));
    if (lost_q.size() != 0) fail($sformatf("%0d lines reported lost", lost_q.size()));
    if (timeout_q.size() != 0) fail("core timeout reported");
  endtask

  // Core 0.0 reads line 0 through the home and holds its CompAck, and core 0.1 reads line 0
  // early_ack_at cycles later, so that the CompAck is taken close to the early wake of the read of
  // core 0.1. The CompAcks of 24 reads of other lines follow at once, and the held ACK channel keeps
  // the read ahead open. The forward to core 0.0 waits only for that CompAck, so it must reach the
  // core before the read ahead ends.
  int early_ack_at;
  int ahead_index;
  longint ahead_end;

  always @(posedge clk) begin
    if (!rst && dut.u_ltt.decide && dut.u_ltt.s_rec_line == lines[0]
        && dut.u_ltt.u_decision.u_decide.s_cluster == 0 && dut.u_ltt.u_decision.u_decide.s_core == 0)
      ahead_index <= int'(dut.u_ltt.s_rec_index);
    if (!rst && dut.u_ltt.m_remove_valid && int'(dut.u_ltt.m_remove_index) == ahead_index
        && ahead_end == 0)
      ahead_end <= cycle;
  end

  task automatic early_ack_test();
    longint sent;
    longint arrived;
    ahead_index = -1;
    open_read_ahead();
    repeat (20) @(posedge clk);
    issue(0, 1, RS, 0);
    repeat (early_ack_at) @(posedge clk);

    // the CompAck of core 0.0, then the burst
    sent = cycle;
    ahead_end = 0;
    hold_acks(24);
    send_rsp(0, `KMR_OP_COMP_ACK, request[0][0].reqid, 0, 0, 0, 0, 0, 0);
    release_other_reads();
    while (snoops_to[0][0] == 0 && cycle - sent < 1000) @(posedge clk);
    arrived = cycle;
    wait_quiet();
    $display("early_ack: %0d early decisions, forward %0d and end of the read ahead %0d cycles after the CompAck",
             early_decisions, arrived - sent, ahead_end - sent);
    if (early_decisions == 0) fail("the read of core 0.1 was not decided early");
    if (snoops_to[0][0] == 0) fail("core 0.0 was not snooped");
    else if (ahead_end == 0) fail("the end of the read ahead was not seen");
    else if (arrived > ahead_end)
      fail($sformatf("the forward reached core 0.0 %0d cycles after the read ahead ended",
                     arrived - ahead_end));
    if (!request[0][1].filled) fail("the read of core 0.1 was not served");
  endtask

  // Lines 0, 2, 4 and 6 are homed at socket 1 (link 0), lines 1 and 3 at socket 2. Link 0 goes
  // down while the cores hold them, and the walk of the snoop filters takes lines 0 to 6 of
  // socket 1 from every core, reports the dirty ones lost and frees their ways, without any
  // message toward the homes. The lines of socket 2 stay where they are.
  task automatic walk_test();
    int fills_before;
    longint start;
    longint last;
    int total;
    int exclusive;
    int shared;
    int lost_seen[MAX_LINES];
    issue(0, 0, RU, 0);
    wait_quiet();
    issue(1, 1, RU, 2);
    wait_quiet();
    grant_o_rate = 0;
    issue(2, 2, RS, 4);
    wait_quiet();
    issue(3, 3, RS, 4);
    wait_quiet();
    issue(0, 4, RS, 6);
    wait_quiet();
    grant_o_rate = 100;
    issue(0, 5, RU, 1);
    wait_quiet();
    grant_o_rate = 0;
    issue(1, 6, RS, 3);
    wait_quiet();
    if (state[0][0][0] != CM || state[1][1][2] != CM || state[0][5][1] != CM)
      fail("lines 0, 2 and 1 not held in M");
    count_evict_snoop = 0;
    start = cycle;
    link_down <= 3'b001;
    last = 0;
    do begin
      @(posedge clk);
      total = 0;
      for (int li = 0; li < 8; li += 2) total += holders_of(li, exclusive, shared);
    end while (total != 0 && cycle - start < 20000);
    repeat (200) @(posedge clk);
    $display("walk: %0d snoops, lines of the lost home gone after %0d cycles, %0d lost reports",
             count_evict_snoop, cycle - 200 - start, lost_q.size());
    if (total != 0) fail("lines of the lost home still cached");
    if (cycle - 200 - start > 4096 + 2 * 8 + 100) fail("walk slower than its bound");
    if (count_evict_snoop != 5) fail($sformatf("%0d walk snoops instead of 5", count_evict_snoop));
    foreach (lost_q[i]) if (lost_q[i] >= 0) lost_seen[lost_q[i]]++;
    if (lost_q.size() != 2 || lost_seen[0] != 1 || lost_seen[2] != 1)
      fail("the dirty lines 0 and 2 were not reported lost once each");
    if (sent_wb_q.size() != 0 || sent_evict_q.size() != 0) fail("the walk sent a message home");
    if (state[0][5][1] != CM || state[1][6][3] != CS) fail("a line of another home was taken");
    fills_before = error_fills;
    issue(1, 0, RS, 4);
    wait_quiet();
    if (state[1][0][4] != CI || error_fills != fills_before + 1)
      fail("the read of line 4 of the lost home did not fail");
  endtask

  // Lines 0, 2, 4 and 6, homed behind link 0, are held in S by cores of clusters 0 and 1 when the
  // link goes down. Sixteen cycles later cores of clusters 2 and 3 read them, and core 0.0 asks for
  // line 0 unique. Every read fails, though the socket still holds the lines, and the walk then
  // takes every copy, also the one that core 0.0 keeps if its error fill comes first.
  task automatic lost_home_test();
    longint start;
    int total;
    int exclusive;
    int shared;
    grant_o_rate = 0;
    for (int li = 0; li < 8; li += 2) begin
      issue(0, li / 2, RS, li);
      wait_quiet();
      issue(1, li / 2, RS, li);
      wait_quiet();
      if (state[0][li/2][li] != CS || state[1][li/2][li] != CS)
        fail($sformatf("line %0d not held in S by cores of clusters 0 and 1", li));
    end
    link_down <= 3'b001;
    repeat (16) @(posedge clk);
    for (int li = 0; li < 8; li += 2) begin
      issue(2, li / 2, RS, li);
      issue(3, li / 2, RS, li);
    end
    issue(0, 0, RU, 0);
    wait_quiet();
    for (int li = 0; li < 8; li += 2) begin
      if (state[2][li/2][li] != CI || state[3][li/2][li] != CI)
        fail($sformatf("a read of line %0d of the lost home was filled", li));
    end
    if (state[0][0][0] == CE || state[0][0][0] == CM)
      fail("the ReadUnique of line 0 of the lost home was granted");
    if (error_fills != 9) fail($sformatf("%0d error fills for 9 reads of the lost home", error_fills));
    start = cycle;
    do begin
      @(posedge clk);
      total = 0;
      for (int li = 0; li < 8; li += 2) total += holders_of(li, exclusive, shared);
    end while (total != 0 && cycle - start < 20000);
    if (total != 0) fail("lines of the lost home still cached after the walk");
    $display("lost_home: %0d error fills, %0d walk snoops", error_fills, count_evict_snoop);
  endtask

  // holders of the lines of link 0's home among lines 0 to 7
  function automatic int lost_home_copies();
    int exclusive;
    int shared;
    int total;
    total = 0;
    for (int li = 0; li < 8; li += 2) total += holders_of(li, exclusive, shared);
    return total;
  endfunction

  // waits for the walk to take every copy of the lines of link 0's home, and checks its bound
  task automatic wait_walk(longint down_at, int ways, int copies, int set_ways, string what);
    longint bound;
    int most;
    most = ways > copies ? ways : copies;
    bound = 4096 + 2 * most + 32 * set_ways;
    while (lost_home_copies() != 0 && cycle - down_at <= bound) @(posedge clk);
    if (lost_home_copies() != 0) begin
      for (int li = 0; li < 8; li += 2)
        foreach (state[c, k])
          if (state[c][k][li] != CI)
            fail($sformatf("%s: core %0d.%0d holds line %0d %0d cycles after the link went down, bound %0d",
                           what, c, k, li, cycle - down_at, bound));
    end else begin
      $display("%s: every copy of the lost home taken %0d cycles after the link went down, bound %0d",
               what, cycle - down_at, bound);
    end
  endtask

  // Lines 0, 2, 4 and 6, homed behind link 0 and in snoop filter sets that the walk reaches late,
  // are held in S by core i of cluster 0 and core i of cluster 1, and lines 4 and 6 also by core
  // i+4 of cluster 0. In the cycle after the link goes down, core i of cluster 0 asks for its line
  // unique. Each ReadUnique fails before the walk reaches its set, and the core keeps S, so its
  // snoop filter entry must still list it and the walk must take its copy.
  task automatic lost_home_unique_test();
    longint down_at;
    int fills_before;
    int escalations_before;
    grant_o_rate = 0;
    for (int li = 0; li < 8; li += 2) begin
      issue(0, li / 2, RS, li);
      wait_quiet();
      issue(1, li / 2, RS, li);
      wait_quiet();
      if (li >= 4) begin
        issue(0, li / 2 + 4, RS, li);
        wait_quiet();
      end
    end
    for (int li = 0; li < 8; li += 2)
      if (state[0][li/2][li] != CS || state[1][li/2][li] != CS
          || li >= 4 && state[0][li/2+4][li] != CS)
        fail($sformatf("line %0d not held in S as set up", li));
    fills_before = error_fills;
    escalations_before = count_escalate;
    count_evict_snoop = 0;
    link_down <= 3'b001;
    @(posedge clk);
    down_at = cycle;
    for (int li = 0; li < 8; li += 2) issue(0, li / 2, RU, li);
    while ((request[0][0].active || request[0][1].active || request[0][2].active
            || request[0][3].active) && cycle - down_at < 1000)
      @(posedge clk);
    if (error_fills != fills_before + 4)
      fail($sformatf("%0d error fills for 4 ReadUniques of the lost home", error_fills - fills_before));
    if (count_evict_snoop != 0)
      fail("the walk reached a line before its ReadUnique failed, so the test missed its case");
    for (int li = 0; li < 8; li += 2)
      if (state[0][li/2][li] != CS)
        fail($sformatf("core 0.%0d does not keep line %0d in S after its failed ReadUnique", li / 2,
                       li));
    wait_walk(down_at, 8, 6, 2, "lost_home_unique");
    if (count_escalate != escalations_before) fail("a request escalated toward the lost home");
  endtask

  // Lines 0 and 2 are held in S by cores 0.0 and 1.0, and 0.1 and 0.5. Cores 0.0 and 0.1 ask for
  // them unique, which escalates, and the link goes down before the grants. The remote side ends
  // each escalation with an error grant, the cores keep S, and the walk must still take their
  // copies. With grants from a live home (variant live), a home SnpInv must reach each core.
  task automatic error_grant_test(bit live);
    longint down_at;
    grant_o_rate = 0;
    issue(0, 0, RS, 0);
    wait_quiet();
    issue(1, 0, RS, 0);
    wait_quiet();
    issue(0, 1, RS, 2);
    wait_quiet();
    issue(0, 5, RS, 2);
    wait_quiet();
    if (state[0][0][0] != CS || state[1][0][0] != CS || state[0][1][2] != CS
        || state[0][5][2] != CS)
      fail("lines 0 and 2 not held in S as set up");
    grant_hold[0] = 1;
    grant_hold[2] = 1;
    grant_fail[0] = 1;
    grant_fail[2] = 1;
    issue(0, 0, RU, 0);
    issue(0, 1, RU, 2);
    wait (esc_out[0] && esc_out[2]);
    repeat (50) @(posedge clk);
    if (state[1][0][0] != CI || state[0][5][2] != CI)
      fail("the other holders were not invalidated by the ReadUniques");
    count_evict_snoop = 0;
    if (!live) link_down <= 3'b001;
    @(posedge clk);
    down_at = cycle;
    repeat (20) @(posedge clk);
    grant_hold[0] = 0;
    grant_hold[2] = 0;
    wait_quiet();
    if (error_fills != 2) fail($sformatf("%0d error fills for 2 failed ReadUniques", error_fills));
    if (acks != 4) fail($sformatf("%0d CompAcks toward the homes, expected 4", acks));
    if (live) begin
      if (state[0][0][0] != CS || state[0][1][2] != CS)
        fail("a core does not keep its line in S after its failed ReadUnique");
      inject_op = 2;
      inject_snoop = 0;
      wait_quiet();
      inject_snoop = 2;
      wait_quiet();
      if (state[0][0][0] != CI || state[0][1][2] != CI)
        fail("a home SnpInv did not reach a core that kept its line after an error grant");
    end else begin
      wait_walk(down_at, 2, 2, 1, "lost_home_grant");
    end
  endtask

  // POISON reports of the engine, with the line of the transaction that takes the beat
  typedef struct {
    int source;
    logic [LINE_W-1:0] line;
  } poison_report_t;
  poison_report_t cluster_poison_q[$];
  poison_report_t link_poison_q[$];

  always @(posedge clk) begin
    if (!rst && poison_cluster_valid) cluster_poison_q.push_back('{poison_cluster, poison_cluster_line});
    if (!rst && poison_link_valid) link_poison_q.push_back('{poison_link, poison_link_line});
  end

  // Core 0.0 writes back line 0 with poisoned beats, core 2.0 answers a SnpShared of line 2 with
  // poisoned data, and core 1.0 reads line 1, which its remote home grants with poisoned beats.
  task automatic poison_line_test();
    int link;
    issue(0, 0, RU, 0);
    wait_quiet();
    issue(2, 0, RU, 2);
    wait_quiet();
    poison_ok[0] = 1;
    poison_ok[2] = 1;
    line_poisoned[2] = 1;
    poison_beat = 1;
    issue(0, 0, WB, 0);
    wait_quiet();
    issue(3, 0, RS, 2);
    wait_quiet();
    poison_beat = 0;
    mem_poison[1] = 1;
    line_poisoned[1] = 1;
    issue(1, 0, RS, 1);
    wait_quiet();
    link = (int'(lines[1][39:38]) + 3) % 4;
    if (cluster_poison_q.size() != 4) begin
      fail($sformatf("%0d cluster POISON reports, expected four", cluster_poison_q.size()));
    end else begin
      for (int beat = 0; beat < 4; beat++) begin
        if (cluster_poison_q[beat].source != 2 * (beat / 2)
            || cluster_poison_q[beat].line !== lines[2*(beat/2)])
          fail($sformatf("cluster POISON report %0d from cluster %0d for line %0h", beat,
                         cluster_poison_q[beat].source, cluster_poison_q[beat].line));
      end
    end
    if (link_poison_q.size() != 2 || link_poison_q[0].source != link
        || link_poison_q[0].line !== lines[1] || link_poison_q[1].line !== lines[1])
      fail($sformatf("%0d link POISON reports, expected two of line 1 from link %0d",
                     link_poison_q.size(), link));
  endtask

  // Cores of every cluster evict lines that they hold in S while the port takes no RSP down, so
  // every Comp waits at the engine
  task automatic evict_done_test();
    grant_o_rate = 0;
    for (int li = 0; li < 8; li++) begin
      issue(li % CLUSTERS, li / CLUSTERS, RS, li);
      wait_quiet();
    end
    rspd_hold = 1;
    for (int li = 0; li < 8; li++) issue(li % CLUSTERS, li / CLUSTERS, EV, li);
    repeat (200) @(posedge clk);
    if (count_evict != 0) fail("a Comp left while RSP down was held");
    rspd_hold = 0;
    wait_quiet();
    if (count_evict != 8) fail($sformatf("%0d Evicts completed of 8", count_evict));
  endtask

  // The writeback buffer takes no line while cores 0.0, 0.1 and 0.2 write back lines 0, 1 and 2.
  // Lines 0 and 1 fill the queue toward the buffer, and line 2 stays in its LTT entry's buffer. A
  // home SnpUnique of line 2, or of line 0 in the queue (variant transit), must be answered with
  // the latest data while the buffer is still full, and the snooped line never reaches the buffer.
  task automatic wb_full_test(bit transit);
    int target;
    longint asked;
    int others[$];
    for (int li = 0; li < 3; li++) begin
      issue(0, li, RU, li);
      wait_quiet();
      if (state[0][li][li] != CM) fail($sformatf("line %0d not held in M", li));
    end
    wb_hold = 1;
    for (int li = 0; li < 3; li++) begin
      issue(0, li, WB, li);
      wait_quiet();
    end
    if (sent_wb_q.size() != 0) fail("a line reached the writeback buffer while it was full");
    target = transit ? 0 : 2;
    asked = cycle;
    inject_snoop = target;
    wait (home_snoop[target].active);
    while (home_snoop[target].active && cycle - asked < 4000) @(posedge clk);
    if (home_snoop[target].active) begin
      fail($sformatf("home snoop of line %0d waited for writeback buffer room", target));
    end else begin
      $display("home snoop of line %0d answered %0d cycles after it was sent", target, cycle - asked);
    end
    if (snoop_answer_data[target] != 1) fail("the home snoop was not answered with the data");
    if (sent_wb_q.size() != 0) fail("a line reached the writeback buffer while it was full");
    wb_hold = 0;
    wait_quiet();
    repeat (200) @(posedge clk);
    for (int li = 0; li < 3; li++) if (li != target) others.push_back(li);
    if (sent_wb_q.size() != 2 || sent_wb_q[0] != others[0] || sent_wb_q[1] != others[1])
      fail($sformatf("%0d lines written back, the snooped line among them or others missing",
                     sent_wb_q.size()));
    if (count_wbsnp != 0) fail("answered from the writeback buffer");
    issue(1, 0, RS, target);
    wait_quiet();
    if (state[1][0][target] == CI) fail("the later read of the snooped line was not filled");
  endtask

  // lookups of the line under test and the end of its home snoop, for the straddle tests
  int straddle_line;
  longint straddle_removed_at;
  longint straddle_search_at;
  bit straddle_cam_hit;
  int straddle_phase;
  bit straddle_snoop_open;
  logic [CORES-1:0] straddle_presence;
  logic [`KMR_SF_ST_W-1:0] straddle_state;

  always @(posedge clk) begin
    if (!rst && straddle_line >= 0) begin
      if (dut.remove_valid && int'(dut.remove_index) >= `KMR_LTT_REQ_ENTRIES
          && int'(dut.remove_index) < `KMR_LTT_REQ_ENTRIES + `KMR_LTT_SNP_ENTRIES
          && straddle_removed_at == 0)
        straddle_removed_at = cycle;
      if (dut.u_lookup.search && int'(dut.u_lookup.c_index) < `KMR_LTT_REQ_ENTRIES
          && dut.u_lookup.c_line == lines[straddle_line] && straddle_search_at == 0) begin
        straddle_search_at = cycle;
        straddle_cam_hit = dut.u_lookup.cam_hit;
      end
      if (dut.u_ltt.decide && int'(dut.u_ltt.s_rec_index) < `KMR_LTT_REQ_ENTRIES
          && dut.u_ltt.s_rec_line == lines[straddle_line] && dut.u_ltt.u_decision.u_decide.s_first
          && straddle_phase < 0) begin
        straddle_phase = dut.u_ltt.d_phase;
        straddle_snoop_open = home_snoop[straddle_line].active;
        straddle_presence = dut.u_ltt.s_rec_presence[0+:CORES];
        straddle_state = dut.u_ltt.s_rec_state[0+:`KMR_SF_ST_W];
      end
    end
  end

  // Core 1.0 holds a line in S, and core 0.0 sends ReadUnique for it, which escalates and sends
  // SnpInv to core 1.0. A home SnpUnique of the line is injected at every offset from the request,
  // one line per offset, so that its lookup issues before, with and after the answer of that
  // invalidation. Once the invalidation is answered the snoop passes the escalated read, and it
  // must not snoop core 1.0 again on a record that misses the answer: core 1.0 would answer from I
  // and the engine would log a protocol error.
  task automatic straddle_inval_test();
    int li;
    int resnooped;
    longint sent;
    answer_delay = 6;
    resnooped = 0;
    li = 0;
    for (int offset = 0; offset < 48 && li < pool; offset++) begin
      issue(1, 0, RS, li);
      wait_quiet();
      if (state[1][0][li] != CS) fail($sformatf("core 1.0 holds line %0d in %0d, not S", li,
                                                state[1][0][li]));
      grant_hold[li] = 1;
      snoops_to[1][li] = 0;
      issue(0, 0, RU, li);
      sent = cycle;
      while (cycle < sent + offset) @(posedge clk);
      inject_snoop = li;
      wait (inject_snoop < 0);
      wait (!home_snoop[li].active);
      grant_hold[li] = 0;
      wait_quiet();
      if (snoops_to[1][li] > 1) begin
        resnooped++;
        $display("straddle: offset %0d, core 1.0 snooped %0d times", offset, snoops_to[1][li]);
      end
      if (state[0][0][li] != CM) fail($sformatf("offset %0d: the ReadUnique was not filled", offset));
      li++;
    end
    $display("straddle: %0d lines, core 1.0 snooped again at %0d offsets", li, resnooped);
  endtask

  // Core 0.0 holds a line in E with the socket in O. A home SnpUnique takes the line away, or a
  // SnpShared leaves it shared, while core 1.0 sends a ReadShared (after SnpUnique) or a
  // ReadUnique (after SnpShared) for it. One line is used per offset, and the request is sent at
  // every cycle from the snoop's injection to a few cycles after the snoop has left the CAM, so
  // that its lookup is taken before, across and after the snoop's last snoop filter writes. A
  // request that decides after the snoop has been answered must see the snoop's effect in its
  // record, and the model checks the outcome at every offset.
  task automatic straddle_test(int snoop_op);
    int request_op;
    int span;
    int li;
    int chained;
    int missed;
    int nearest;
    longint injected;
    request_op = snoop_op == 1 ? RS : RU;
    inject_op = snoop_op;
    answer_delay = 2;
    span = -1;
    chained = 0;
    missed = 0;
    nearest = 1000;
    li = 0;
    for (int offset = -1000; offset <= 6 && li < pool; offset++) begin
      issue(0, 0, RS, li);
      wait_quiet();
      if (state[0][0][li] != CE) fail($sformatf("core 0.0 holds line %0d in %0d, not E", li,
                                                state[0][0][li]));
      straddle_line = li;
      straddle_removed_at = 0;
      straddle_search_at = 0;
      straddle_phase = -1;
      inject_snoop = li;
      wait (inject_snoop < 0);
      injected = cycle;
      if (span < 0) begin
        // the first line measures the snoop alone, from injection to its removal from the CAM
        wait (straddle_removed_at != 0);
        span = int'(straddle_removed_at - injected);
        offset = -span - 1;
        $display("straddle: snoop leaves the CAM %0d cycles after injection", span);
      end else begin
        while (cycle < injected + span + offset) @(posedge clk);
        issue(1, 0, request_op, li);
      end
      wait_quiet();
      if (straddle_search_at != 0) begin
        int relative;
        relative = int'(straddle_search_at - straddle_removed_at);
        $display("straddle: offset %0d, request searched %0d cycles after the snoop left the CAM, cam hit %0d, first decision phase %0d",
                 offset, relative, straddle_cam_hit, straddle_phase);
        if (straddle_cam_hit) chained++;
        else begin
          missed++;
          if (relative < nearest) nearest = relative;
        end
        if (straddle_phase == 7 && !straddle_snoop_open) begin
          if (snoop_op == 1 && straddle_presence[0])
            fail($sformatf("offset %0d: the request decided on core 0.0 present after SnpUnique",
                           offset));
          if (snoop_op == 0 && straddle_state == `KMR_SF_ST_O)
            fail($sformatf("offset %0d: the request decided on the socket in O after SnpShared",
                           offset));
        end
        if (state[1][0][li] == CI) fail($sformatf("offset %0d: the request was not served", offset));
      end
      straddle_line = -1;
      li++;
    end
    $display("straddle: %0d requests chained behind the snoop, %0d searched after it left, the nearest %0d cycles after",
             chained, missed, nearest);
    if (chained == 0 || missed == 0) fail("the offsets did not reach both sides of the snoop's end");
  endtask

  // early wakes, for tracing only
  always @(posedge clk) begin
    if (trace >= 3 && dut.u_ltt.m_peek_valid)
      $display("%0d PEEK entry %0d", cycle, dut.u_ltt.m_peek_index);
    if (trace >= 3 && dut.u_ltt.s_hand_valid)
      $display("%0d HAND entry %0d from %0d phase %0d woken %0d", cycle, dut.u_ltt.s_hand_index,
               dut.u_ltt.hand_pred, dut.u_ltt.phase[dut.u_ltt.s_hand_index*3+:3],
               dut.u_ltt.woken[dut.u_ltt.s_hand_index]);
    if (trace >= 3 && dut.u_ltt.decide && dut.u_ltt.u_decision.rec_hand)
      $display("%0d EARLY DECIDE entry %0d phase %0d miss %0d", cycle, dut.u_ltt.s_rec_index,
               dut.u_ltt.d_phase, dut.u_ltt.u_decision.u_decide.hand_miss);
  end

  // steps of one chained request, by LTT entry, for the hand-off tests
  always @(posedge clk) begin
    if (mode.substr(0, 6) == "handoff" && !rst) begin
      if (dut.u_ltt.m_remove_valid)
        $display("%0d step: entry %0d ends", cycle, dut.u_ltt.m_remove_index);
      if (dut.u_lookup.m_wake_valid)
        $display("%0d step: entry %0d woken", cycle, dut.u_lookup.m_wake_index);
      if (dut.u_ingress.retry_taken)
        $display("%0d step: entry %0d lookup taken", cycle, dut.u_ingress.s_retry_index);
      if (dut.u_lookup.issue)
        $display("%0d step: lookup issued for entry %0d", cycle, dut.u_lookup.c_index);
      if (dut.u_ltt.decide)
        $display("%0d step: entry %0d decided, phase %0d", cycle, dut.u_ltt.s_rec_index,
                 dut.u_ltt.d_phase);
    end
  end

  // Core 0.0 takes line 0 in M. One core of each cluster in turn then asks for the line while the
  // snoop of the first request waits at core 0.0, so that every later request is chained behind the
  // one before and every hand-off crosses clusters. A hand-off runs from the CompAck of one request
  // to the CompAck of the next.
  task automatic handoff_test(int op);
    localparam int CHAIN = 5;
    int chain_cluster[CHAIN];
    int chain_core[CHAIN];
    longint handoff;
    issue(0, 0, RU, 0);
    wait_quiet();
    if (state[0][0][0] != CM) fail("line 0 not held in M");
    stall_snoop[0][0] = 1;
    for (int step = 0; step < CHAIN; step++) begin
      chain_cluster[step] = (step + 1) % CLUSTERS;
      chain_core[step] = 1 + step / CLUSTERS;
      issue(chain_cluster[step], chain_core[step], op, 0);
      repeat (2) @(posedge clk);
    end
    wait (held_q.size() == 1);
    repeat (100) @(posedge clk);
    release_snoop(0);
    wait_quiet();
    for (int step = 1; step < CHAIN; step++) begin
      int c = chain_cluster[step];
      int k = chain_core[step];
      int before_c = chain_cluster[step-1];
      int before_k = chain_core[step-1];
      handoff = ack_at[c][k] - ack_at[before_c][before_k];
      $display("hand-off from core %0d.%0d to core %0d.%0d: %0d cycles", before_c, before_k, c, k,
               handoff);
      if (fill_done_at[c][k] <= ack_at[before_c][before_k])
        fail($sformatf("core %0d.%0d not filled after the hand-off", c, k));
      if (handoff > 25)
        fail($sformatf("cross-cluster hand-off of %0d cycles, over the 25 of the completion bound",
                       handoff));
    end
  endtask

  // Every core of the socket stores to line 0 at once. The requests reach the slice from the four
  // clusters in turn, so the chain grows while the line is handed along it, and every hand-off
  // from one CompAck to the next is held to the 25 cycles of the completion bound.
  task automatic handoff_burst_test();
    longint acks[$];
    int slow;
    issue(0, 0, RU, 0);
    wait_quiet();
    for (int k = 0; k < CORES; k++)
      for (int c = 0; c < CLUSTERS; c++) if (!(c == 0 && k == 0)) issue(c, k, RU, 0);
    wait_quiet();
    foreach (ack_at[c, k]) if (!(c == 0 && k == 0)) acks.push_back(ack_at[c][k]);
    acks.sort();
    slow = 0;
    for (int i = 1; i < acks.size(); i++) begin
      $display("hand-off %0d: %0d cycles", i, acks[i] - acks[i-1]);
      if (acks[i] - acks[i-1] > 25) slow++;
    end
    if (slow > 0)
      fail($sformatf("%0d of %0d hand-offs over the 25 cycles of the completion bound", slow,
                     acks.size() - 1));
  endtask

  // Every core stores to line 0, which this socket homes, in a loop for VISIT_CYCLES cycles: it
  // sends ReadUnique, and once it has sent its CompAck, at once WriteBack when the line is dirty or
  // Evict when it is clean, and then ReadUnique again. A core filled in E writes the line with
  // probability visit_store percent. The testbench's home serves the line one
  // transaction at a time in arrival order and keeps one RdUnique of each of the other
  // sockets queued, so each visit of the line to another socket begins with a home SnpUnique here.
  // Another socket asks again 1 to remote_gap cycles after its visit has ended, and with
  // remote_sockets below three, fewer sockets take part.
  // A visit here must serve every read that was queued before the snoop, and every read must
  // complete within the bound of Kenmare-SCB Interface, section Performance.
  localparam int VISIT_CYCLES = 10000;
  localparam int VISIT_QUEUED = 16;
  int remote_gap;
  int remote_sockets;
  int visit_store;
  bit visit_on;
  bit visit_issuing;
  int visit_queue[$];
  int visit_head;
  longint visit_start;
  longint visit_snoop_due;
  longint visit_answered;
  bit visit_answer_data;
  longint visit_end_due;
  int visit_acks;
  longint visit_remote_due[4];
  bit visit_due[CLUSTERS][CORES];
  int visit_due_reqid[CLUSTERS][CORES];
  bit visit_checked;
  int visit_passed;
  int visit_passed_snoops;
  int visit_snoops;
  int visit_grants;
  int visit_reads;
  longint visit_worst;
  string visit_worst_core;

  int visit_kept_fills;
  int visit_dirty_fills;

  always @(posedge clk) begin
    if (!rst && (visit_on || mode == "kept_fill") && dut.u_ltt.decide && dut.u_ltt.d_phase == 3'd7
        && dut.u_ltt.d_borrow) begin
      visit_kept_fills++;
      if (dut.u_ltt.d_kept_take) visit_dirty_fills++;
    end
  end

  task automatic visit_issue(int c, int k, int op);
    int id;
    id = k + 8 * reqid_next[c];
    while (extra[c][id].active) begin
      reqid_next[c] = (reqid_next[c] + 1) % 8;
      id = k + 8 * reqid_next[c];
    end
    reqid_next[c] = (reqid_next[c] + 1) % 8;
    request[c][k] = '{default: 0};
    request[c][k].active = 1;
    request[c][k].op = op;
    request[c][k].line = 0;
    request[c][k].reqid = id;
    request[c][k].issued = cycle;
    req_q[c].push_back('{{2'(op), 3'(k), 6'(id), lines[0]}, cycle});
    ops_issued++;
  endtask

  task automatic visit_filled(int c, int k);
    longint taken;
    taken = cycle - request[c][k].sent_at;
    visit_reads++;
    if (taken > visit_worst) begin
      visit_worst = taken;
      visit_worst_core = $sformatf("%0d.%0d sent at cycle %0d", c, k, request[c][k].sent_at);
    end
  endtask

  task automatic visit_escalated();
    visit_queue.push_back(0);
    if (home_snoop[0].active) visit_checked = 0;
  endtask

  task automatic visit_snoop_answered(bit with_data);
    int passed;
    visit_answered = cycle;
    visit_answer_data = with_data;
    passed = 0;
    if (visit_checked) begin
      foreach (visit_due[c, k]) begin
        if (visit_due[c][k] && request[c][k].active && request[c][k].op == RU
            && request[c][k].reqid == visit_due_reqid[c][k] && !request[c][k].filled) begin
          passed++;
          if (trace) $display("%0d VISIT read of core %0d.%0d passed by the home snoop", cycle, c, k);
        end
      end
    end
    visit_passed += passed;
    if (passed > 0) visit_passed_snoops++;
    for (int slot = 0; slot < WB_SLOTS; slot++)
      if (wb_slot[slot].valid && wb_slot[slot].line == lines[0]) wb_slot[slot].valid = 0;
  endtask

  task automatic visit_step();
    // cores: a read whose CompAck has left waits only for its end at the port
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int k = 0; k < CORES; k++) begin
        if (request[c][k].active && request[c][k].op == RU && request[c][k].filled
            && request[c][k].phase == 3) begin
          extra[c][request[c][k].reqid] = '{1, k, 0, 3, 2'b11, '0, request[c][k].issued, 0};
          extra_open++;
          request[c][k].active = 0;
          ops_done++;
        end
        if (!request[c][k].active) begin
          if (state[c][k][0] == CE) visit_issue(c, k, EV);
          else if (state[c][k][0] == CM) visit_issue(c, k, WB);
          else if (visit_issuing && idle_after[c][k] <= cycle) visit_issue(c, k, RU);
        end
      end
    end

    // the other sockets ask again a few cycles after their CompAck
    for (int r = 1; r < 4; r++) begin
      if (visit_remote_due[r] > 0 && cycle >= visit_remote_due[r]) begin
        visit_remote_due[r] = 0;
        visit_queue.push_back(r);
      end
    end

    // home transactions of line 0
    if (visit_head < 0 && visit_queue.size() > 0) begin
      visit_head = visit_queue.pop_front();
      visit_start = cycle;
      visit_answered = 0;
      visit_end_due = 0;
      if (visit_head == 0) begin
        // directory read, snoop of the owner in another socket and its data
        foreach (esc_q[i]) if (esc_q[i].line == 0) esc_q[i].due = cycle + 8 + 43 + 13;
        grant_hold[0] = 0;
        visit_acks = acks;
        visit_grants++;
      end else begin
        visit_snoop_due = cycle + 8;
      end
    end
    if (visit_head == 0 && visit_end_due == 0 && acks != visit_acks) begin
      grant_hold[0] = 1;
      visit_end_due = cycle + 2;
    end
    if (visit_head > 0) begin
      if (visit_snoop_due > 0 && cycle >= visit_snoop_due && !hsnp_valid && !home_snoop[0].active)
      begin
        visit_snoop_due = 0;
        visit_checked = socket_state[0] == LST_O && !esc_out[0];
        foreach (visit_due[c, k]) begin
          visit_due[c][k] = request[c][k].active && request[c][k].op == RU
              && !request[c][k].filled && request[c][k].sent_at > 0
              && request[c][k].sent_at <= cycle - VISIT_QUEUED;
          visit_due_reqid[c][k] = request[c][k].reqid;
        end
        visit_snoops++;
        home_snoop_issue(0, 1);
      end
      // data to the other socket, its CompAck and the memory write of dirty data
      if (visit_answered > 0 && visit_end_due == 0) begin
        longint written;
        visit_end_due = (visit_start + 51 > visit_answered ? visit_start + 51 : visit_answered) + 41;
        written = visit_answered + (visit_answer_data ? $urandom_range(60, 10) : 0);
        if (written > visit_end_due) visit_end_due = written;
      end
    end
    if (visit_head >= 0 && visit_end_due > 0 && cycle >= visit_end_due) begin
      if (visit_head > 0) begin
        version++;
        latest[0] = version;
        memory[0] = version;
        if (visit_issuing) visit_remote_due[visit_head] = cycle + $urandom_range(remote_gap, 1);
      end
      visit_head = -1;
    end
  endtask

  task automatic visit_test();
    visit_head = -1;
    visit_worst = 0;
    grant_hold[0] = 1;
    for (int r = 1; r <= remote_sockets; r++) visit_queue.push_back(r);
    visit_issuing = 1;
    visit_on = 1;
    repeat (VISIT_CYCLES) @(posedge clk);
    visit_issuing = 0;
    do @(posedge clk); while (visit_head >= 0 || visit_queue.size() > 0 || ops_done < ops_issued
                              || extra_open > 0);
    wait_quiet();
    visit_on = 0;
    $display("home visit: %0d reads, worst %0d cycles (core %s), %0d home snoops, %0d grants, %0d reads passed by %0d snoops, %0d fills from a kept line (%0d dirty)",
             visit_reads, visit_worst, visit_worst_core, visit_snoops, visit_grants, visit_passed,
             visit_passed_snoops, visit_kept_fills, visit_dirty_fills);
    if (visit_reads < CLUSTERS * CORES) fail($sformatf("only %0d reads completed", visit_reads));
    if (visit_worst > COMPLETION_LIMIT)
      fail($sformatf("a read took %0d cycles, over the bound of %0d", visit_worst,
                     COMPLETION_LIMIT));
    if (visit_passed > 0)
      fail($sformatf("%0d reads queued before a home snoop were passed by it (%0d snoops)",
                     visit_passed, visit_passed_snoops));
  endtask

  // Core 0.0 reads line 0, which this socket homes, through the home and is filled in E. It sends
  // its CompAck and at once Evict, while the ACK channel toward the home holds its read open, and
  // core 0.1 then sends ReadUnique, so the read of core 0.1 finds no holder behind the Evict.
  // It must be filled in E from the line that the read of core 0.0 kept, without a second
  // escalation.
  task automatic kept_fill_test();
    int escalations_before;
    open_read_ahead();
    if (request[0][0].fill_state != CE) fail("the read of core 0.0 was not filled in E");
    escalations_before = count_escalate;
    extra[0][request[0][0].reqid] = '{1, 0, 0, 2, 2'b11, '0, request[0][0].issued, 0};
    extra_open++;
    ops_done++;
    hold_acks(24);
    send_rsp(0, `KMR_OP_COMP_ACK, request[0][0].reqid, 0, 0, 0, 0, 0, 0);
    state[0][0][0] = CI;
    visit_issue(0, 0, EV);
    release_other_reads();
    repeat (6) @(posedge clk);
    issue(0, 1, RU, 0);
    wait_quiet();
    $display("kept fill: core 0.1 filled in %0d, %0d fills from a kept line, %0d escalations after the first",
             request[0][1].fill_state, visit_kept_fills, count_escalate - escalations_before);
    if (!request[0][1].filled) fail("the read of core 0.1 was not served");
    else if (request[0][1].fill_state != CE) fail("the read of core 0.1 was not filled in E");
    if (count_escalate != escalations_before) fail("the read of core 0.1 escalated");
    if (visit_kept_fills != 1) fail("the read of core 0.1 was not filled from the kept line");
  endtask

  // Every core stores to line 0 in a loop of LOOP_ROUNDS stores. A core asks for the line again
  // once a snoop has taken its copy and the port has ended its last request, so the new request
  // reaches its lookup while the line is being handed on. Every request must complete within the
  // bound of Kenmare-SCB Interface, section Performance, and every hand-off within the
  // HANDOFF_LIMIT cycles taken for it in Kenmare-SCB Architecture, section Completion bound.
  task automatic handoff_loop_test();
    int slow;
    int requests;
    longint worst_handoff;
    issue(0, 0, RU, 0);
    wait_quiet();
    if (state[0][0][0] != CM) fail("line 0 not held in M");
    loop_on = 1;
    for (int k = 0; k < CORES; k++)
      for (int c = 0; c < CLUSTERS; c++)
        if (!(c == 0 && k == 0)) begin
          loop_sent[c][k] = 1;
          issue(c, k, RU, 0);
        end
    requests = 0;
    while (requests < CLUSTERS * CORES * LOOP_ROUNDS) begin
      @(posedge clk);
      requests = 0;
      foreach (loop_sent[c, k]) requests += loop_sent[c][k];
    end
    wait_quiet();
    loop_on = 0;
    loop_acks.sort();
    slow = 0;
    worst_handoff = 0;
    for (int i = 1; i < loop_acks.size(); i++) begin
      if (loop_acks[i] - loop_acks[i-1] > HANDOFF_LIMIT) slow++;
      if (loop_acks[i] - loop_acks[i-1] > worst_handoff) worst_handoff = loop_acks[i] - loop_acks[i-1];
    end
    $display("store loop: %0d requests, worst completion %0d cycles (core %s), worst hand-off %0d cycles, %0d of %0d hand-offs over %0d, next request at most %0d cycles after the snoop",
             loop_completion.size(), loop_worst, loop_worst_core, worst_handoff, slow,
             loop_acks.size() - 1, HANDOFF_LIMIT, loop_gap);
    if (loop_completion.size() != CLUSTERS * CORES * LOOP_ROUNDS)
      fail($sformatf("%0d of %0d stores completed", loop_completion.size(),
                     CLUSTERS * CORES * LOOP_ROUNDS));
    if (loop_worst > COMPLETION_LIMIT)
      fail($sformatf("a store took %0d cycles, over the bound of %0d", loop_worst,
                     COMPLETION_LIMIT));
    if (slow > 0)
      fail($sformatf("%0d of %0d hand-offs over the %0d cycles of the completion bound", slow,
                     loop_acks.size() - 1, HANDOFF_LIMIT));
  endtask

  // early decisions that did not find the way of the read ahead
  int hand_misses;

  always @(posedge clk) begin
    if (!rst && dut.u_ltt.decide && dut.u_ltt.u_decision.u_decide.hand_miss) hand_misses++;
  end

  // Core 0.0 reads line 0 from core 1.0, which holds it in M, and core 2.0 asks for it behind that
  // read. The new entry of cluster 0 takes a double-bit error after its write, and core 0.0 holds
  // its CompAck, so the early lookup of core 2.0 does not find the way of the read ahead. It must
  // wait for that read to end and then snoop cluster 0 whole, as a lost way demands.
  task automatic handoff_lost_way_test();
    issue(1, 0, RU, 0);
    wait_quiet();
    if (state[1][0][0] != CM) fail("line 0 not held in M");
    answer_delay = 20;
    stall_ack[0][0] = 1;
    snoops_to[0][0] = 0;
    issue(0, 0, RU, 0);
    repeat (4) @(posedge clk);
    issue(2, 0, RU, 0);
    wait (snoop_out[1][0][0]);
    repeat (12) @(posedge clk);
    flip_way(0);
    answer_delay = 3;
    wait (fill_done_at[0][0] > 0);
    repeat (40) @(posedge clk);
    if (fill_done_at[2][0] != 0) fail("core 2.0 was filled before the CompAck ahead of it");
    stall_ack[0][0] = 0;
    send_rsp(0, `KMR_OP_COMP_ACK, request[0][0].reqid, 0, 0, 0, 0, 0, 1);
    wait_quiet();
    $display("%0d early decisions missed the way ahead, %0d snoops to cluster 0", hand_misses,
             snoops_to[0][0]);
    if (hand_misses == 0) fail("the early lookup found the lost way");
    if (fill_done_at[2][0] == 0) fail("core 2.0 not filled");
    if (snoops_to[0][0] < CORES) fail("cluster 0 was not snooped whole");
  endtask

  // conflict-free traffic as the four cluster ports offer it to one slice
  // Each port keeps a quarter of its 64 requests at the slice, ReadShared forwarded inside the
  // cluster and Evicts of lines read earlier. Four slices make 0.9 lookups per cycle for each port
  // only if each slice makes 0.9 for the four ports together.
  localparam int RATE_LINES = 384;
  localparam int RATE_WINDOW = 16;
  localparam int RATE_DISTANCE = 32;
  localparam int RATE_IDS = 64;
  localparam real RATE_LIMIT = 0.9;

  typedef struct {
    bit active;
    int op;
    int core;
    int line;
    bit answered;
    bit finished;
    longint sent;
    longint snooped;
  } rate_request_t;

  typedef struct {
    int op;
    int core;
    int line;
  } rate_op_t;

  logic [LINE_W-1:0] rate_line[CLUSTERS][RATE_LINES];
  int rate_index[logic [LINE_W-1:0]];
  int rate_state[CLUSTERS][RATE_LINES][CORES];
  bit rate_read_done[CLUSTERS][RATE_LINES];
  rate_request_t rate_request[CLUSTERS][RATE_IDS];
  rate_op_t rate_ops[CLUSTERS][$];
  rsp_item_t rate_later[CLUSTERS][$];
  int rate_open[CLUSTERS];
  int rate_next_id[CLUSTERS];
  int rate_issued[CLUSTERS];
  int rate_finished;
  int rate_forwards;
  int rate_comps;
  longint rate_to_snoop;
  int rate_grant_index_q[$];

  task automatic rate_answer(int c, int op, int id, int k, int st, bit hit, int delay);
    logic [`KMR_CRSPU_W-1:0] msg;
    msg = '0;
    msg[`KMR_CRSPU_ID] = 9'(id);
    msg[`KMR_CRSPU_CORE] = 3'(k);
    msg[`KMR_CRSPU_STATE] = 2'(st);
    msg[`KMR_CRSPU_OP] = 3'(op);
    msg[`KMR_CRSPU_HIT] = hit;
    rate_later[c].push_back('{msg, cycle + delay, k, 0});
  endtask

  task automatic rate_snoop(int c, logic [`KMR_CSNP_W-1:0] msg);
    int k;
    int rk;
    int id;
    int j;
    int delay;
    k = msg[`KMR_CSNP_CORE];
    rk = msg[`KMR_CSNP_REQ_CORE];
    id = msg[`KMR_CSNP_REQID];
    if (!rate_index.exists(msg[`KMR_CSNP_LINE]) || rate_index[msg[`KMR_CSNP_LINE]] / RATE_LINES != c) begin
      fail($sformatf("snoop of port %0d for a line it does not use", c));
      return;
    end
    j = rate_index[msg[`KMR_CSNP_LINE]] % RATE_LINES;
    if (msg[`KMR_CSNP_OP] != `KMR_OP_SNP_FWD_SHARED) begin
      fail($sformatf("snoop %0d of line %0d.%0d, only SnpFwdShared is expected", msg[`KMR_CSNP_OP], c, j));
      return;
    end
    if (rate_state[c][j][k] == CI) fail($sformatf("forward from core %0d.%0d without line %0d", c, k, j));
    if (!rate_request[c][id].active || rate_request[c][id].op != RS || rate_request[c][id].core != rk
        || rate_request[c][id].line != j)
      fail($sformatf("forward of line %0d.%0d to no read of core %0d.%0d", c, j, c, rk));
    rate_request[c][id].snooped = cycle;
    rate_to_snoop += cycle - rate_request[c][id].sent;
    rate_forwards++;
    // the holder answers, and the requester acknowledges the forwarded line later
    rate_state[c][j][k] = CS;
    rate_state[c][j][rk] = CS;
    delay = $urandom_range(5, 2);
    rate_answer(c, `KMR_OP_SNP_RESP_FWDED, msg[`KMR_CSNP_SNPID], k, CS, 1, delay);
    rate_answer(c, `KMR_OP_COMP_ACK, id, rk, 0, 0, delay + $urandom_range(10, 7));
    rate_request[c][id].answered = 1;
  endtask

  task automatic rate_fill(int c, logic [`KMR_CDATD_W-1:0] msg);
    int id;
    id = msg[`KMR_CDATD_REQID];
    if (!rate_request[c][id].active || rate_request[c][id].op != RS || rate_request[c][id].answered
        || msg[`KMR_CDATD_ERR]) begin
      fail($sformatf("fill of port %0d id %0d without a read that misses", c, id));
      return;
    end
    if (msg[`KMR_CDATD_BEAT] == 1) begin
      rate_state[c][rate_request[c][id].line][rate_request[c][id].core] = msg[`KMR_CDATD_STATE];
      rate_answer(c, `KMR_OP_COMP_ACK, id, rate_request[c][id].core, 0, 0, $urandom_range(2, 1));
      rate_request[c][id].answered = 1;
    end
  endtask

  task automatic rate_completion(int c, logic [`KMR_CRSPD_W-1:0] msg);
    int id;
    id = msg[`KMR_CRSPD_REQID];
    if (!rate_request[c][id].active || rate_request[c][id].op != EV
        || msg[`KMR_CRSPD_OP] != `KMR_OP_COMP || msg[`KMR_CRSPD_ERR] || msg[`KMR_CRSPD_STATE] != CI) begin
      fail($sformatf("completion of port %0d id %0d is not the Comp of an Evict", c, id));
      return;
    end
    rate_state[c][rate_request[c][id].line][rate_request[c][id].core] = CI;
    rate_request[c][id].answered = 1;
    rate_comps++;
  endtask

  task automatic rate_done(int c, int id);
    if (!rate_request[c][id].active || !rate_request[c][id].answered) begin
      fail($sformatf("done of port %0d id %0d before its last message", c, id));
      return;
    end
    if (rate_request[c][id].op == RS) rate_read_done[c][rate_request[c][id].line] = 1;
    rate_request[c][id].active = 0;
    rate_open[c]--;
    rate_finished++;
  endtask

  task automatic rate_step();
    for (int c = 0; c < CLUSTERS; c++) begin
      if (req_valid[c] && req_ready[c]) begin
        rate_request[c][req_q[c][0].msg[`KMR_CREQ_REQID]].sent = cycle - 1;
        void'(req_q[c].pop_front());
      end
      if (rspu_valid[c] && rspu_ready[c]) void'(rsp_q[c].pop_front());
      if (datu_valid[c] && datu_ready[c]) void'(dat_q[c].pop_front());
      if (snp_valid[c] && snp_ready[c]) rate_snoop(c, snp_msg[c*`KMR_CSNP_W+:`KMR_CSNP_W]);
      if (rspd_valid[c] && rspd_ready[c]) rate_completion(c, rspd_msg[c*`KMR_CRSPD_W+:`KMR_CRSPD_W]);
      if (datd_valid[c] && datd_ready[c]) rate_fill(c, datd_msg[c*`KMR_CDATD_W+:`KMR_CDATD_W]);
      if (done_valid[c]) rate_done(c, done_reqid[c*6+:6]);
    end

    // answers that have fallen due, in the order they fall due
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int i = 0; i < rate_later[c].size(); i++) begin
        if (rate_later[c][i].due <= cycle) begin
          rsp_q[c].push_back(rate_later[c][i]);
          rate_later[c].delete(i);
          i--;
        end
      end
    end

    // the home grants every escalated read, a line that no other socket holds
    if (esc_valid && esc_ready) begin
      for (int beat = 0; beat < 2; beat++) begin
        grant_beat_q.push_back(beat);
        grant_index_q.push_back(esc_index);
        grant_line_q.push_back(0);
        grant_state_q.push_back(LST_O);
      end
    end
    if (grant_valid && grant_ready) begin
      void'(grant_beat_q.pop_front());
      void'(grant_index_q.pop_front());
      void'(grant_line_q.pop_front());
      void'(grant_state_q.pop_front());
    end
    if (wb_valid && wb_ready || evict_valid && evict_ready || wbsnp_valid && wbsnp_ready
        || lrsp_valid && lrsp_ready || ldat_valid && ldat_ready)
      fail("message toward a home in conflict-free traffic");
    if (timeout_valid && timeout_ready || lost_valid && lost_ready) fail("timeout or lost line");

    // each port offers its next operation while it has room in its window
    for (int c = 0; c < CLUSTERS; c++) begin
      while (rate_ops[c].size() > 0 && rate_open[c] < RATE_WINDOW) begin
        rate_op_t op;
        int id;
        logic [`KMR_CREQ_W-1:0] msg;
        op = rate_ops[c][0];
        if (op.op == EV && !rate_read_done[c][op.line]) break;
        id = rate_next_id[c];
        while (rate_request[c][id].active) id = (id + 1) % RATE_IDS;
        rate_next_id[c] = (id + 1) % RATE_IDS;
        void'(rate_ops[c].pop_front());
        rate_request[c][id] = '{1, op.op, op.core, op.line, 0, 0, 0, 0};
        rate_open[c]++;
        rate_issued[c]++;
        msg = '0;
        msg[`KMR_CREQ_LINE] = rate_line[c][op.line];
        msg[`KMR_CREQ_REQID] = 6'(id);
        msg[`KMR_CREQ_CORE] = 3'(op.core);
        msg[`KMR_CREQ_OP] = 2'(op.op);
        req_q[c].push_back('{msg, cycle});
      end
    end
  endtask

  task automatic rate_wait_idle();
    bit busy;
    do begin
      @(posedge clk);
      busy = 0;
      for (int c = 0; c < CLUSTERS; c++)
        if (rate_ops[c].size() > 0 || rate_open[c] > 0) busy = 1;
    end while (busy);
    repeat (50) @(posedge clk);
  endtask

  task automatic rate_test();
    int targets[CLUSTERS];
    longint lookups[CLUSTERS];
    longint start;
    longint window;
    longint offered;
    longint stall_free;
    longint stall_retry;
    longint stall_set;
    longint stall_room;
    longint stall_same;
    longint stall_pending;
    longint stall_other;
    longint occupancy;
    real rate;
    bit issued;

    for (int c = 0; c < CLUSTERS; c++) begin
      for (int j = 0; j < RATE_LINES; j++) begin
        do rate_line[c][j] = make_line(0);
        while (rate_index.exists(rate_line[c][j]) || line_of.exists(rate_line[c][j]));
        rate_index[rate_line[c][j]] = c * RATE_LINES + j;
        for (int k = 0; k < CORES; k++) rate_state[c][j][k] = CI;
        rate_ops[c].push_back('{RS, j % CORES, j});
      end
    end
    rate_wait_idle();
    for (int c = 0; c < CLUSTERS; c++)
      for (int j = 0; j < RATE_LINES; j++)
        if (rate_state[c][j][j%CORES] == CI) fail($sformatf("line %0d.%0d not filled", c, j));
    if (rate_forwards != 0) fail("a first read was forwarded");

    for (int c = 0; c < CLUSTERS; c++) begin
      for (int j = 0; j < RATE_LINES; j++) begin
        rate_read_done[c][j] = 0;
        rate_ops[c].push_back('{RS, (j + 1) % CORES, j});
        if (j >= RATE_DISTANCE)
          rate_ops[c].push_back('{EV, (j - RATE_DISTANCE) % CORES, j - RATE_DISTANCE});
      end
      targets[c] = rate_issued[c] + rate_ops[c].size();
    end

    // the window opens once every port has a full window and closes when the last one is offered
    repeat (200) @(posedge clk);
    for (int c = 0; c < CLUSTERS; c++) lookups[c] = 0;
    start = cycle;
    window = 0;
    offered = 0;
    stall_free = 0;
    stall_retry = 0;
    stall_set = 0;
    stall_room = 0;
    stall_same = 0;
    stall_pending = 0;
    stall_other = 0;
    occupancy = 0;
    do begin
      @(posedge clk);
      window++;
      for (int c = 0; c < CLUSTERS; c++) begin
        if (perf_lookup[c]) lookups[c]++;
        occupancy += rate_open[c];
      end
      if (|req_valid && !(|(req_valid & req_ready))) begin
        offered++;
        if (!dut.u_ingress.s_free_request_valid) stall_free++;
        else if (dut.u_ingress.s_retry_valid) stall_retry++;
        else if (dut.u_ingress.s_request_set_busy) stall_set++;
        else if (dut.u_lookup.u_issue.c_valid_reg && !dut.u_lookup.u_issue.issue) begin
          if (!dut.u_lookup.u_issue.s_issue_room) stall_room++;
          else if (dut.u_lookup.u_issue.same_set) stall_same++;
          else stall_pending++;
        end else stall_other++;
      end
      issued = 1;
      for (int c = 0; c < CLUSTERS; c++) if (rate_issued[c] < targets[c]) issued = 0;
    end while (!issued);
    rate_wait_idle();

    rate = 0.0;
    for (int c = 0; c < CLUSTERS; c++) begin
      $display("port %0d: %0d lookups in %0d cycles (%0.3f)", c, lookups[c], window,
               real'(lookups[c]) / real'(window));
      rate += real'(lookups[c]) / real'(window);
    end
    $display("requests open per port %0.1f, ReadShared to SnpFwdShared %0.1f cycles",
             real'(occupancy) / real'(window * CLUSTERS), real'(rate_to_snoop) / real'(rate_forwards));
    $display("cycles with requests offered and none taken per cycle: %0.4f, for want of a free entry %0.4f, behind a repeated lookup %0.4f, behind a write of the set %0.4f, issue held for queue room %0.4f, for the same set %0.4f, for a pending write %0.4f, other sources %0.4f",
             real'(offered) / real'(window), real'(stall_free) / real'(window),
             real'(stall_retry) / real'(window), real'(stall_set) / real'(window),
             real'(stall_room) / real'(window), real'(stall_same) / real'(window),
             real'(stall_pending) / real'(window), real'(stall_other) / real'(window));
    $display("MEASURED engine_port_rate %0.3f", rate);
    if (rate_forwards != RATE_LINES * CLUSTERS) fail($sformatf("%0d forwards", rate_forwards));
    if (rate_comps != (RATE_LINES - RATE_DISTANCE) * CLUSTERS) fail($sformatf("%0d Comps", rate_comps));
    if (rate < RATE_LIMIT)
      fail($sformatf("the slice made %0.3f lookups per cycle, the specification's minimum is %0.1f",
                     rate, RATE_LIMIT));
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops_total)) ops_total = 2000;
    if (!$value$plusargs("lines=%d", pool)) pool = 16;
    if (!$value$plusargs("snoop_rate=%d", snoop_rate)) snoop_rate = 20;
    if (!$value$plusargs("ready=%d", ready_rate)) ready_rate = 80;
    if (!$value$plusargs("own_home=%d", own_home_rate)) own_home_rate = 30;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("trace=%d", trace)) trace = 0;
    if (!$value$plusargs("alias=%d", alias_set)) alias_set = -1;
    if (!$value$plusargs("grant_o=%d", grant_o_rate)) grant_o_rate = 50;
    if (!$value$plusargs("to_core=%d", to_core)) to_core = 0;
    if (!$value$plusargs("answer_delay=%d", answer_delay)) answer_delay = 0;
    if (!$value$plusargs("ack_delay=%d", ack_delay)) ack_delay = 0;
    if (!$value$plusargs("early_ack_at=%d", early_ack_at)) early_ack_at = 0;
    if (!$value$plusargs("remote_gap=%d", remote_gap)) remote_gap = 6;
    if (!$value$plusargs("remote_sockets=%d", remote_sockets)) remote_sockets = 3;
    if (!$value$plusargs("visit_store=%d", visit_store)) visit_store = 50;
    evict_delay = 0;
    inject_snoop = -1;
    inject_op = 1;
    straddle_line = -1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    version = 0;
    for (int li = 0; li < MAX_LINES; li++) begin
      if (mode == "walk" || mode == "lost_home") begin
        lines[li] = make_line(1 + li % 2);
        while (line_of.exists(lines[li])) lines[li] = make_line(1 + li % 2);
      end else if (mode.substr(0, 8) == "lost_home" || mode == "error_grant") begin
        // sets that a quiet walk reaches about 1,500 cycles after a link goes down
        lines[li] = make_set_line(1 + li % 2, 1500 + li);
      end else if (alias_set >= 0) begin
        lines[li] = make_alias_line($urandom_range(99) < own_home_rate ? 0 : $urandom_range(3, 1));
        while (line_of.exists(lines[li])) lines[li] = make_alias_line($urandom_range(3, 1));
      end else begin
        lines[li] = make_line($urandom_range(99) < own_home_rate ? 0 : $urandom_range(3, 1));
        while (line_of.exists(lines[li])) lines[li] = make_line($urandom_range(3, 1));
      end
      line_of[lines[li]] = li;
      version++;
      latest[li] = version;
      memory[li] = version;
      socket_state[li] = LST_I;
    end
    foreach (state[c, k, li]) state[c][k][li] = CI;
    req_valid = '0;
    rspu_valid = '0;
    datu_valid = '0;
    hsnp_valid = 0;
    grant_valid = 0;
    snp_ready = '0;
    rspd_ready = '0;
    datd_ready = '0;
    esc_ready = 0;
    ack_ready = 0;
    wb_ready = 0;
    evict_ready = 0;
    wbsnp_ready = 0;
    timeout_ready = 0;
    lost_ready = 0;
    contain_force = '0;
    lrsp_ready = 0;
    ldat_ready = 0;
    wb_expect_beat = 0;
    expect_contain = mode.substr(0, 6) == "contain" || mode == "walk";
    link_down = 3'b000;
    rspd_hold = 0;
    poison_beat = 0;
    if (mode == "latency" || mode == "rate" || mode.substr(0, 6) == "handoff"
        || mode.substr(0, 4) == "evict" || mode.substr(0, 4) == "bcast" || mode == "park_cycle"
        || mode == "park_order" || mode.substr(0, 10) == "snoop_order"
        || mode.substr(0, 8) == "lost_home" || mode == "error_grant"
        || mode == "poison_line" || mode == "unique_snoop" || mode.substr(0, 5) == "count_"
        || mode.substr(0, 7) == "straddle" || mode == "visit" || mode == "kept_fill"
        || expect_contain)
    begin
      ready_rate = 100;
      snoop_rate = 0;
    end
    if (mode.substr(0, 4) == "evict" || mode.substr(0, 4) == "bcast" || mode == "park_cycle"
        || mode == "park_order" || mode.substr(0, 10) == "snoop_order"
        || mode.substr(0, 8) == "lost_home" || mode == "error_grant"
        || mode == "poison_line" || mode == "unique_snoop" || mode.substr(0, 5) == "count_"
        || mode.substr(0, 6) == "handoff"
        || mode.substr(0, 7) == "straddle" || mode == "visit" || mode == "kept_fill"
        || expect_contain)
      ops_total = 0;
    repeat (5) @(posedge clk);
    rst <= 0;
    wait (init_done);
    if (mode == "latency") begin
      latency_test();
    end else if (mode == "rate") begin
      ops_total = 0;
      rate_test();
    end else if (mode == "evict_clean") begin
      evict_test(0, "none");
    end else if (mode == "evict_dirty") begin
      evict_test(1, "none");
    end else if (mode == "evict_snoop") begin
      evict_test(1, "snoop");
    end else if (mode == "evict_request") begin
      evict_test(1, "request");
    end else if (mode == "evict_request_clean") begin
      evict_test(0, "request");
    end else if (mode == "bcast") begin
      bcast_test();
    end else if (mode == "bcast_two") begin
      bcast_two_test();
    end else if (mode == "bcast_park") begin
      bcast_park_test();
    end else if (mode == "count_ways") begin
      count_ways_test();
    end else if (mode == "count_protocol") begin
      count_protocol_test();
    end else if (mode == "contain_other_holder") begin
      contain_other_holder_test();
    end else if (mode == "park_cycle") begin
      park_cycle_test();
    end else if (mode == "bcast_kept") begin
      bcast_kept_test();
    end else if (mode == "contain_snoop") begin
      contain_snoop_test();
    end else if (mode == "contain_ack") begin
      contain_ack_test();
    end else if (mode == "contain_wb") begin
      contain_wb_test();
    end else if (mode == "contain_owned") begin
      contain_owned_test();
    end else if (mode == "contain_queued") begin
      contain_queued_test();
    end else if (mode == "contain_requester") begin
      contain_requester_test();
    end else if (mode == "contain_chained") begin
      contain_chained_test();
    end else if (mode == "contain_late_data") begin
      contain_late_data_test();
    end else if (mode == "contain_late_wb") begin
      contain_late_wb_test();
    end else if (mode == "wb_full_snoop") begin
      wb_full_test(0);
    end else if (mode == "wb_full_transit") begin
      wb_full_test(1);
    end else if (mode == "contain_wb_cancel") begin
      contain_wb_cancel_test();
    end else if (mode == "contain_report_held") begin
      contain_report_held_test();
    end else if (mode == "straddle_inval") begin
      straddle_inval_test();
    end else if (mode == "contain_kept") begin
      contain_kept_test();
    end else if (mode == "contain_early_evict") begin
      contain_early_evict_test();
    end else if (mode == "handoff_early_ack") begin
      early_ack_test();
    end else if (mode == "handoff_early_evict") begin
      handoff_early_evict_test();
    end else if (mode == "walk") begin
      walk_test();
    end else if (mode == "lost_home") begin
      lost_home_test();
    end else if (mode == "lost_home_unique") begin
      lost_home_unique_test();
    end else if (mode == "lost_home_grant") begin
      error_grant_test(0);
    end else if (mode == "error_grant") begin
      error_grant_test(1);
    end else if (mode == "evict_done") begin
      evict_done_test();
    end else if (mode == "poison_line") begin
      poison_line_test();
    end else if (mode == "park_order") begin
      park_order_test();
    end else if (mode == "snoop_order") begin
      snoop_order_test(0);
    end else if (mode == "snoop_order_shared") begin
      snoop_order_test(1);
    end else if (mode == "unique_snoop") begin
      unique_snoop_test();
    end else if (mode == "contain_successor") begin
      contain_successor_test();
    end else if (mode == "handoff_cross") begin
      handoff_test(RU);
    end else if (mode == "handoff_cross_shared") begin
      handoff_test(RS);
    end else if (mode == "handoff_burst") begin
      handoff_burst_test();
    end else if (mode == "handoff_loop") begin
      handoff_loop_test();
    end else if (mode == "handoff_lost_way") begin
      handoff_lost_way_test();
    end else if (mode == "straddle_unique") begin
      straddle_test(1);
    end else if (mode == "straddle_shared") begin
      straddle_test(0);
    end else if (mode == "visit") begin
      visit_test();
    end else if (mode == "kept_fill") begin
      kept_fill_test();
    end else begin
      fork
        begin
          wait (ops_issued >= ops_total);
          snoop_rate = 0;
          wait (ops_done >= ops_issued && !hsnp_valid);
          repeat (300) @(posedge clk);
        end
        // watchdog: every operation completes well within 20,000 cycles of the one before
        begin
          longint progress_at;
          int done_seen;
          progress_at = cycle;
          done_seen = ops_done;
          while (cycle - progress_at < 20000) begin
            @(posedge clk);
            if (ops_done != done_seen || ops_done >= ops_total) begin
              done_seen = ops_done;
              progress_at = cycle;
            end
          end
          fail($sformatf("hang: no operation done for 20000 cycles, %0d of %0d done", ops_done,
                         ops_issued));
        end
      join_any
    end
    foreach (request[c, k])
      if (request[c][k].active && cycle - request[c][k].issued > 4000)
        fail($sformatf("request of core %0d.%0d open for %0d cycles", c, k,
                       cycle - request[c][k].issued));
    for (int li = 0; li < pool; li++)
      if (home_snoop[li].active) fail($sformatf("home snoop of line %0d unanswered", li));
    $display("ops %0d forwards %0d escalations %0d acks %0d home snoops %0d writebacks %0d evicts %0d dataless %0d stale lookups %0d cycles %0d",
             ops_done, count_forward, count_escalate, acks, count_home_snoop, count_wb,
             count_evict, count_dataless, count_stale, cycle);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
