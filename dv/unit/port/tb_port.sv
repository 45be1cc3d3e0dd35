`include "kmr_defs.vh"

module tb_port;

  localparam int SLICES = `KMR_SLICES;
  localparam int ID_W = `KMR_REQID_W;
  localparam int IDS = 1 << ID_W;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int REQ_W = `KMR_CREQ_W;
  localparam int RSPU_W = `KMR_CRSPU_W;
  localparam int DATU_W = `KMR_CDATU_W;
  localparam int SNP_W = `KMR_CSNP_W;
  localparam int RSPD_W = `KMR_CRSPD_W;
  localparam int DATD_W = `KMR_CDATD_W;
  localparam int REQ_CREDITS = `KMR_CL_REQ_CREDITS;
  localparam int RSP_CREDITS = `KMR_CL_RSP_CREDITS;
  localparam int DAT_CREDITS = `KMR_CL_DAT_CREDITS;
  localparam int DOWN_MAX = `KMR_CL_DOWN_CREDITS_MAX;
  localparam int ENTRIES = 128;
  localparam int PROBE_ENTRY = 120;
  localparam int SNOOPS_PER_SLICE = 8;
  localparam longint WATCHDOG = 400000;

  // opcodes as integers
  localparam int OP_READ_SHARED = int'(`KMR_OP_READ_SHARED);
  localparam int OP_READ_UNIQUE = int'(`KMR_OP_READ_UNIQUE);
  localparam int OP_WRITE_BACK = int'(`KMR_OP_WRITE_BACK);
  localparam int OP_EVICT = int'(`KMR_OP_EVICT);
  localparam int OP_SNP_RESP = int'(`KMR_OP_SNP_RESP);
  localparam int OP_SNP_RESP_DATA = int'(`KMR_OP_SNP_RESP_DATA);
  localparam int OP_SNP_RESP_FWDED = int'(`KMR_OP_SNP_RESP_FWDED);
  localparam int OP_COMP_ACK = int'(`KMR_OP_COMP_ACK);
  localparam int OP_WB_DATA = int'(`KMR_OP_WB_DATA);

  // channel indices of the down credit pools
  localparam int SNP = 0;
  localparam int RSPD = 1;
  localparam int DATD = 2;

  // slice transaction phases
  localparam int WAIT_COMPACK = 1;
  localparam int WAIT_WBDATA = 2;
  localparam int WAIT_SENT = 3;
  localparam int PARKED = 4;
  localparam int ENDED = 5;

  typedef struct {
    logic [SNP_W-1:0] msg;
    longint at;
  } snp_item_t;

  typedef struct {
    logic [RSPD_W-1:0] msg;
    longint at;
    int done_id;
  } rspd_item_t;

  typedef struct {
    logic [DATD_W-1:0] msg;
    longint at;
  } datd_item_t;

  typedef struct {
    logic [RSPU_W-1:0] msg;
    int dest;
    longint at;
    int owner;
  } rspu_item_t;

  typedef struct {
    logic [DATU_W-1:0] msg;
    int dest;
    longint at;
    int owner;
  } datu_item_t;

  typedef struct {
    int id;
    longint at;
  } done_item_t;

  logic clk = 1'b0;
  logic rst;
  logic init_done;
  logic init_done_seen = 1'b1;
  logic rst_seen = 1'b0;

  logic s_cl_req_valid;
  logic [REQ_W-1:0] s_cl_req_msg;
  logic s_cl_req_credit;
  logic s_cl_rsp_valid;
  logic [RSPU_W-1:0] s_cl_rsp_msg;
  logic s_cl_rsp_credit;
  logic s_cl_dat_valid;
  logic [DATU_W-1:0] s_cl_dat_msg;
  logic s_cl_dat_credit;
  logic m_cl_snp_valid;
  logic [SNP_W-1:0] m_cl_snp_msg;
  logic m_cl_snp_credit;
  logic m_cl_rsp_valid;
  logic [RSPD_W-1:0] m_cl_rsp_msg;
  logic m_cl_rsp_credit;
  logic m_cl_dat_valid;
  logic [DATD_W-1:0] m_cl_dat_msg;
  logic m_cl_dat_credit;

  logic [SLICES-1:0] p2s_req_valid;
  logic [SLICES-1:0] p2s_req_ready;
  logic [SLICES*REQ_W-1:0] p2s_req_msg;
  logic [SLICES-1:0] p2s_rsp_valid;
  logic [SLICES-1:0] p2s_rsp_ready;
  logic [SLICES*RSPU_W-1:0] p2s_rsp_msg;
  logic [SLICES-1:0] p2s_dat_valid;
  logic [SLICES-1:0] p2s_dat_ready;
  logic [SLICES*DATU_W-1:0] p2s_dat_msg;
  logic [SLICES-1:0] s2p_snp_valid;
  logic [SLICES-1:0] s2p_snp_ready;
  logic [SLICES*SNP_W-1:0] s2p_snp_msg;
  logic [SLICES-1:0] s2p_rsp_valid;
  logic [SLICES-1:0] s2p_rsp_ready;
  logic [SLICES*RSPD_W-1:0] s2p_rsp_msg;
  logic [SLICES-1:0] s2p_dat_valid;
  logic [SLICES-1:0] s2p_dat_ready;
  logic [SLICES*DATD_W-1:0] s2p_dat_msg;
  logic [SLICES-1:0] s2p_done_valid;
  logic [SLICES*ID_W-1:0] s2p_done_reqid;
  logic [`KMR_PORT_ERR_W-1:0] err_protocol;
  logic [`KMR_CORES-1:0] contain_core_mask;

  always #5 clk = ~clk;

  // transfers and credits that a cluster drives while the port is in reset, which must not be taken
  bit reset_noise_enable;
  logic [5:0] noise_reg;
  wire [5:0] reset_noise = rst && reset_noise_enable ? noise_reg : 6'b0;

  always @(posedge clk) noise_reg <= 6'($urandom);

  kmr_port u_dut (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .contain_core_mask(contain_core_mask),
      .s_cl_req_valid(s_cl_req_valid | reset_noise[0]),
      .s_cl_req_msg(s_cl_req_msg),
      .s_cl_req_credit(s_cl_req_credit),
      .s_cl_rsp_valid(s_cl_rsp_valid | reset_noise[1]),
      .s_cl_rsp_msg(s_cl_rsp_msg),
      .s_cl_rsp_credit(s_cl_rsp_credit),
      .s_cl_dat_valid(s_cl_dat_valid | reset_noise[2]),
      .s_cl_dat_msg(s_cl_dat_msg),
      .s_cl_dat_credit(s_cl_dat_credit),
      .m_cl_snp_valid(m_cl_snp_valid),
      .m_cl_snp_msg(m_cl_snp_msg),
      .m_cl_snp_credit(m_cl_snp_credit | reset_noise[3]),
      .m_cl_rsp_valid(m_cl_rsp_valid),
      .m_cl_rsp_msg(m_cl_rsp_msg),
      .m_cl_rsp_credit(m_cl_rsp_credit | reset_noise[4]),
      .m_cl_dat_valid(m_cl_dat_valid),
      .m_cl_dat_msg(m_cl_dat_msg),
      .m_cl_dat_credit(m_cl_dat_credit | reset_noise[5]),
      .p2s_req_valid(p2s_req_valid),
      .p2s_req_ready(p2s_req_ready),
      .p2s_req_msg(p2s_req_msg),
      .p2s_rsp_valid(p2s_rsp_valid),
      .p2s_rsp_ready(p2s_rsp_ready),
      .p2s_rsp_msg(p2s_rsp_msg),
      .p2s_dat_valid(p2s_dat_valid),
      .p2s_dat_ready(p2s_dat_ready),
      .p2s_dat_msg(p2s_dat_msg),
      .s2p_snp_valid(s2p_snp_valid),
      .s2p_snp_ready(s2p_snp_ready),
      .s2p_snp_msg(s2p_snp_msg),
      .s2p_rsp_valid(s2p_rsp_valid),
      .s2p_rsp_ready(s2p_rsp_ready),
      .s2p_rsp_msg(s2p_rsp_msg),
      .s2p_dat_valid(s2p_dat_valid),
      .s2p_dat_ready(s2p_dat_ready),
      .s2p_dat_msg(s2p_dat_msg),
      .s2p_done_valid(s2p_done_valid),
      .s2p_done_reqid(s2p_done_reqid),
      .err_protocol(err_protocol)
  );

  // knobs
  string test_name;
  bit gen_enable;
  bit snoop_enable;
  int req_rate;
  int snoop_rate;
  int up_rate;
  int req_ready_rate;
  int sink_ready_rate;
  bit sink_block;
  int credit_rate;
  int response_delay;
  int done_delay;
  int reuse_bias;
  int stall_slice;
  int stall_cap;
  bit hold_completions;
  int pool[3];
  int init_delay;
  bit strict_pairs;
  bit credit_hold[3];

  // a core whose RSP down every SNP to it must follow
  int order_core;
  longint order_rsp_at;
  int order_others;

  // cluster side
  longint cycle;
  bit cluster_running;
  longint cluster_start;
  int req_credits;
  int rsp_credits;
  int dat_credits;
  int owed[3];
  int initial_owed[3];
  int given[3];
  int received[3];
  int free_ids[$];
  int cl_instances[IDS];
  int cl_op[IDS];
  int cl_beats[IDS];
  int cl_pieces[IDS];
  bit cl_finishing[IDS];
  rspu_item_t rspu_queue[$];
  datu_item_t datu_queue[$];
  bit datd_open[IDS];

  // Contained cores, as the port saw them a cycle ago. A fill whose beat 0 reaches the cluster after
  // the first cycle of its core's bit is an error fill, and so is its beat 1.
  logic [`KMR_CORES-1:0] contained_seen;
  longint contained_at[`KMR_CORES];
  bit fill_failed[IDS];
  int snoops_withdrawn;
  int snoops_withdrawn_waiting;
  int snoops_held_back;
  int fills_failed;
  int fills_failed_waiting;
  longint datd_open_cycle[IDS];
  bit interleave_fills;
  int fills_interleaved;
  int beats_between;

  // force one transfer of each kind, used by the error and reset tests
  bit force_req;
  logic [REQ_W-1:0] force_req_msg;
  bit force_req_expected;
  bit force_req_credited;
  bit force_rsp;
  logic [RSPU_W-1:0] force_rsp_msg;
  bit force_dat;
  logic [DATU_W-1:0] force_dat_msg;
  bit force_credit[3];
  bit send_on_first_credit;
  longint first_credit_cycle;
  longint first_request_cycle;
  int first_request_id;
  int first_request_phase;
  longint first_request_taken;

  // scoreboards
  logic [REQ_W-1:0] pending_req[IDS][$];
  snp_item_t expect_snp[SLICES][$];
  rspd_item_t expect_rspd[SLICES][$];
  datd_item_t expect_datd[SLICES][$];
  logic [RSPU_W-1:0] expect_rspu[SLICES][$];
  logic [DATU_W-1:0] expect_datu[SLICES][$];

  // Evicts the port has taken and not yet seen done, by id, and the core of each
  bit evict_open[IDS];
  int evict_core[IDS];
  bit evict_was_open[IDS];
  int evict_was_core[IDS];
  longint evict_changed[IDS];

  // slice side
  snp_item_t snp_queue[SLICES][$];
  rspd_item_t rspd_queue[SLICES][$];
  datd_item_t datd_queue[SLICES][$];
  done_item_t done_queue[SLICES][$];
  int parked[SLICES][$];
  bit txn_live[IDS];
  int txn_slice[IDS];
  int txn_phase[IDS];
  logic [REQ_W-1:0] txn_msg[IDS];
  bit txn_header[IDS];
  bit txn_cancel[IDS];
  int txn_beats[IDS];
  bit snoop_busy[SLICES][ENTRIES];
  bit snoop_answered[SLICES][ENTRIES];
  bit snoop_data[SLICES][ENTRIES];
  int snoop_beats[SLICES][ENTRIES];
  int snoops_open[SLICES];
  int sink_low[SLICES];
  int open_to[SLICES];

  // counts
  longint delivered[SLICES];
  longint requests_sent;
  longint total_dones;
  longint dones;

  // Requests end at the port with their done, except an Evict or a failed WriteBack, which ends
  // with the later of its done and its Comp reaching the cluster. The REQ credit follows the end.
  bit comp_due[IDS];
  bit done_before_comp[IDS];
  longint ended;
  longint credits_seen;
  longint duplicate_credits;
  int expected_errors;
  int errors_seen;
  longint snoops_seen;
  longint evicting_answers;
  longint fills_seen;
  longint latency_total;
  longint latency_count;
  longint latency_min;
  longint snoop_latency_min;
  longint request_sent_at[IDS];

  function automatic void fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "TEST FAILED: %s", reason);
  endfunction

  // slice of a line, the xor of its twenty 2-bit groups
  function automatic int slice_of(logic [LINE_W-1:0] line);
    logic [1:0] folded = 2'b00;
    for (int group = 0; group < LINE_W / 2; group++) folded ^= line[2*group+:2];
    return int'(folded);
  endfunction

  function automatic logic [LINE_W-1:0] line_for(int slice);
    logic [LINE_W-1:0] line = LINE_W'({$urandom(), $urandom()});
    logic [1:0] rest = 2'b00;
    for (int group = 1; group < LINE_W / 2; group++) rest ^= line[2*group+:2];
    line[1:0] = 2'(slice) ^ rest;
    return line;
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [REQ_W-1:0] req_message(int op, int core, int id,
                                                   logic [LINE_W-1:0] line);
    logic [REQ_W-1:0] msg = '0;
    msg[`KMR_CREQ_LINE] = line;
    msg[`KMR_CREQ_REQID] = ID_W'(id);
    msg[`KMR_CREQ_CORE] = 3'(core);
    msg[`KMR_CREQ_OP] = 2'(op);
    return msg;
  endfunction

  function automatic logic [RSPU_W-1:0] rspu_message(int op, int id, int core, int state, bit dirty,
                                                     bit cancel);
    logic [RSPU_W-1:0] msg = '0;
    msg[`KMR_CRSPU_ID] = 9'(id);
    msg[`KMR_CRSPU_CORE] = 3'(core);
    msg[`KMR_CRSPU_STATE] = 2'(state);
    msg[`KMR_CRSPU_DIRTY] = dirty;
    msg[`KMR_CRSPU_CANCEL] = cancel;
    msg[`KMR_CRSPU_OP] = 3'(op);
    return msg;
  endfunction

  function automatic logic [DATU_W-1:0] datu_message(int id, bit wb, int beat);
    logic [DATU_W-1:0] msg = '0;
    msg[`KMR_CDATU_DATA] = {8{$urandom()}};
    msg[`KMR_CDATU_POISON] = chance(5);
    msg[`KMR_CDATU_BEAT] = 1'(beat);
    msg[`KMR_CDATU_ID] = 9'(id);
    msg[`KMR_CDATU_WB] = wb;
    return msg;
  endfunction

  // cluster: a request leaves
  function automatic void cluster_request(int id, logic [REQ_W-1:0] msg);
    req_credits--;
    requests_sent++;
    cl_instances[id]++;
    cl_op[id] = int'(msg[`KMR_CREQ_OP]);
    evict_was_open[id] = evict_open[id];
    evict_was_core[id] = evict_core[id];
    evict_changed[id] = cycle;
    evict_open[id] = cl_op[id] == OP_EVICT;
    evict_core[id] = int'(msg[`KMR_CREQ_CORE]);
    cl_beats[id] = 0;
    pending_req[id].push_back(msg);
    open_to[slice_of(msg[`KMR_CREQ_LINE])]++;
    request_sent_at[id] = cycle;
  endfunction

  // A snoop answer reaches the slice with the Evict flag of its core. An id reused while its
  // earlier request is still at a slice takes the flag of the newer request, and an earlier Evict's
  // flag still counts in the cycle in which the reuse arrives.
  function automatic logic [RSPU_W-1:0] port_stamped(logic [RSPU_W-1:0] msg);
    int op = int'(msg[`KMR_CRSPU_OP]);
    bit evicting = 1'b0;
    if (op == OP_COMP_ACK || op == OP_WB_DATA) return msg;
    for (int id = 0; id < IDS; id++) begin
      if (evict_open[id] && evict_core[id] == int'(msg[`KMR_CRSPU_CORE])) evicting = 1'b1;
      if (evict_changed[id] == cycle && evict_was_open[id]
          && evict_was_core[id] == int'(msg[`KMR_CRSPU_CORE]))
        evicting = 1'b1;
    end
    msg[`KMR_CRSPU_EVICTING] = evicting;
    if (evicting) evicting_answers++;
    return msg;
  endfunction

  // cluster: the request id is free again once its last message has left
  function automatic void cluster_release(int id);
    cl_instances[id]--;
    cl_finishing[id] = 1'b0;
    if (cl_instances[id] == 0) free_ids.push_back(id);
  endfunction

  function automatic void cluster_finish(int id, int pieces);
    if (pieces == 0) begin
      cluster_release(id);
    end else begin
      cl_pieces[id] = pieces;
      cl_finishing[id] = 1'b1;
    end
  endfunction

  function automatic void cluster_piece_sent(int owner);
    if (owner < 0) return;
    cl_pieces[owner]--;
    if (cl_pieces[owner] == 0 && cl_finishing[owner]) cluster_release(owner);
  endfunction

  function automatic void cluster_answer(int id, int dest, int pieces_op);
    longint at = cycle + longint'($urandom_range(response_delay));
    rspu_queue.push_back('{rspu_message(pieces_op, id, $urandom_range(7), 0, 1'b0, 1'b0), dest, at,
                         id});
    cluster_finish(id, 1);
  endfunction

  // cluster: SNP arrives
  function automatic void cluster_snoop(logic [SNP_W-1:0] msg);
    int snpid = int'(msg[`KMR_CSNP_SNPID]);
    int slice = snpid >> 7;
    int kind = $urandom_range(9);
    longint at = cycle + longint'($urandom_range(response_delay));
    if (order_core >= 0) begin
      if (int'(msg[`KMR_CSNP_CORE]) != order_core) order_others++;
      else if (order_rsp_at < 0)
        fail($sformatf("SNP %h to core %0d before the RSP down offered ahead of it", msg, order_core));
    end
    if (contained_seen[msg[`KMR_CSNP_CORE]])
      fail($sformatf(
           "SNP %h to core %0d, contained since cycle %0d",
           msg,
           msg[`KMR_CSNP_CORE],
           contained_at[msg[`KMR_CSNP_CORE]]
           ));
    if (expect_snp[slice].size() == 0)
      fail($sformatf("SNP %h from slice %0d not sent by the slice", msg, slice));
    if (expect_snp[slice][0].msg != msg)
      fail($sformatf("SNP %h from slice %0d, expected %h", msg, slice, expect_snp[slice][0].msg));
    if (cycle - expect_snp[slice][0].at < snoop_latency_min)
      snoop_latency_min = cycle - expect_snp[slice][0].at;
    void'(expect_snp[slice].pop_front());
    snoops_seen++;
    if (kind < 6) begin
      rspu_queue.push_back(
          '{rspu_message(OP_SNP_RESP, snpid, int'(msg[`KMR_CSNP_CORE]), 0, 1'b0, 1'b0), slice, at,
          -1});
    end else if (kind < 9) begin
      rspu_queue.push_back(
          '{rspu_message(OP_SNP_RESP_DATA, snpid, int'(msg[`KMR_CSNP_CORE]), 0, chance(50), 1'b0),
          slice, at, -1});
      datu_queue.push_back('{datu_message(snpid, 1'b0, 1), slice, at, -1});
      datu_queue.push_back('{datu_message(snpid, 1'b0, 0), slice, at, -1});
    end else begin
      rspu_queue.push_back(
          '{rspu_message(OP_SNP_RESP_FWDED, snpid, int'(msg[`KMR_CSNP_CORE]), 1, 1'b0, 1'b0), slice,
          at, -1});
    end
  endfunction

  // cluster: RSP down arrives
  function automatic void cluster_completion(logic [RSPD_W-1:0] msg);
    int id = int'(msg[`KMR_CRSPD_REQID]);
    int slice = txn_slice[id];
    longint at = cycle + longint'($urandom_range(response_delay));
    if (!txn_live[id] && !comp_due[id])
      fail($sformatf("RSP down %h for request %0d, which no slice holds", msg, id));
    if (order_core >= 0 && int'(msg[`KMR_CRSPD_CORE]) == order_core) order_rsp_at = cycle;
    if (expect_rspd[slice].size() == 0 || expect_rspd[slice][0].msg != msg)
      fail($sformatf("RSP down %h from slice %0d out of order", msg, slice));
    void'(expect_rspd[slice].pop_front());
    if (comp_due[id]) begin
      comp_due[id] = 1'b0;
      if (done_before_comp[id]) begin
        done_before_comp[id] = 1'b0;
        ended++;
      end
    end
    if (cl_instances[id] == 0)
      fail($sformatf("RSP down for request %0d, which the cluster has not sent", id));
    if (msg[`KMR_CRSPD_OP] == `KMR_OP_WB_GO) begin
      bit cancel = chance(20);
      rspu_queue.push_back(
          '{rspu_message(OP_WB_DATA, id, int'(msg[`KMR_CRSPD_CORE]), 0, 1'b0, cancel), slice, at, id
          });
      if (!cancel) begin
        datu_queue.push_back('{datu_message(id, 1'b1, 0), slice, at, id});
        datu_queue.push_back('{datu_message(id, 1'b1, 1), slice, at + longint'($urandom_range(3)),
                             id});
      end
      cluster_finish(id, cancel ? 1 : 3);
    end else if (cl_op[id] == OP_READ_SHARED || cl_op[id] == OP_READ_UNIQUE) begin
      cluster_answer(id, slice, OP_COMP_ACK);
    end else begin
      cluster_finish(id, 0);
    end
  endfunction

  // cluster: DAT down arrives, both beats of a line back to back
  function automatic void cluster_fill(logic [DATD_W-1:0] msg);
    int id = int'(msg[`KMR_CDATD_REQID]);
    int slice = txn_slice[id];
    int core = int'(msg[`KMR_CDATD_CORE]);
    logic [DATD_W-1:0] expected;
    if (!txn_live[id]) fail($sformatf("DAT down beat for request %0d, which no slice holds", id));
    if (expect_datd[slice].size() == 0)
      fail($sformatf("DAT down %h from slice %0d not sent by the slice", msg[DATD_W-1:256], slice));
    expected = expect_datd[slice][0].msg;
    if (!msg[`KMR_CDATD_BEAT]) begin
      fill_failed[id] = contained_seen[core];
      if (fill_failed[id]) begin
        fills_failed++;
        if (expect_datd[slice][0].at < contained_at[core]) fills_failed_waiting++;
      end
    end
    if (fill_failed[id]) begin
      expected[`KMR_CDATD_ERR] = 1'b1;
      expected[`KMR_CDATD_STATE] = `KMR_CORE_I;
      expected[`KMR_CDATD_POISON] = 1'b1;
    end
    if (expected != msg)
      fail($sformatf(
           "DAT down %h from slice %0d out of order or changed, expected %h",
           msg[DATD_W-1:256],
           slice,
           expected[DATD_W-1:256]
           ));
    void'(expect_datd[slice].pop_front());
    if (!msg[`KMR_CDATD_BEAT]) begin
      if (datd_open[id]) fail($sformatf("DAT down beat 0 of request %0d twice", id));
      for (int other = 0; other < IDS; other++) begin
        if (datd_open[other]) begin
          if (strict_pairs) fail("DAT down beat 0 inside another line");
          beats_between++;
          break;
        end
      end
      datd_open[id] = 1'b1;
      datd_open_cycle[id] = cycle;
    end else begin
      if (!datd_open[id]) fail($sformatf("DAT down beat 1 of request %0d without its beat 0", id));
      if (strict_pairs && datd_open_cycle[id] != cycle - 1)
        fail($sformatf("beats of request %0d %0d cycles apart", id, cycle - datd_open_cycle[id]));
      datd_open[id] = 1'b0;
      fills_seen++;
      cluster_answer(id, slice, OP_COMP_ACK);
    end
  endfunction

  // slice: a request arrives
  function automatic void slice_request(int slice, logic [REQ_W-1:0] msg);
    int id = int'(msg[`KMR_CREQ_REQID]);
    longint latency = cycle - request_sent_at[id];
    if (pending_req[id].size() == 0)
      fail($sformatf("slice %0d got request %h that was not sent", slice, msg));
    if (pending_req[id][0] != msg)
      fail($sformatf("slice %0d got %h for request %0d, sent %h", slice, msg, id, pending_req[id][0]
           ));
    if (slice_of(msg[`KMR_CREQ_LINE]) != slice)
      fail($sformatf(
           "request %h of slice %0d arrived at slice %0d", msg, slice_of(msg[`KMR_CREQ_LINE]), slice
           ));
    if (txn_live[id])
      fail($sformatf(
           "request id %0d offered to slice %0d while slice %0d holds it", id, slice, txn_slice[id]
           ));
    void'(pending_req[id].pop_front());
    delivered[slice]++;
    if (id == first_request_id && first_request_phase == 1) begin
      first_request_phase = 2;
      first_request_taken = cycle;
    end
    if (pending_req[id].size() == 0) begin
      latency_total += latency;
      latency_count++;
      if (latency < latency_min) latency_min = latency;
    end
    txn_live[id] = 1'b1;
    txn_slice[id] = slice;
    txn_msg[id] = msg;
    txn_header[id] = 1'b0;
    txn_cancel[id] = 1'b0;
    txn_beats[id] = 0;
    if (hold_completions) begin
      txn_phase[id] = PARKED;
      parked[slice].push_back(id);
    end else begin
      slice_respond(id);
    end
  endfunction

  // slice: answer a request with a fill, a completion or WbGo
  function automatic void slice_respond(int id);
    int slice = txn_slice[id];
    logic [REQ_W-1:0] req = txn_msg[id];
    int op = int'(req[`KMR_CREQ_OP]);
    longint at = cycle + longint'($urandom_range(response_delay));
    logic [RSPD_W-1:0] rsp = '0;
    rsp[`KMR_CRSPD_REQID] = ID_W'(id);
    rsp[`KMR_CRSPD_CORE]  = req[`KMR_CREQ_CORE];
    if (op == OP_READ_SHARED || op == OP_READ_UNIQUE) begin
      txn_phase[id] = WAIT_COMPACK;
      if (chance(70)) begin
        logic [DATD_W-1:0] fill[2];
        int size = datd_queue[slice].size();
        for (int beat = 0; beat < 2; beat++) begin
          fill[beat] = '0;
          fill[beat][`KMR_CDATD_DATA] = {8{$urandom()}};
          fill[beat][`KMR_CDATD_POISON] = chance(5);
          fill[beat][`KMR_CDATD_BEAT] = 1'(beat);
          fill[beat][`KMR_CDATD_STATE] = 2'($urandom_range(3, 1));
          fill[beat][`KMR_CDATD_REQID] = ID_W'(id);
          fill[beat][`KMR_CDATD_CORE] = req[`KMR_CREQ_CORE];
        end

        // an interleaving slice puts this beat 0 between the two beats of its last queued fill
        if (interleave_fills && size >= 2 && chance(60)
            && !datd_queue[slice][size-2].msg[`KMR_CDATD_BEAT]
            && datd_queue[slice][size-1].msg[`KMR_CDATD_BEAT]) begin
          datd_queue[slice].insert(size - 1, '{fill[0], at});
          fills_interleaved++;
        end else begin
          datd_queue[slice].push_back('{fill[0], at});
        end
        datd_queue[slice].push_back('{fill[1], at});
      end else begin
        rsp[`KMR_CRSPD_STATE] = `KMR_CORE_E;
        rsp[`KMR_CRSPD_OP] = `KMR_OP_COMP;
        rspd_queue[slice].push_back('{rsp, at, -1});
      end
    end else if (op == OP_WRITE_BACK && chance(90)) begin
      txn_phase[id] = WAIT_WBDATA;
      rsp[`KMR_CRSPD_OP] = `KMR_OP_WB_GO;
      rspd_queue[slice].push_back('{rsp, at, -1});
    end else begin
      // the slice may signal done before the port has taken the Comp
      txn_phase[id] = WAIT_SENT;
      comp_due[id] = 1'b1;
      rsp[`KMR_CRSPD_OP] = `KMR_OP_COMP;
      rsp[`KMR_CRSPD_ERR] = op == OP_WRITE_BACK;
      if (chance(50)) begin
        rspd_queue[slice].push_back('{rsp, at, -1});
        slice_end(id);
      end else begin
        rspd_queue[slice].push_back('{rsp, at, id});
      end
    end
  endfunction

  function automatic void slice_end(int id);
    txn_phase[id] = ENDED;
    done_queue[txn_slice[id]].push_back('{id, cycle + longint'($urandom_range(done_delay))});
  endfunction

  // slice: RSP up arrives
  function automatic void slice_response(int slice, logic [RSPU_W-1:0] msg);
    int op = int'(msg[`KMR_CRSPU_OP]);
    int id = int'(msg[`KMR_CRSPU_ID]);
    if (expect_rspu[slice].size() == 0)
      fail($sformatf("slice %0d got RSP up %h that was not sent to it", slice, msg));
    if (expect_rspu[slice][0] != msg)
      fail($sformatf("slice %0d got RSP up %h, expected %h", slice, msg, expect_rspu[slice][0]));
    void'(expect_rspu[slice].pop_front());
    if (op == OP_COMP_ACK || op == OP_WB_DATA) begin
      id = id % IDS;
      if (!txn_live[id] || txn_slice[id] != slice)
        fail($sformatf("RSP up %h for request %0d at slice %0d", msg, id, slice));
      if (op == OP_COMP_ACK) begin
        if (txn_phase[id] != WAIT_COMPACK)
          fail($sformatf("CompAck for request %0d in phase %0d", id, txn_phase[id]));
        slice_end(id);
      end else begin
        if (txn_phase[id] != WAIT_WBDATA)
          fail($sformatf("WbData for request %0d in phase %0d", id, txn_phase[id]));
        txn_header[id] = 1'b1;
        txn_cancel[id] = msg[`KMR_CRSPU_CANCEL];
        if (txn_cancel[id] || txn_beats[id] == 2) slice_end(id);
      end
    end else begin
      int entry = id % ENTRIES;
      if (entry >= PROBE_ENTRY) return;
      if (!snoop_busy[slice][entry] || snoop_answered[slice][entry])
        fail($sformatf("snoop answer %h at slice %0d for entry %0d", msg, slice, entry));
      snoop_answered[slice][entry] = 1'b1;
      snoop_data[slice][entry] = op == OP_SNP_RESP_DATA;
      snoop_check_done(slice, entry);
    end
  endfunction

  function automatic void snoop_check_done(int slice, int entry);
    if (!snoop_answered[slice][entry]) return;
    if (snoop_data[slice][entry] && snoop_beats[slice][entry] != 2) return;
    snoop_busy[slice][entry] = 1'b0;
    snoops_open[slice]--;
  endfunction

  // slice: DAT up arrives
  function automatic void slice_data(int slice, logic [DATU_W-1:0] msg);
    int id = int'(msg[`KMR_CDATU_ID]);
    if (expect_datu[slice].size() == 0)
      fail($sformatf("slice %0d got a DAT up beat that was not sent to it", slice));
    if (expect_datu[slice][0] != msg)
      fail($sformatf(
           "slice %0d got DAT up %h, expected %h",
           slice,
           msg[DATU_W-1:256],
           expect_datu[slice][0][DATU_W-1:256]
           ));
    void'(expect_datu[slice].pop_front());
    if (msg[`KMR_CDATU_WB]) begin
      id = id % IDS;
      if (!txn_live[id] || txn_slice[id] != slice || txn_phase[id] != WAIT_WBDATA)
        fail($sformatf("writeback beat for request %0d at slice %0d", id, slice));
      txn_beats[id]++;
      if (txn_header[id] && txn_beats[id] == 2) slice_end(id);
    end else begin
      int entry = id % ENTRIES;
      if (entry >= PROBE_ENTRY) return;
      if (!snoop_busy[slice][entry])
        fail($sformatf("snoop beat at slice %0d for idle entry %0d", slice, entry));
      snoop_beats[slice][entry]++;
      snoop_check_done(slice, entry);
    end
  endfunction

  // A snoop to a contained core that the port has taken but not sent never leaves, and its entry is
  // answered for the core, as the engine does. A slice also withdraws such a snoop that it still
  // offers, at random, so that some reach the port after the containment and some do not.
  function automatic void withdraw_contained();
    for (int core = 0; core < `KMR_CORES; core++) begin
      if (contain_core_mask[core] && !contained_seen[core]) contained_at[core] = cycle;
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int index = snp_queue[slice].size() - 1; index >= 0; index--) begin
        logic [SNP_W-1:0] msg = snp_queue[slice][index].msg;
        int entry = int'(msg[`KMR_CSNP_SNPID]) % ENTRIES;
        if (contain_core_mask[msg[`KMR_CSNP_CORE]] && chance(50)) begin
          snp_queue[slice].delete(index);
          snoops_held_back++;
          if (entry < PROBE_ENTRY && snoop_busy[slice][entry]) begin
            snoop_busy[slice][entry] = 1'b0;
            snoops_open[slice]--;
          end
        end
      end
      for (int index = expect_snp[slice].size() - 1; index >= 0; index--) begin
        logic [SNP_W-1:0] msg = expect_snp[slice][index].msg;
        int core = int'(msg[`KMR_CSNP_CORE]);
        int entry = int'(msg[`KMR_CSNP_SNPID]) % ENTRIES;
        if (contain_core_mask[core]) begin
          snoops_withdrawn++;
          if (expect_snp[slice][index].at < contained_at[core]) snoops_withdrawn_waiting++;
          expect_snp[slice].delete(index);
          if (entry < PROBE_ENTRY && snoop_busy[slice][entry]) begin
            snoop_busy[slice][entry] = 1'b0;
            snoops_open[slice]--;
          end
        end
      end
    end
  endfunction

  function automatic void slice_new_snoop(int slice, int core = -1);
    int entry;
    logic [SNP_W-1:0] msg = '0;
    if (snoops_open[slice] >= SNOOPS_PER_SLICE) return;
    entry = $urandom_range(PROBE_ENTRY - 1);
    if (snoop_busy[slice][entry]) return;
    snoop_busy[slice][entry] = 1'b1;
    snoop_answered[slice][entry] = 1'b0;
    snoop_data[slice][entry] = 1'b0;
    snoop_beats[slice][entry] = 0;
    snoops_open[slice]++;
    msg[`KMR_CSNP_LINE] = line_for(slice);
    msg[`KMR_CSNP_SNPID] = 9'((slice << 7) | entry);
    msg[`KMR_CSNP_REQID] = ID_W'($urandom());
    msg[`KMR_CSNP_REQ_CORE] = 3'($urandom());
    msg[`KMR_CSNP_CORE] = core < 0 ? 3'($urandom()) : 3'(core);
    msg[`KMR_CSNP_OP] = 3'($urandom_range(4));
    snp_queue[slice].push_back('{msg, cycle + longint'($urandom_range(2))});
  endfunction

  function automatic void clear_state();
    req_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    free_ids.delete();
    for (int id = 0; id < IDS; id++) begin
      free_ids.push_back(id);
      cl_instances[id] = 0;
      cl_pieces[id] = 0;
      cl_finishing[id] = 1'b0;
      txn_live[id] = 1'b0;
      txn_phase[id] = 0;
      pending_req[id].delete();
    end
    rspu_queue.delete();
    datu_queue.delete();
    for (int id = 0; id < IDS; id++) begin
      datd_open[id]   = 1'b0;
      fill_failed[id] = 1'b0;
    end
    for (int channel = 0; channel < 3; channel++) begin
      owed[channel] = 0;
      initial_owed[channel] = 0;
      given[channel] = 0;
      received[channel] = 0;
      force_credit[channel] = 1'b0;
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      expect_snp[slice].delete();
      expect_rspd[slice].delete();
      expect_datd[slice].delete();
      expect_rspu[slice].delete();
      expect_datu[slice].delete();
      snp_queue[slice].delete();
      rspd_queue[slice].delete();
      datd_queue[slice].delete();
      done_queue[slice].delete();
      parked[slice].delete();
      snoops_open[slice] = 0;
      sink_low[slice] = 0;
      open_to[slice] = 0;
      for (int entry = 0; entry < ENTRIES; entry++) snoop_busy[slice][entry] = 1'b0;
    end
    for (int id = 0; id < IDS; id++) begin
      evict_open[id] = 1'b0;
      evict_changed[id] = -1;
      comp_due[id] = 1'b0;
      done_before_comp[id] = 1'b0;
    end
    cluster_running = 1'b0;
    dones = 0;
    ended = 0;
    credits_seen = 0;
    duplicate_credits = 0;
    force_req = 1'b0;
    force_rsp = 1'b0;
    force_dat = 1'b0;
  endfunction

  function automatic int pick_slice();
    int slice = $urandom_range(SLICES - 1);
    if (stall_slice >= 0 && slice == stall_slice && open_to[slice] >= stall_cap)
      slice = (slice + 1 + $urandom_range(SLICES - 2)) % SLICES;
    return slice;
  endfunction

  // one clock edge of every model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      clear_state();
      s_cl_req_valid  <= 1'b0;
      s_cl_rsp_valid  <= 1'b0;
      s_cl_dat_valid  <= 1'b0;
      m_cl_snp_credit <= 1'b0;
      m_cl_rsp_credit <= 1'b0;
      m_cl_dat_credit <= 1'b0;
      p2s_req_ready   <= '0;
      p2s_rsp_ready   <= '0;
      p2s_dat_ready   <= '0;
      s2p_snp_valid   <= '0;
      s2p_rsp_valid   <= '0;
      s2p_dat_valid   <= '0;
      s2p_done_valid  <= '0;
      contained_seen = '0;
      cluster_start   <= cycle + longint'(init_delay);
    end else begin
      step();
    end
  end

  task automatic step();
    bit req_send = 1'b0;
    logic [REQ_W-1:0] req_msg = '0;

    // credits from the port
    if (s_cl_req_credit) begin
      req_credits++;
      credits_seen++;
      if (first_credit_cycle < 0) first_credit_cycle = cycle;
    end
    if (s_cl_rsp_credit) rsp_credits++;
    if (s_cl_dat_credit) dat_credits++;
    if (req_credits > REQ_CREDITS) fail($sformatf("cluster holds %0d REQ credits", req_credits));
    if (rsp_credits > RSP_CREDITS) fail($sformatf("cluster holds %0d RSP credits", rsp_credits));
    if (dat_credits > DAT_CREDITS) fail($sformatf("cluster holds %0d DAT credits", dat_credits));
    if (credits_seen > longint'(REQ_CREDITS) + dones + duplicate_credits)
      fail($sformatf("%0d REQ credits returned for %0d dones", credits_seen, dones));
    if (err_protocol != 0) begin
      errors_seen += int'(err_protocol);
      if (errors_seen > expected_errors)
        fail($sformatf("protocol error %0d, %0d expected", errors_seen, expected_errors));
    end

    // down channels at the cluster
    if (m_cl_snp_valid) begin
      received[SNP]++;
      owed[SNP]++;
      cluster_snoop(m_cl_snp_msg);
    end
    if (m_cl_rsp_valid) begin
      received[RSPD]++;
      owed[RSPD]++;
      cluster_completion(m_cl_rsp_msg);
    end
    if (m_cl_dat_valid) begin
      received[DATD]++;
      owed[DATD]++;
      cluster_fill(m_cl_dat_msg);
    end
    for (int channel = 0; channel < 3; channel++) begin
      if (received[channel] > given[channel])
        fail(
            $sformatf(
            "down channel %0d sent %0d with %0d credits", channel, received[channel], given[channel]
            ));
    end

    // slices take what the port offers
    for (int slice = 0; slice < SLICES; slice++) begin
      if (p2s_req_valid[slice] && p2s_req_ready[slice])
        slice_request(slice, p2s_req_msg[slice*REQ_W+:REQ_W]);
      if (p2s_rsp_valid[slice] && p2s_rsp_ready[slice])
        slice_response(slice, p2s_rsp_msg[slice*RSPU_W+:RSPU_W]);
      if (p2s_dat_valid[slice] && p2s_dat_ready[slice])
        slice_data(slice, p2s_dat_msg[slice*DATU_W+:DATU_W]);
      if (s2p_snp_valid[slice] && s2p_snp_ready[slice]) begin
        snp_item_t item = snp_queue[slice].pop_front();
        item.at = cycle;
        expect_snp[slice].push_back(item);
      end
      if (s2p_rsp_valid[slice] && s2p_rsp_ready[slice]) begin
        rspd_item_t item = rspd_queue[slice].pop_front();
        expect_rspd[slice].push_back(item);
        if (item.done_id >= 0) slice_end(item.done_id);
      end
      if (s2p_dat_valid[slice] && s2p_dat_ready[slice]) begin
        datd_item_t item = datd_queue[slice].pop_front();
        item.at = cycle;
        expect_datd[slice].push_back(item);
      end
      if (s2p_done_valid[slice]) begin
        int id = int'(s2p_done_reqid[slice*ID_W+:ID_W]);
        txn_live[id] = 1'b0;
        if (id == first_request_id && first_request_phase == 2) first_request_phase = 3;
        if (comp_due[id]) done_before_comp[id] = 1'b1;
        else ended++;
        dones++;
        total_dones++;
        open_to[slice]--;
      end
    end
    withdraw_contained();
    if (!hold_completions) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        while (parked[slice].size() != 0) slice_respond(parked[slice].pop_front());
      end
    end
    if (credits_seen > longint'(REQ_CREDITS) + ended + duplicate_credits)
      fail($sformatf("%0d REQ credits returned for %0d requests ended at the port", credits_seen,
                     ended));

    // the cluster sends after its credit pulses, within the same cycle at the earliest
    if (force_req) begin
      force_req = 1'b0;
      req_send  = 1'b1;
      req_msg   = force_req_msg;
      if (force_req_expected) begin
        cluster_request(int'(force_req_msg[`KMR_CREQ_REQID]), force_req_msg);
      end else begin
        expected_errors++;
        if (force_req_credited) begin
          req_credits--;
          duplicate_credits++;
        end
      end
    end else if (send_on_first_credit && req_credits > 0 && free_ids.size() != 0) begin
      int id = free_ids.pop_front();
      send_on_first_credit = 1'b0;
      req_send = 1'b1;
      req_msg = req_message($urandom_range(1), $urandom_range(7), id,
                            line_for($urandom_range(SLICES - 1)));
      cluster_request(id, req_msg);
      first_request_cycle = cycle;
      first_request_id = id;
      first_request_phase = 1;
    end else if (gen_enable && req_credits > 0 && free_ids.size() != 0 && chance(req_rate)) begin
      int index = chance(reuse_bias) ? free_ids.size() - 1 : $urandom_range(free_ids.size() - 1);
      int id = free_ids[index];
      free_ids.delete(index);
      req_send = 1'b1;
      req_msg  = req_message($urandom_range(3), $urandom_range(7), id, line_for(pick_slice()));
      cluster_request(id, req_msg);
    end
    s_cl_req_valid <= req_send;
    s_cl_req_msg   <= req_send ? req_msg : REQ_W'({$urandom(), $urandom()});

    if (force_rsp) begin
      force_rsp = 1'b0;
      expected_errors++;
      s_cl_rsp_valid <= 1'b1;
      s_cl_rsp_msg   <= force_rsp_msg;
    end else if (rspu_queue.size() != 0 && rspu_queue[0].at <= cycle && rsp_credits > 0 && chance(
            up_rate
        )) begin
      rspu_item_t item = rspu_queue.pop_front();
      rsp_credits--;
      expect_rspu[item.dest].push_back(port_stamped(item.msg));
      cluster_piece_sent(item.owner);
      s_cl_rsp_valid <= 1'b1;
      s_cl_rsp_msg   <= item.msg;
    end else begin
      s_cl_rsp_valid <= 1'b0;
    end

    if (force_dat) begin
      force_dat = 1'b0;
      expected_errors++;
      s_cl_dat_valid <= 1'b1;
      s_cl_dat_msg   <= force_dat_msg;
    end else if (datu_queue.size() != 0 && datu_queue[0].at <= cycle && dat_credits > 0 && chance(
            up_rate
        )) begin
      datu_item_t item = datu_queue.pop_front();
      dat_credits--;
      expect_datu[item.dest].push_back(item.msg);
      cluster_piece_sent(item.owner);
      s_cl_dat_valid <= 1'b1;
      s_cl_dat_msg   <= item.msg;
    end else begin
      s_cl_dat_valid <= 1'b0;
    end

    // the cluster returns its down credits once its own initialization is over
    if (!cluster_running && cycle >= cluster_start) begin
      cluster_running = 1'b1;
      for (int channel = 0; channel < 3; channel++) initial_owed[channel] = pool[channel];
    end
    begin
      bit credit[3];
      for (int channel = 0; channel < 3; channel++) begin
        credit[channel] = 1'b0;
        if (force_credit[channel]) begin
          force_credit[channel] = 1'b0;
          credit[channel] = 1'b1;
          expected_errors++;
        end else if (credit_hold[channel]) begin
          credit[channel] = 1'b0;
        end else if (cluster_running && initial_owed[channel] > 0) begin
          initial_owed[channel]--;
          given[channel]++;
          credit[channel] = 1'b1;
        end else if (cluster_running && owed[channel] > 0 && chance(credit_rate)) begin
          owed[channel]--;
          given[channel]++;
          credit[channel] = 1'b1;
        end
      end
      m_cl_snp_credit <= credit[SNP];
      m_cl_rsp_credit <= credit[RSPD];
      m_cl_dat_credit <= credit[DATD];
    end

    // slices offer snoops, completions and fills and signal done
    for (int slice = 0; slice < SLICES; slice++) begin
      if (snoop_enable && chance(snoop_rate)) slice_new_snoop(slice);
      s2p_snp_valid[slice] <= snp_queue[slice].size() != 0 && snp_queue[slice][0].at <= cycle;
      s2p_snp_msg[slice*SNP_W+:SNP_W] <= snp_queue[slice].size() != 0 ? snp_queue[slice][0].msg : SNP_W'($urandom());
      s2p_rsp_valid[slice] <= rspd_queue[slice].size() != 0 && rspd_queue[slice][0].at <= cycle;
      s2p_rsp_msg[slice*RSPD_W+:RSPD_W] <= rspd_queue[slice].size() != 0 ? rspd_queue[slice][0].msg
          : RSPD_W'($urandom());
      s2p_dat_valid[slice] <= datd_queue[slice].size() != 0 && datd_queue[slice][0].at <= cycle;
      s2p_dat_msg[slice*DATD_W+:DATD_W] <= datd_queue[slice].size() != 0 ? datd_queue[slice][0].msg
          : DATD_W'({9{$urandom()}});
      if (done_queue[slice].size() != 0 && done_queue[slice][0].at <= cycle) begin
        done_item_t item = done_queue[slice].pop_front();
        if (pending_req[item.id].size() == 0) evict_open[item.id] = 1'b0;
        s2p_done_valid[slice] <= 1'b1;
        s2p_done_reqid[slice*ID_W+:ID_W] <= ID_W'(item.id);
      end else begin
        s2p_done_valid[slice] <= 1'b0;
        s2p_done_reqid[slice*ID_W+:ID_W] <= ID_W'($urandom());
      end

      // request backpressure, and RSP and DAT up that always sink within a few cycles
      p2s_req_ready[slice] <= slice != stall_slice && chance(req_ready_rate);
      if (sink_block) begin
        p2s_rsp_ready[slice] <= 1'b0;
        p2s_dat_ready[slice] <= 1'b0;
      end else if (sink_low[slice] >= 3 || chance(sink_ready_rate)) begin
        sink_low[slice] = 0;
        p2s_rsp_ready[slice] <= 1'b1;
        p2s_dat_ready[slice] <= 1'b1;
      end else begin
        sink_low[slice]++;
        p2s_rsp_ready[slice] <= chance(50);
        p2s_dat_ready[slice] <= 1'b0;
      end
    end
    contained_seen = contain_core_mask;
  endtask

  // checks on reset and initialization, one cycle after the inputs that they follow
  always @(posedge clk) begin
    init_done_seen <= init_done & ~rst;
    rst_seen <= rst;
    if (rst_seen || !init_done_seen) begin
      if (s_cl_req_credit || s_cl_rsp_credit || s_cl_dat_credit)
        fail("credit returned in reset or before initialization ended");
    end
    if (rst_seen) begin
      if (m_cl_snp_valid || m_cl_rsp_valid || m_cl_dat_valid || p2s_req_valid != 0 || p2s_rsp_valid != 0
          || p2s_dat_valid != 0 || (s2p_snp_valid & s2p_snp_ready) != 0
          || (s2p_rsp_valid & s2p_rsp_ready) != 0 || (s2p_dat_valid & s2p_dat_ready) != 0)
        fail("port active in reset");
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) fail("watchdog");
  end

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit idle();
    if (rspu_queue.size() != 0 || datu_queue.size() != 0) return 1'b0;
    for (int id = 0; id < IDS; id++) begin
      if (txn_live[id] || pending_req[id].size() != 0 || cl_instances[id] != 0) return 1'b0;
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      if (snp_queue[slice].size() != 0 || rspd_queue[slice].size() != 0 || datd_queue[slice].size() != 0)
        return 1'b0;
      if (done_queue[slice].size() != 0 || snoops_open[slice] != 0) return 1'b0;
      if (expect_snp[slice].size() != 0 || expect_rspd[slice].size() != 0 || expect_datd[slice].size() != 0)
        return 1'b0;
      if (expect_rspu[slice].size() != 0 || expect_datu[slice].size() != 0) return 1'b0;
    end
    for (int channel = 0; channel < 3; channel++)
    if (owed[channel] != 0 || initial_owed[channel] != 0) return 1'b0;
    return req_credits == REQ_CREDITS && rsp_credits == RSP_CREDITS && dat_credits == DAT_CREDITS;
  endfunction

  // stop new work and wait until every transaction has ended and every credit is back
  task automatic drain(string label);
    int waited = 0;
    gen_enable = 1'b0;
    snoop_enable = 1'b0;
    stall_slice = -1;
    hold_completions = 1'b0;
    while (!idle()) begin
      wait_cycles(1);
      waited++;
      if (waited > 20000) begin
        fail($sformatf(
             "%s: not idle after %0d cycles (REQ credits %0d, RSP %0d, DAT %0d)",
             label,
             waited,
             req_credits,
             rsp_credits,
             dat_credits
             ));
      end
    end
    wait_cycles(20);
    if (!idle()) fail($sformatf("%s: activity after drain", label));
    if (errors_seen != expected_errors)
      fail($sformatf("%s: %0d protocol errors, %0d expected", label, errors_seen, expected_errors));
  endtask

  task automatic reset_port(int cycles, int sweep);
    rst = 1'b1;
    contain_core_mask = '0;
    init_done = 1'b0;
    wait_cycles(cycles);
    rst = 1'b0;
    wait_cycles(sweep);
    init_done = 1'b1;
  endtask

  task automatic set_defaults();
    gen_enable = 1'b1;
    snoop_enable = 1'b1;
    req_rate = 60;
    snoop_rate = 10;
    up_rate = 80;
    req_ready_rate = 70;
    sink_ready_rate = 70;
    sink_block = 1'b0;
    credit_rate = 70;
    response_delay = 6;
    done_delay = 4;
    reuse_bias = 30;
    stall_slice = -1;
    stall_cap = 16;
    hold_completions = 1'b0;
    for (int channel = 0; channel < 3; channel++) pool[channel] = $urandom_range(DOWN_MAX, 2);
    init_delay   = $urandom_range(20);
    strict_pairs = 1'b1;
  endtask

  function automatic longint delivered_except(int slice);
    longint total = 0;
    for (int other = 0; other < SLICES; other++) if (other != slice) total += delivered[other];
    return total;
  endfunction

  // tests
  task automatic test_random();
    for (int round = 0; round < 4; round++) begin
      req_rate = $urandom_range(100, 30);
      req_ready_rate = $urandom_range(100, 20);
      sink_ready_rate = $urandom_range(100, 40);
      credit_rate = $urandom_range(100, 20);
      done_delay = $urandom_range(30);
      reuse_bias = $urandom_range(100);
      gen_enable = 1'b1;
      snoop_enable = 1'b1;
      wait_cycles(6000);
      drain($sformatf("random round %0d", round));
    end
  endtask

  task automatic test_reuse();
    reuse_bias = 100;
    done_delay = 60;
    req_rate   = 90;
    wait_cycles(20000);
    drain("reuse");
  endtask

  // a cluster that gives a single credit per down channel gets lines one beat at a time
  task automatic test_one_credit();
    strict_pairs = 1'b0;
    wait_cycles(8000);
    drain("one_credit");
  endtask

  // slices that place a beat 0 between the two beats of an earlier fill
  task automatic test_interleave();
    strict_pairs = 1'b0;
    interleave_fills = 1'b1;
    req_rate = 90;
    response_delay = 1;
    for (int round = 0; round < 3; round++) begin
      credit_rate = round == 0 ? 100 : $urandom_range(90, 20);
      gen_enable = 1'b1;
      snoop_enable = 1'b1;
      wait_cycles(6000);
      drain($sformatf("interleave round %0d", round));
    end
    $display("interleave: %0d fills placed inside another, %0d beats 0 sent inside another line",
             fills_interleaved, beats_between);
    if (fills_interleaved == 0 || beats_between == 0) fail("no interleaved fill reached the cluster");
  endtask

  // two credits per down channel, returned slowly, so lines often wait for their second credit
  task automatic test_two_credits();
    credit_rate = 25;
    wait_cycles(8000);
    drain("two_credits");
  endtask

  task automatic test_stall();
    int slice = $urandom_range(SLICES - 1);
    longint start_count;
    longint baseline;
    longint stalled;
    req_rate = 100;
    req_ready_rate = 100;
    stall_cap = 16;

    // baseline: deliveries to the other slices with every slice flowing
    wait_cycles(1000);
    start_count = delivered_except(slice);
    wait_cycles(2000);
    baseline = delivered_except(slice) - start_count;

    // one slice stalled, its queue filled to the cap
    stall_slice = slice;
    wait_cycles(1000);
    if (open_to[slice] < stall_cap / 2)
      fail($sformatf("only %0d requests wait for the stalled slice", open_to[slice]));
    start_count = delivered_except(slice);
    wait_cycles(2000);
    stalled = delivered_except(slice) - start_count;
    $display(
        "stall: slice %0d stalled with %0d requests waiting, others took %0d requests in 2000 cycles (%0d without stall)",
        slice, open_to[slice], stalled, baseline);
    if (stalled * 10 < baseline * 8)
      fail($sformatf("other slices slowed from %0d to %0d", baseline, stalled));
    if (stalled < 500) fail($sformatf("other slices took only %0d requests", stalled));
    drain("stall");
  endtask

  task automatic test_credits();
    for (int round = 0; round < 3; round++) begin
      longint seen;
      hold_completions = 1'b1;
      gen_enable = 1'b1;
      req_rate = 100;
      snoop_enable = 1'b1;
      wait_cycles(400);
      if (req_credits != 0)
        fail($sformatf("cluster still holds %0d REQ credits with every request parked", req_credits
             ));
      for (int id = 0; id < IDS; id++) begin
        if (!txn_live[id]) fail($sformatf("request id %0d not at a slice", id));
      end
      seen = credits_seen;
      wait_cycles(200);
      if (credits_seen != seen) fail("REQ credit returned while all 64 requests were open");
      hold_completions = 1'b0;
      wait_cycles(100);
      drain($sformatf("credits round %0d", round));
      $display("credits: round %0d, 64 requests open, all credits back", round);
    end
  endtask

  task automatic test_no_credit();
    int stalled = $urandom_range(SLICES - 1);
    int ids[$];
    logic [LINE_W-1:0] line;

    // before initialization ends the port holds no credit for the cluster
    gen_enable   = 1'b0;
    snoop_enable = 1'b0;
    for (int channel = 0; channel < 3; channel++) pool[channel] = DOWN_MAX;
    rst = 1'b1;
    init_done = 1'b0;
    wait_cycles(3);
    rst = 1'b0;
    wait_cycles(5);
    force_req_msg = req_message(0, 1, 5, line_for(1));
    force_req_expected = 1'b0;
    force_req_credited = 1'b0;
    force_req = 1'b1;
    force_rsp_msg = rspu_message(OP_SNP_RESP, PROBE_ENTRY, 0, 0, 1'b0, 1'b0);
    force_rsp = 1'b1;
    force_dat_msg = datu_message(PROBE_ENTRY, 1'b0, 0);
    force_dat = 1'b1;
    wait_cycles(30);
    init_done = 1'b1;
    wait_cycles(200);
    if (errors_seen != 3)
      fail($sformatf("%0d protocol errors before initialization ended, 3 expected", errors_seen));

    // a REQ beyond the 64 credits
    hold_completions = 1'b1;
    gen_enable = 1'b1;
    req_rate = 100;
    wait_cycles(300);
    gen_enable = 1'b0;
    if (req_credits != 0) fail("cluster kept REQ credits");
    force_req_msg = req_message(0, 2, 9, line_for(2));
    force_req_expected = 1'b0;
    force_req_credited = 1'b0;
    force_req = 1'b1;
    wait_cycles(20);
    if (errors_seen != 4)
      fail($sformatf("%0d protocol errors after a REQ without credit, 4 expected", errors_seen));
    drain("no_credit requests");

    // RSP and DAT up beyond their credits, with the slices not taking them
    sink_block = 1'b1;
    for (int count = 0; count < RSP_CREDITS; count++) begin
      rspu_queue.push_back('{rspu_message(OP_SNP_RESP, (1 << 7) | PROBE_ENTRY, 0, 0, 1'b0, 1'b0), 1,
                           cycle, -1});
    end
    for (int count = 0; count < DAT_CREDITS; count++) begin
      datu_queue.push_back('{datu_message((2 << 7) | PROBE_ENTRY, 1'b0, count % 2), 2, cycle, -1});
    end
    wait_cycles(100);
    if (rsp_credits != 0 || dat_credits != 0) fail("cluster kept RSP or DAT credits");
    force_rsp_msg = rspu_message(OP_SNP_RESP, (3 << 7) | PROBE_ENTRY, 0, 0, 1'b0, 1'b0);
    force_rsp = 1'b1;
    force_dat_msg = datu_message((3 << 7) | PROBE_ENTRY, 1'b0, 0);
    force_dat = 1'b1;
    wait_cycles(20);
    if (errors_seen != 6)
      fail($sformatf("%0d protocol errors after RSP and DAT without credit, 6 expected", errors_seen
           ));
    sink_block = 1'b0;
    drain("no_credit responses");

    // a request id that is still queued, and a third use of an id
    stall_slice = stalled;
    for (int count = 0; count < 6; count++) begin
      int id = free_ids.pop_front();
      ids.push_back(id);
      force_req_msg = req_message(OP_EVICT, 3, id, line_for(stalled));
      force_req_expected = 1'b1;
      force_req = 1'b1;
      wait_cycles(2);
    end
    wait_cycles(20);
    force_req_msg = req_message(OP_EVICT, 4, ids[5], line_for(stalled));
    force_req_expected = 1'b0;
    force_req_credited = 1'b1;
    force_req = 1'b1;
    wait_cycles(2);
    line = line_for((stalled + 1) % SLICES);
    force_req_msg = req_message(OP_EVICT, 5, ids[0], line);
    force_req_expected = 1'b1;
    force_req = 1'b1;
    wait_cycles(2);
    force_req_msg = req_message(OP_EVICT, 6, ids[0], line);
    force_req_expected = 1'b0;
    force_req_credited = 1'b1;
    force_req = 1'b1;
    wait_cycles(20);
    if (errors_seen != 8)
      fail($sformatf("%0d protocol errors after duplicate ids, 8 expected", errors_seen));
    drain("no_credit duplicates");

    // a down credit beyond the limit on each channel, with the port holding all 32
    for (int channel = 0; channel < 3; channel++) force_credit[channel] = 1'b1;
    wait_cycles(20);
    if (errors_seen != 11)
      fail($sformatf("%0d protocol errors after extra down credits, 11 expected", errors_seen));
    drain("no_credit overflow");
    $display("no_credit: %0d protocol errors reported, %0d expected", errors_seen, expected_errors);
  endtask

  function automatic bit rsp_offered(int slice, int core, int id);
    logic [RSPD_W-1:0] msg = s2p_rsp_msg[slice*RSPD_W+:RSPD_W];
    return s2p_rsp_valid[slice] && int'(msg[`KMR_CRSPD_CORE]) == core
        && int'(msg[`KMR_CRSPD_REQID]) == id;
  endfunction

  // An Evict's Comp for core k waits for RSP down credits, then the slices offer a snoop to core k
  // from the Comp's own slice and from another one, and a snoop to another core. Only the last may
  // reach the cluster before the Comp.
  task automatic test_rsp_order();
    for (int round = 0; round < 8; round++) begin
      int slice = $urandom_range(SLICES - 1);
      int core = $urandom_range(7);
      int other = (core + 1 + $urandom_range(6)) % 8;
      int id;
      int waited = 0;
      gen_enable = 1'b0;
      snoop_enable = 1'b0;
      credit_hold[RSPD] = 1'b1;
      reset_port($urandom_range(4, 1), $urandom_range(20, 5));
      wait_cycles(40);
      if (given[RSPD] != 0) fail("RSP down credit returned while held");
      order_core = core;
      order_rsp_at = -1;
      order_others = 0;

      id = free_ids.pop_front();
      force_req_msg = req_message(OP_EVICT, core, id, line_for(slice));
      force_req_expected = 1'b1;
      force_req = 1'b1;
      while (!rsp_offered(slice, core, id)) begin
        wait_cycles(1);
        if (++waited > 200) fail("the Evict's Comp never reached the port");
      end
      wait_cycles($urandom_range(3, 1));

      slice_new_snoop(slice, core);
      slice_new_snoop((slice + 1) % SLICES, core);
      slice_new_snoop((slice + 2) % SLICES, other);
      wait_cycles(60);
      if (order_rsp_at >= 0) fail("RSP down left without a credit");
      if (order_others != 1)
        fail($sformatf("%0d snoops to core %0d reached the cluster while the Comp waited", order_others,
                       other));

      credit_hold[RSPD] = 1'b0;
      drain($sformatf("rsp_order round %0d", round));
      if (order_rsp_at < 0) fail("the Evict's Comp never reached the cluster");
      $display("rsp_order: round %0d, Comp to core %0d from slice %0d at cycle %0d, snoops to it after",
               round, core, slice, order_rsp_at);
      order_core = -1;
    end
  endtask

  // An Evict's Comp that waits for an RSP down credit keeps its REQ credit at the port
  task automatic test_evict_credit();
    gen_enable   = 1'b0;
    snoop_enable = 1'b0;
    wait_cycles(100);
    for (int round = 0; round < 4; round++) begin
      int sent = received[RSPD];
      credit_hold[RSPD] = 1'b1;
      for (int count = 0; count < 3; count++) begin
        int id = free_ids.pop_front();
        force_req_msg = req_message(OP_EVICT, count, id, line_for($urandom_range(SLICES - 1)));
        force_req_expected = 1'b1;
        force_req = 1'b1;
        wait_cycles(3);
      end
      wait_cycles(150);
      if (received[RSPD] - sent != 1)
        fail($sformatf("%0d Comps reached the cluster with one RSP down credit", received[RSPD] - sent));
      credit_hold[RSPD] = 1'b0;
      drain($sformatf("evict_credit round %0d", round));
    end
  endtask

  // Every down channel gets a credit beyond the limit in each cycle of a burst, three protocol
  // errors a cycle, and each of them is reported.
  task automatic test_protocol_burst();
    gen_enable   = 1'b0;
    snoop_enable = 1'b0;
    wait_cycles(200);
    for (int round = 0; round < 3; round++) begin
      int cycles = round == 0 ? 38 : 400;
      for (int step = 0; step < cycles; step++) begin
        for (int channel = 0; channel < 3; channel++) force_credit[channel] = 1'b1;
        wait_cycles(1);
      end
      wait_cycles(50);
      if (errors_seen != expected_errors)
        fail($sformatf("%0d protocol errors reported after %0d cycles of three, %0d expected",
                       errors_seen, cycles, expected_errors));
    end
    drain("protocol_burst");
  endtask

  // Snoops to core k wait in the port for SNP credits when k is contained. None of them may reach
  // the cluster, while snoops to other cores still leave.
  task automatic test_contain_snoop();
    gen_enable   = 1'b0;
    snoop_enable = 1'b0;
    for (int round = 0; round < 8; round++) begin
      int core = $urandom_range(7);
      int waited = 0;
      int waiting;
      credit_hold[SNP] = 1'b1;
      reset_port($urandom_range(4, 1), $urandom_range(20, 5));
      wait_cycles(40);
      for (int slice = 0; slice < SLICES; slice++) begin
        slice_new_snoop(slice, core);
        slice_new_snoop(slice, core);
        slice_new_snoop(slice, (core + 1 + $urandom_range(6)) % 8);
      end
      do begin
        wait_cycles(1);
        waiting = 0;
        for (int slice = 0; slice < SLICES; slice++) begin
          for (int index = 0; index < expect_snp[slice].size(); index++)
          if (int'(expect_snp[slice][index].msg[`KMR_CSNP_CORE]) == core) waiting++;
        end
        if (++waited > 100) fail("no snoop to the core waits in the port");
      end while (waiting == 0);
      wait_cycles($urandom_range(4));
      contain_core_mask[core] = 1'b1;
      wait_cycles($urandom_range(6));
      credit_hold[SNP] = 1'b0;
      drain($sformatf("contain_snoop round %0d", round));
      $display(
          "contain_snoop: round %0d, core %0d, %0d snoops withdrawn at the port, %0d of them waiting there, %0d at the slices",
          round, core, snoops_withdrawn, snoops_withdrawn_waiting, snoops_held_back);
    end
    if (snoops_withdrawn_waiting == 0 || snoops_held_back == 0)
      fail("no snoop waited in the port, or at a slice, when its core was contained");
  endtask

  // Reads of core k wait in the port for DAT down credits when k is contained. Every fill whose beat
  // 0 then leaves is an error fill, both beats poisoned, and fills of other cores leave unchanged.
  task automatic test_contain_fill();
    gen_enable   = 1'b0;
    snoop_enable = 1'b0;
    for (int round = 0; round < 8; round++) begin
      int core = $urandom_range(7);
      int waited = 0;
      int waiting;
      int failed_before = fills_failed;
      credit_hold[DATD] = 1'b1;
      reset_port($urandom_range(4, 1), $urandom_range(20, 5));
      wait_cycles(40);
      for (int count = 0; count < 12; count++) begin
        int id = free_ids.pop_front();
        int requester = count % 3 == 2 ? (core + 1 + $urandom_range(6)) % 8 : core;
        logic [LINE_W-1:0] line = line_for($urandom_range(SLICES - 1));
        force_req_msg = req_message($urandom_range(1), requester, id, line);
        force_req_expected = 1'b1;
        force_req = 1'b1;
        wait_cycles(2);
      end
      do begin
        wait_cycles(1);
        waiting = 0;
        for (int slice = 0; slice < SLICES; slice++) begin
          for (int index = 0; index < expect_datd[slice].size(); index++)
          if (int'(expect_datd[slice][index].msg[`KMR_CDATD_CORE]) == core
              && !expect_datd[slice][index].msg[`KMR_CDATD_BEAT])
            waiting++;
        end
        if (++waited > 200) fail("no beat 0 to the core waits in the port");
      end while (waiting == 0);
      wait_cycles($urandom_range(4));
      contain_core_mask[core] = 1'b1;
      wait_cycles($urandom_range(6));
      credit_hold[DATD] = 1'b0;
      drain($sformatf("contain_fill round %0d", round));
      if (fills_failed == failed_before) fail("no error fill reached the contained core");
      $display(
          "contain_fill: round %0d, core %0d, %0d error fills, %0d of them waiting in the port",
          round, core, fills_failed, fills_failed_waiting);
    end
    if (fills_failed_waiting == 0) fail("no fill waited in the port when its core was contained");
  endtask

  // random traffic in which cores are contained at random times, with a reset between rounds
  task automatic test_contain_random();
    for (int round = 0; round < 4; round++) begin
      req_rate = $urandom_range(100, 30);
      credit_rate = $urandom_range(100, 20);
      done_delay = $urandom_range(30);
      gen_enable = 1'b1;
      snoop_enable = 1'b1;
      snoop_rate = 30;
      for (int step = 0; step < 3; step++) begin
        wait_cycles($urandom_range(2000, 300));
        contain_core_mask[$urandom_range(7)] = 1'b1;
      end
      wait_cycles(2000);
      drain($sformatf("contain_random round %0d", round));
      $display(
          "contain_random: round %0d, cores %b contained, %0d snoops withdrawn, %0d error fills",
          round, contain_core_mask, snoops_withdrawn, fills_failed);
      reset_port($urandom_range(4, 1), $urandom_range(20, 5));
    end
    if (snoops_withdrawn == 0 || fills_failed == 0)
      fail("containment met no waiting snoop or fill");
  endtask

  task automatic test_reset();
    reset_noise_enable = 1'b1;
    for (int round = 0; round < 4; round++) begin
      int sweep = $urandom_range(200, 10);
      wait_cycles($urandom_range(3000, 500));
      rst = 1'b1;
      init_done = 1'b0;
      wait_cycles($urandom_range(8, 1));
      rst = 1'b0;
      first_credit_cycle = -1;
      first_request_cycle = -1;
      first_request_phase = 0;
      send_on_first_credit = 1'b1;
      wait_cycles(sweep);
      if (credits_seen != 0 || first_credit_cycle >= 0) fail("credit before initialization ended");
      init_done = 1'b1;
      wait_cycles(40);
      if (first_credit_cycle < 0 || first_request_cycle != first_credit_cycle)
        fail($sformatf(
             "first request at cycle %0d, first credit at %0d",
             first_request_cycle,
             first_credit_cycle
             ));
      wait_cycles(200);
      if (first_request_phase != 3)
        fail($sformatf("request sent with the first credit is in phase %0d", first_request_phase));
      drain($sformatf("reset round %0d", round));
      $display(
          "reset: round %0d, request %0d sent in cycle %0d with the first credit, at its slice %0d cycles later, ended",
          round, first_request_id, first_request_cycle,
          first_request_taken - first_request_cycle - 1);
      set_defaults();
      gen_enable   = 1'b1;
      snoop_enable = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    cycle = 0;
    total_dones = 0;
    interleave_fills = 1'b0;
    reset_noise_enable = 1'b0;
    fills_interleaved = 0;
    beats_between = 0;
    requests_sent = 0;
    expected_errors = 0;
    errors_seen = 0;
    latency_total = 0;
    latency_count = 0;
    latency_min = 1000000;
    snoop_latency_min = 1000000;
    first_credit_cycle = -1;
    first_request_id = -1;
    first_request_phase = 0;
    send_on_first_credit = 1'b0;
    order_core = -1;
    contain_core_mask = '0;
    contained_seen = '0;
    snoops_withdrawn = 0;
    snoops_withdrawn_waiting = 0;
    snoops_held_back = 0;
    fills_failed = 0;
    fills_failed_waiting = 0;
    for (int channel = 0; channel < 3; channel++) credit_hold[channel] = 1'b0;
    for (int slice = 0; slice < SLICES; slice++) delivered[slice] = 0;
    set_defaults();
    if (test_name == "one_credit" || test_name == "two_credits") begin
      for (int channel = 0; channel < 3; channel++)
      pool[channel] = test_name == "one_credit" ? 1 : 2;
    end
    if (test_name == "evict_credit") begin
      for (int channel = 0; channel < 3; channel++) pool[channel] = DOWN_MAX;
      pool[RSPD] = 1;
    end
    if (test_name == "protocol_burst") begin
      for (int channel = 0; channel < 3; channel++) pool[channel] = DOWN_MAX;
    end
    if (test_name == "stall") begin
      for (int channel = 0; channel < 3; channel++) pool[channel] = DOWN_MAX;
      credit_rate = 100;
      up_rate = 100;
      sink_ready_rate = 100;
    end
    rst = 1'b1;
    init_done = 1'b0;
    wait_cycles(5);
    rst = 1'b0;
    if (test_name != "no_credit") begin
      wait_cycles($urandom_range(50, 5));
      init_done = 1'b1;
    end

    case (test_name)
      "random": test_random();
      "reuse": test_reuse();
      "stall": test_stall();
      "one_credit": test_one_credit();
      "two_credits": test_two_credits();
      "credits": test_credits();
      "no_credit": test_no_credit();
      "reset": test_reset();
      "interleave": test_interleave();
      "rsp_order": test_rsp_order();
      "evict_credit": test_evict_credit();
      "protocol_burst": test_protocol_burst();
      "contain_snoop": test_contain_snoop();
      "contain_fill": test_contain_fill();
      "contain_random": test_contain_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%s: %0d requests, %0d dones, %0d snoops, %0d fills, %0d answers of cores with an Evict outstanding",
             test_name, requests_sent, total_dones, snoops_seen, fills_seen, evicting_answers);
    if (test_name == "random" && evicting_answers == 0)
      fail("no snoop answer came from a core with an Evict outstanding");

    // latencies in cycles from the cycle a transfer is on one interface to the cycle it is on the other
    $display(
        "%s: request from the REQ wire to the slice min %0d mean %0.2f, snoop from the slice to the SNP wire min %0d",
        test_name, latency_min - 1,
        real'(latency_total) / real'(latency_count > 0 ? latency_count : 1) - 1.0,
        snoops_seen > 0 ? snoop_latency_min : 0);
    $display("TEST PASSED");
    $finish;
  end

endmodule
