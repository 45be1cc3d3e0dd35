`include "kmr_defs.vh"

module kmr_cluster_model
  import kmr_ref_pkg::*;
#(
    parameter int SOCKET  = 0,
    parameter int CLUSTER = 0
) (
    input logic clk,
    input logic rst,

    // cluster to bridge
    output logic                    m_req_valid,
    output logic [ `KMR_CREQ_W-1:0] m_req_msg,
    input  logic                    m_req_credit,
    output logic                    m_rsp_valid,
    output logic [`KMR_CRSPU_W-1:0] m_rsp_msg,
    input  logic                    m_rsp_credit,
    output logic                    m_dat_valid,
    output logic [`KMR_CDATU_W-1:0] m_dat_msg,
    input  logic                    m_dat_credit,

    // bridge to cluster
    input  logic                    s_snp_valid,
    input  logic [ `KMR_CSNP_W-1:0] s_snp_msg,
    output logic                    s_snp_credit,
    input  logic                    s_rsp_valid,
    input  logic [`KMR_CRSPD_W-1:0] s_rsp_msg,
    output logic                    s_rsp_credit,
    input  logic                    s_dat_valid,
    input  logic [`KMR_CDATD_W-1:0] s_dat_msg,
    output logic                    s_dat_credit
);

  localparam int CORES = `KMR_CORES;
  localparam int IDS = 1 << `KMR_REQID_W;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int DATA_W = 2 * `KMR_BEAT_W;

  // core states and opcodes as integers
  localparam int CORE_I = int'(`KMR_CORE_I);
  localparam int CORE_S = int'(`KMR_CORE_S);
  localparam int CORE_E = int'(`KMR_CORE_E);
  localparam int CORE_M = int'(`KMR_CORE_M);
  localparam int READ_SHARED = int'(`KMR_OP_READ_SHARED);
  localparam int READ_UNIQUE = int'(`KMR_OP_READ_UNIQUE);
  localparam int WRITE_BACK = int'(`KMR_OP_WRITE_BACK);
  localparam int EVICT = int'(`KMR_OP_EVICT);
  localparam int SNP_FWD_SHARED = int'(`KMR_OP_SNP_FWD_SHARED);
  localparam int SNP_FWD_UNIQUE = int'(`KMR_OP_SNP_FWD_UNIQUE);
  localparam int SNP_SHARED = int'(`KMR_OP_SNP_SHARED);
  localparam int SNP_UNIQUE = int'(`KMR_OP_SNP_UNIQUE);
  localparam int SNP_INV = int'(`KMR_OP_SNP_INV);
  localparam int SNP_RESP = int'(`KMR_OP_SNP_RESP);
  localparam int SNP_RESP_DATA = int'(`KMR_OP_SNP_RESP_DATA);
  localparam int SNP_RESP_FWDED = int'(`KMR_OP_SNP_RESP_FWDED);
  localparam int COMP_ACK = int'(`KMR_OP_COMP_ACK);
  localparam int WB_DATA = int'(`KMR_OP_WB_DATA);
  localparam int COMP = int'(`KMR_OP_COMP);
  localparam int WB_GO = int'(`KMR_OP_WB_GO);

  // core operations
  localparam int OP_LOAD = 0;
  localparam int OP_STORE = 1;
  localparam int OP_EVICT = 2;
  localparam int OP_NONE = 3;
  localparam int OP_OWN = 4;

  // down channels
  localparam int CH_SNP = 0;
  localparam int CH_RSP = 1;
  localparam int CH_DAT = 2;
  localparam int DOWN_CREDITS_MAX = `KMR_CL_DOWN_CREDITS_MAX;

  typedef struct {
    int kind;
    bit [LINE_W-1:0] line;
  } operation_t;

  typedef struct {
    int state;
    bit poison;
    bit [1:0] poisoned_beats;
    bit [DATA_W-1:0] data;
  } copy_t;

  // A request keeps its id from the cycle it is sent until its last message has gone out.
  typedef struct {
    bit valid;
    bit answered;
    bit completed;
    bit stalled;
    int core;
    bit [LINE_W-1:0] line;
    int op;
    int waiting;
    bit [1:0] beats;
    bit [DATA_W-1:0] data;
    bit poison;
    bit error;
    int state;
    int messages_left;
    longint issued;
  } request_t;

  typedef struct {
    int core;
    int reqid;
    bit [LINE_W-1:0] line;
    int state;
    bit [DATA_W-1:0] data;
    bit poison;
    longint due;
  } forward_t;

  // answer of one snoop, released after the core's reaction time
  typedef struct {
    int core;
    bit [LINE_W-1:0] line;
    bit [`KMR_CRSPU_W-1:0] header;
    bit has_data;
    int snpid;
    bit [DATA_W-1:0] data;
    bit poison;
    bit [1:0] poisoned_beats;
    bit forward;
    bit again;
    forward_t item;
    longint due;
  } answer_t;

  // an outgoing message and the request or snoop it belongs to
  typedef struct {
    bit [`KMR_CDATU_W-1:0] msg;
    int reqid;
    int core;
    bit [LINE_W-1:0] line;
    int owner;
    longint due;
  } outgoing_t;

  // knobs
  int snoop_delay_min = 0;
  int snoop_delay_max = 3;
  int forward_delay = 2;
  int forward_jitter = 0;
  int ack_jitter = 0;
  int issue_percent = 30;
  int load_percent = 50;
  int store_percent = 35;
  int capacity = 24;
  int per_core_limit = 8;
  int latency_limit = 0;
  int down_credits[3] = '{DOWN_CREDITS_MAX, DOWN_CREDITS_MAX, DOWN_CREDITS_MAX};
  int down_credit_skip_percent = 0;
  int credit_start_delay = 0;
  int dat_shuffle_window = 4;
  bit snoop_credit_hold = 1'b0;
  bit allow_errors = 1'b0;
  bit verbose = 1'b0;
  bit no_evicts = 1'b0;
  bit stall_snoops[CORES];
  bit stall_compack[CORES];
  bit stall_wbdata[CORES];
  bit hold_beats[CORES];
  int extra_credits[3];

  // statistics
  longint cycle;
  longint loads;
  longint load_hits;
  longint stores;
  longint store_hits;
  longint evicts;
  longint requests_sent[4];
  longint snoops_seen[8];
  longint snoops_from_invalid;
  longint snoops_after_evict;
  longint snoops_dropped;
  longint forwards_sent;
  longint fills;
  longint grants;
  longint error_completions;
  longint poisoned_fills;
  longint writebacks_cancelled;
  longint latency_sum;
  longint latency_count;
  longint latency_max;

  // state
  copy_t cache[CORES][bit [LINE_W-1:0]];
  int pending[CORES][bit [LINE_W-1:0]];
  int snooping[CORES][bit [LINE_W-1:0]];
  int outstanding[CORES];
  bit excluded[CORES];
  operation_t operations[CORES][$];
  int random_left[CORES];
  int loop_left[CORES];
  bit [LINE_W-1:0] loop_line[CORES];
  bit release_on[CORES];
  bit [LINE_W-1:0] release_line[CORES];
  bit release_store[CORES];
  bit chain_on;
  bit chain_release;
  bit [LINE_W-1:0] chain_line;
  int chain_core;
  int chain_gap_min;
  int chain_gap_max;
  longint chain_due;
  bit [LINE_W-1:0] pool[$];
  request_t requests[IDS];
  int free_ids[$];
  answer_t answers[$];
  forward_t forwards[$];
  outgoing_t rsp_queue[$];
  outgoing_t dat_queue[$];
  int req_credits;
  int rsp_credits;
  int dat_credits;
  int down_owed[3];
  int down_window[3];
  longint credit_start;
  int next_core;

  // failure paths
  function automatic void protocol_error(string text);
    $display("TEST FAILED: socket %0d cluster %0d cycle %0d: %s", SOCKET, CLUSTER, cycle, text);
    $fatal(1);
  endfunction

  function automatic void check(int code);
    if (code != KMR_REF_OK) begin
      $display("TEST FAILED: socket %0d cluster %0d cycle %0d: %s", SOCKET, CLUSTER, cycle,
               kmr_ref_message());
      $fatal(1);
    end
  endfunction

  function automatic bit tracked(int core);
    return !excluded[core];
  endfunction

  // directed operations
  function automatic void push_operation(int core, int kind, bit [LINE_W-1:0] line);
    operation_t operation;
    operation.kind = kind;
    operation.line = line;
    operations[core].push_back(operation);
  endfunction

  function automatic void load(int core, bit [LINE_W-1:0] line);
    push_operation(core, OP_LOAD, line);
  endfunction

  function automatic void store(int core, bit [LINE_W-1:0] line);
    push_operation(core, OP_STORE, line);
  endfunction

  function automatic void evict(int core, bit [LINE_W-1:0] line);
    push_operation(core, OP_EVICT, line);
  endfunction

  // The core stores count times to one line and asks for it again as soon as it has answered the
  // snoop that took its copy.
  function automatic void loop_store(int core, bit [LINE_W-1:0] line, int count);
    loop_line[core] = line;
    loop_left[core] = count - 1;
    store(core, line);
  endfunction

  // stores left to a core that still holds the line, which hit
  function automatic void end_loops();
    for (int core = 0; core < CORES; core++)
    while (loop_left[core] > 0) begin
      store(core, loop_line[core]);
      loop_left[core]--;
    end
  endfunction

  // The core asks for the line with ReadUnique, storing to it or not, and gives it up as soon as it
  // has sent CompAck. When the Evict or WriteBack is answered, or a snoop has taken the copy first,
  // it asks again.
  function automatic void ask_again(int core);
    if (release_store[core]) store(core, release_line[core]);
    else push_operation(core, OP_OWN, release_line[core]);
  endfunction

  function automatic void loop_release(int core, bit [LINE_W-1:0] line, bit store_too);
    release_on[core] = 1'b1;
    release_line[core] = line;
    release_store[core] = store_too;
    ask_again(core);
  endfunction

  function automatic bit releasing(int core, bit [LINE_W-1:0] line);
    return release_on[core] && release_line[core] == line;
  endfunction

  function automatic bit gives_up(int core, bit [LINE_W-1:0] line);
    return releasing(core, line) ||
        (chain_on && chain_release && core == chain_core && line == chain_line);
  endfunction

  // One store at a time passes through the cores of the cluster, the next one sent a few cycles
  // after the CompAck of the one before. With give_up set, each core gives the line up as soon as
  // it has sent CompAck.
  function automatic void loop_chain(int first, bit [LINE_W-1:0] line, int gap_min, int gap_max,
                                     bit give_up);
    chain_on = 1'b1;
    chain_release = give_up;
    chain_line = line;
    chain_core = first;
    chain_gap_min = gap_min;
    chain_gap_max = gap_max;
    chain_due = -1;
    store(first, line);
  endfunction

  function automatic void stop_loops();
    chain_on = 1'b0;
    for (int core = 0; core < CORES; core++) begin
      release_on[core] = 1'b0;
      loop_left[core]  = 0;
    end
  endfunction

  // A stalled core is taken out of the reference model, because the bridge must contain it and poison
  // what it may have held dirty.
  function automatic void stall(int core, bit snoops_too, bit compack_too, bit wbdata_too);
    stall_snoops[core] |= snoops_too;
    stall_compack[core] |= compack_too;
    stall_wbdata[core] |= wbdata_too;
    if (!excluded[core]) begin
      excluded[core] = 1'b1;
      random_left[core] = 0;
      loop_left[core] = 0;
      release_on[core] = 1'b0;
      operations[core].delete();
      check(kmr_ref_exclude(SOCKET, CLUSTER, core));
    end
  endfunction

  // A core whose L2 loses a dirty line sends the given beats of it poisoned from now on.
  function automatic void poison_beats(int core, bit [LINE_W-1:0] line, bit [1:0] beats);
    if (state_of(core, line) != CORE_M)
      protocol_error($sformatf(
                     "poison of line %h in core %0d, which does not hold it in M", line, core));
    cache[core][line].poison = 1'b1;
    cache[core][line].poisoned_beats = beats;
    if (tracked(core)) check(kmr_ref_poison(SOCKET, CLUSTER, core, longint'(line)));
  endfunction

  // The core sends the header of its next WbData and holds the beats until they are released. It is
  // taken out of the reference model there, because the bridge must contain it.
  function automatic void hold_data(int core, bit hold);
    hold_beats[core] = hold;
  endfunction

  // credits returned beyond the window of a down channel, one per cycle without a credit of its own
  function automatic void surplus_credits(int channel, int count);
    extra_credits[channel] += count;
  endfunction

  // Commands of a case file for this cluster, each issued when its offset from the call has passed.
  task automatic run_case(kmr_case_reader reader);
    longint start = cycle;
    foreach (reader.commands[index]) begin
      kmr_case_reader::command_t command = reader.commands[index];
      if (command.socket != SOCKET || command.cluster != CLUSTER) continue;
      while (cycle < start + command.at) @(posedge clk);
      case (command.op)
        kmr_case_reader::LOAD: load(command.core, command.line);
        kmr_case_reader::STORE: store(command.core, command.line);
        kmr_case_reader::EVICT: evict(command.core, command.line);
        default: stall(command.core, 1'b1, 1'b0, 1'b0);
      endcase
    end
  endtask

  // random traffic
  function automatic void set_pool(bit [LINE_W-1:0] lines[$]);
    pool = lines;
  endfunction

  function automatic void start_random(int count);
    for (int core = 0; core < CORES; core++) random_left[core] = excluded[core] ? 0 : count;
  endfunction

  function automatic bit idle();
    for (int core = 0; core < CORES; core++) begin
      if (excluded[core]) continue;
      if (operations[core].size() != 0 || random_left[core] != 0 || outstanding[core] != 0)
        return 1'b0;
    end
    return answers.size() == 0 && forwards.size() == 0 && rsp_queue.size() == 0 &&
        sendable_beats() == 0 && extra_credits[CH_SNP] == 0 && extra_credits[CH_RSP] == 0 &&
        extra_credits[CH_DAT] == 0;
  endfunction

  task automatic wait_idle();
    do @(posedge clk); while (!idle());
  endtask

  function automatic void report();
    $display(
        "cluster %0d.%0d: loads %0d (%0d hits), stores %0d (%0d hits), evicts %0d, requests %0d/%0d/%0d/%0d",
        SOCKET, CLUSTER, loads, load_hits, stores, store_hits, evicts, requests_sent[0],
        requests_sent[1], requests_sent[2], requests_sent[3]);
    $display(
        "cluster %0d.%0d: snoops %0d/%0d/%0d/%0d/%0d (%0d from I, %0d after an Evict), forwards %0d, fills %0d, grants %0d, errors %0d, latency mean %0d max %0d",
        SOCKET, CLUSTER, snoops_seen[0], snoops_seen[1], snoops_seen[2], snoops_seen[3],
        snoops_seen[4], snoops_from_invalid, snoops_after_evict, forwards_sent, fills, grants,
        error_completions, latency_count != 0 ? latency_sum / latency_count : 0, latency_max);
  endfunction

  // message builders
  function automatic bit [`KMR_CRSPU_W-1:0] rsp_message(int op, int id, int core, int state,
                                                        bit dirty, bit cancel, bit hit);
    bit [`KMR_CRSPU_W-1:0] msg = '0;
    msg[`KMR_CRSPU_OP] = op[`KMR_CRSPU_OP_W-1:0];
    msg[`KMR_CRSPU_ID] = id[`KMR_SNPID_W-1:0];
    msg[`KMR_CRSPU_CORE] = core[`KMR_CORE_W-1:0];
    msg[`KMR_CRSPU_STATE] = state[`KMR_CORE_ST_W-1:0];
    msg[`KMR_CRSPU_DIRTY] = dirty;
    msg[`KMR_CRSPU_CANCEL] = cancel;
    msg[`KMR_CRSPU_HIT] = hit;
    return msg;
  endfunction

  // CompAck and WbData leave after the core's reaction time, and other answers may pass them
  function automatic longint reaction_due();
    return ack_jitter > 0 ? cycle + longint'($urandom_range(ack_jitter)) : cycle;
  endfunction

  function automatic void queue_rsp(bit [`KMR_CRSPU_W-1:0] msg, int reqid, int core,
                                    bit [LINE_W-1:0] line, longint due = 0);
    outgoing_t item;
    item.msg = '0;
    item.msg[`KMR_CRSPU_W-1:0] = msg;
    item.reqid = reqid;
    item.core = core;
    item.line = line;
    item.owner = -1;
    item.due = due;
    rsp_queue.push_back(item);
  endfunction

  function automatic void queue_line(int id, bit wb, bit [DATA_W-1:0] data, bit [1:0] poison,
                                     int reqid, int owner, longint due = 0);
    for (int beat = 0; beat < `KMR_BEATS; beat++) begin
      outgoing_t item;
      item.msg = '0;
      item.msg[`KMR_CDATU_DATA] = data[beat*`KMR_BEAT_W+:`KMR_BEAT_W];
      item.msg[`KMR_CDATU_POISON] = poison[beat];
      item.msg[`KMR_CDATU_BEAT] = beat[0];
      item.msg[`KMR_CDATU_ID] = id[`KMR_SNPID_W-1:0];
      item.msg[`KMR_CDATU_WB] = wb;
      item.reqid = reqid;
      item.core = -1;
      item.line = '0;
      item.owner = owner;
      item.due = due;
      dat_queue.push_back(item);
    end
  endfunction

  function automatic bit [1:0] poison_mask(copy_t copy);
    if (!copy.poison) return 2'b00;
    return copy.poisoned_beats != 2'b00 ? copy.poisoned_beats : 2'b11;
  endfunction

  function automatic bit beat_held(outgoing_t item);
    return item.owner >= 0 && hold_beats[item.owner];
  endfunction

  function automatic int sendable_beats();
    int count = 0;
    foreach (dat_queue[index]) count += int'(!beat_held(dat_queue[index]));
    return count;
  endfunction

  // request table
  function automatic void free_request(int reqid);
    int core = requests[reqid].core;
    if (pending[core].exists(requests[reqid].line) && pending[core][requests[reqid].line] == reqid)
      pending[core].delete(requests[reqid].line);
    if (chain_on && core == chain_core && requests[reqid].line == chain_line &&
        requests[reqid].op == READ_UNIQUE)
      chain_due = cycle + longint'($urandom_range(chain_gap_max, chain_gap_min));
    outstanding[core]--;
    requests[reqid].valid = 1'b0;
    free_ids.push_back(reqid);
  endfunction

  function automatic void message_sent(int reqid);
    if (reqid < 0) return;
    requests[reqid].messages_left--;
    if (requests[reqid].messages_left == 0) free_request(reqid);
  endfunction

  function automatic void complete(int reqid);
    longint latency = cycle - requests[reqid].issued;
    requests[reqid].answered  = 1'b1;
    requests[reqid].completed = 1'b1;
    latency_sum += latency;
    latency_count++;
    if (latency > latency_max) latency_max = latency;
  endfunction

  function automatic void compack(int reqid);
    int core = requests[reqid].core;
    if (stall_compack[core]) begin
      requests[reqid].stalled = 1'b1;
      return;
    end
    requests[reqid].messages_left = 1;
    queue_rsp(rsp_message(COMP_ACK, reqid, core, CORE_I, 1'b0, 1'b0, 1'b0), reqid, -1, '0,
              reaction_due());
  endfunction

  // core actions
  function automatic bit holds(int core, bit [LINE_W-1:0] line);
    return cache[core].exists(line) && cache[core][line].state != CORE_I;
  endfunction

  function automatic int state_of(int core, bit [LINE_W-1:0] line);
    return holds(core, line) ? cache[core][line].state : CORE_I;
  endfunction

  function automatic void do_load(int core, bit [LINE_W-1:0] line);
    loads++;
    if (tracked(core))
      check(kmr_ref_load(
            SOCKET,
            CLUSTER,
            core,
            longint'(line),
            cache[core][line].data,
            int'(cache[core][line].poison)
            ));
    if (verbose) $display("%0d: %0d.%0d.%0d load %h", cycle, SOCKET, CLUSTER, core, line);
  endfunction

  function automatic void do_store(int core, bit [LINE_W-1:0] line);
    bit [DATA_W-1:0] data;
    stores++;
    if (tracked(core)) check(kmr_ref_store(SOCKET, CLUSTER, core, longint'(line), data));
    cache[core][line].data   = data;
    cache[core][line].poison = 1'b0;
    cache[core][line].state  = CORE_M;
    if (verbose) $display("%0d: %0d.%0d.%0d store %h", cycle, SOCKET, CLUSTER, core, line);
  endfunction

  function automatic void finish_operation(int reqid);
    int core = requests[reqid].core;
    bit [LINE_W-1:0] line = requests[reqid].line;
    if (requests[reqid].error || excluded[core]) return;
    case (requests[reqid].waiting)
      OP_LOAD:  if (holds(core, line)) do_load(core, line);
      OP_STORE: if (state_of(core, line) >= CORE_E) do_store(core, line);
      default:  ;
    endcase
    if (holds(core, line) && gives_up(core, line)) evict(core, line);
  endfunction

  // fills from the bridge or from a forwarding core
  function automatic void fill(int reqid, int state, bit [DATA_W-1:0] data, bit [1:0] poison,
                               bit error, bit forwarded);
    request_t request = requests[reqid];
    int core = request.core;
    string origin = forwarded ? "forwarded fill" : "fill";
    if (request.op != READ_SHARED && request.op != READ_UNIQUE)
      protocol_error($sformatf(
                     "%s for request %0d of core %0d, which is no read", origin, reqid, core));
    if (error) begin
      if (state != CORE_I || poison != 2'b11)
        protocol_error(
            $sformatf(
            "error fill for request %0d with state %0d and poison %b", reqid, state, poison));
    end else begin
      if (state == CORE_I)
        protocol_error($sformatf("%s for request %0d grants state I", origin, reqid));
      if (request.op == READ_UNIQUE && state == CORE_S)
        protocol_error($sformatf(
                       "%s for ReadUnique %0d of line %h grants S", origin, reqid, request.line));
      if (forwarded && state == CORE_E && request.op == READ_SHARED)
        protocol_error($sformatf("forward for ReadShared %0d grants E", reqid));
    end
    if ((error || poison != 2'b00) && !allow_errors && !excluded[core])
      protocol_error($sformatf(
                     "%s for request %0d of line %h carries %s",
                     origin,
                     reqid,
                     request.line,
                     error ? "an error" : "poison"
                     ));
    fills++;
    if (error) error_completions++;
    if (poison != 2'b00) poisoned_fills++;

    // an error fill grants no state and leaves the core's copy as it was
    if (!error) begin
      copy_t copy;
      copy.state = state;
      copy.poison = |poison;
      copy.data = data;
      cache[core][request.line] = copy;
    end
    if (!tracked(core))
      check(kmr_ref_excluded_fill(SOCKET, CLUSTER, core, longint'(request.line), state));
    else
      check(kmr_ref_fill(
            SOCKET, CLUSTER, core, longint'(request.line), state, data, int'(|poison), int'(error)
            ));
    if (verbose)
      $display(
          "%0d: %0d.%0d.%0d %s %h state %0d%s",
          cycle,
          SOCKET,
          CLUSTER,
          core,
          origin,
          request.line,
          state,
          error ? " error" : ""
      );
    requests[reqid].error = error;
    complete(reqid);
    finish_operation(reqid);
    compack(reqid);
  endfunction

  // completions on RSP down
  function automatic void completion(bit [`KMR_CRSPD_W-1:0] msg);
    int reqid = int'(msg[`KMR_CRSPD_REQID]);
    int core = int'(msg[`KMR_CRSPD_CORE]);
    int state = int'(msg[`KMR_CRSPD_STATE]);
    int op = int'(msg[`KMR_CRSPD_OP]);
    bit error = msg[`KMR_CRSPD_ERR];
    request_t request = requests[reqid];
    if (!request.valid || request.completed || request.answered)
      protocol_error(
          $sformatf(
          "completion opcode %0d for request id %0d, which does not wait for one", op, reqid));
    if (request.core != core)
      protocol_error($sformatf(
                     "completion for request %0d names core %0d, the request is from core %0d",
                     reqid,
                     core,
                     request.core
                     ));
    if (error && !allow_errors && !excluded[core])
      protocol_error($sformatf("error completion for request %0d of line %h", reqid, request.line));

    // writeback go
    if (op == WB_GO) begin
      if (request.op != WRITE_BACK)
        protocol_error($sformatf("WbGo for request %0d, which is no WriteBack", reqid));
      if (state != CORE_I || error)
        protocol_error($sformatf("WbGo for request %0d with state or error set", reqid));
      complete(reqid);
      if (stall_wbdata[core]) begin
        requests[reqid].stalled = 1'b1;
        return;
      end
      if (holds(core, request.line)) begin
        copy_t  copy = cache[core][request.line];
        longint due = reaction_due();
        if (copy.state != CORE_M)
          protocol_error($sformatf(
                         "WriteBack %0d of line %h finds the line in state %0d",
                         reqid,
                         request.line,
                         copy.state
                         ));
        if (hold_beats[core]) stall(core, 1'b0, 1'b0, 1'b0);
        if (tracked(core))
          check(kmr_ref_writeback(
                SOCKET, CLUSTER, core, longint'(request.line), copy.data, int'(copy.poison), 0));
        requests[reqid].messages_left = 3;
        requests[reqid].stalled = hold_beats[core];
        queue_rsp(rsp_message(WB_DATA, reqid, core, CORE_I, 1'b0, 1'b0, 1'b0), reqid, -1, '0, due);
        queue_line(reqid, 1'b1, copy.data, poison_mask(copy), reqid, core, due);
        cache[core].delete(request.line);
      end else begin
        if (tracked(core))
          check(kmr_ref_writeback(SOCKET, CLUSTER, core, longint'(request.line), '0, 0, 1));
        requests[reqid].messages_left = 1;
        queue_rsp(rsp_message(WB_DATA, reqid, core, CORE_I, 1'b0, 1'b1, 1'b0), reqid, -1, '0,
                  reaction_due());
        writebacks_cancelled++;
      end
      if (releasing(core, request.line)) ask_again(core);
      return;
    end
    if (op != COMP) protocol_error($sformatf("RSP down opcode %0d for request %0d", op, reqid));

    case (request.op)

      // dataless grant, or a failed read on the wrong channel
      READ_UNIQUE, READ_SHARED: begin
        if (error || request.op == READ_SHARED)
          protocol_error($sformatf(
                         "Comp%s for %s %0d of line %h",
                         error ? " with ERR" : "",
                         request.op == READ_SHARED ? "ReadShared" : "ReadUnique",
                         reqid,
                         request.line
                         ));
        if (state_of(core, request.line) != CORE_S)
          protocol_error($sformatf(
                         "dataless grant for ReadUnique %0d of line %h to core %0d in state %0d",
                         reqid,
                         request.line,
                         core,
                         state_of(
                             core, request.line
                         )
                         ));
        if (state != CORE_E)
          protocol_error($sformatf("dataless grant for ReadUnique %0d in state %0d", reqid, state));
        grants++;
        cache[core][request.line].state = state;
        if (tracked(core))
          check(kmr_ref_grant(SOCKET, CLUSTER, core, longint'(request.line), state));
        complete(reqid);
        finish_operation(reqid);
        compack(reqid);
      end

      // the core gave the line up when it sent the Evict
      EVICT: begin
        if (state != CORE_I)
          protocol_error($sformatf("Comp for Evict %0d with state %0d", reqid, state));
        if (error) error_completions++;
        if (holds(core, request.line))
          protocol_error(
              $sformatf(
              "Comp for Evict %0d of line %h finds the core holding it", reqid, request.line));
        if (tracked(core)) check(kmr_ref_evict_done(SOCKET, CLUSTER, core, longint'(request.line)));
        complete(reqid);
        free_request(reqid);
        if (releasing(core, request.line)) ask_again(core);
      end

      // only a contained core has its WriteBack refused, and its dirty line is lost
      default: begin
        if (!error)
          protocol_error($sformatf("Comp for WriteBack %0d of line %h", reqid, request.line));
        if (state != CORE_I)
          protocol_error($sformatf("Comp for WriteBack %0d with state %0d", reqid, state));
        error_completions++;
        if (holds(core, request.line)) begin
          if (tracked(core))
            check(
                kmr_ref_writeback(
                SOCKET, CLUSTER, core, longint'(request.line), cache[core][request.line].data, 1, 0
                ));
          cache[core].delete(request.line);
        end
        complete(reqid);
        free_request(reqid);
      end
    endcase
  endfunction

  // fill beats on DAT down, beat 0 first, possibly interleaved with other fills
  function automatic void fill_beat(bit [`KMR_CDATD_W-1:0] msg);
    int reqid = int'(msg[`KMR_CDATD_REQID]);
    int core = int'(msg[`KMR_CDATD_CORE]);
    int beat = int'(msg[`KMR_CDATD_BEAT]);
    int state = int'(msg[`KMR_CDATD_STATE]);
    request_t request = requests[reqid];
    if (!request.valid || request.completed || (beat == 0 && request.answered))
      protocol_error($sformatf(
                     "fill beat %0d for request id %0d, which does not wait for one", beat, reqid));
    if (request.core != core)
      protocol_error($sformatf(
                     "fill beat for request %0d names core %0d, the request is from core %0d",
                     reqid,
                     core,
                     request.core
                     ));
    if (beat != (request.beats == 2'b01 ? 1 : 0))
      protocol_error($sformatf("fill beat %0d for request %0d out of order", beat, reqid));
    if (beat == 1 && (request.state != state || request.error != msg[`KMR_CDATD_ERR]))
      protocol_error($sformatf("fill beats for request %0d disagree on state or error", reqid));
    if (beat == 0) begin
      requests[reqid].answered = 1'b1;
      requests[reqid].beats = 2'b01;
      requests[reqid].data[0+:`KMR_BEAT_W] = msg[`KMR_CDATD_DATA];
      requests[reqid].state = state;
      requests[reqid].error = msg[`KMR_CDATD_ERR];
      requests[reqid].poison = msg[`KMR_CDATD_POISON];
    end else begin
      requests[reqid].beats = 2'b00;
      requests[reqid].data[`KMR_BEAT_W+:`KMR_BEAT_W] = msg[`KMR_CDATD_DATA];
      fill(reqid, state, requests[reqid].data, {msg[`KMR_CDATD_POISON], requests[reqid].poison},
           msg[`KMR_CDATD_ERR], 1'b0);
    end
  endfunction

  // snoops: the core reacts to the state it has when the snoop arrives, and the answer leaves later
  function automatic void snoop(bit [`KMR_CSNP_W-1:0] msg);
    int core = int'(msg[`KMR_CSNP_CORE]);
    int op = int'(msg[`KMR_CSNP_OP]);
    int snpid = int'(msg[`KMR_CSNP_SNPID]);
    int requester = int'(msg[`KMR_CSNP_REQ_CORE]);
    int reqid = int'(msg[`KMR_CSNP_REQID]);
    bit [LINE_W-1:0] line = msg[`KMR_CSNP_LINE];
    bit forwarding = op == SNP_FWD_SHARED || op == SNP_FWD_UNIQUE;
    copy_t copy;
    answer_t answer;
    int old_state;
    int new_state;
    int granted;
    bit has_data;
    bit forward;

    if (op > SNP_INV) protocol_error($sformatf("snoop opcode %0d", op));
    snoops_seen[op]++;
    if (!forwarding && (reqid != 0 || requester != 0))
      protocol_error($sformatf("snoop %0d of line %h carries requester fields", snpid, line));
    if (snooping[core].exists(line))
      protocol_error($sformatf(
                     "second snoop of line %h to core %0d while one is unanswered", line, core));
    if (pending[core].exists(line) && requests[pending[core][line]].answered)
      protocol_error(
          $sformatf("snoop of line %h to core %0d between its fill and its last message", line, core
          ));

    // A stalled core may be contained at any time, and a forward it sent afterwards would reach a
    // requester that has already been completed, so it never forwards.
    if (stall_snoops[core] || (excluded[core] && forwarding)) begin
      snoops_dropped++;
      down_owed[CH_SNP]++;
      return;
    end
    copy.state  = CORE_I;
    copy.poison = 1'b0;
    copy.data   = '0;
    if (holds(core, line)) copy = cache[core][line];
    old_state = copy.state;
    if (old_state == CORE_I) begin
      snoops_from_invalid++;
      if (pending[core].exists(line) && requests[pending[core][line]].op == EVICT)
        snoops_after_evict++;
      else if (op != SNP_INV)
        protocol_error(
            $sformatf(
            "snoop opcode %0d of line %h to core %0d, which does not hold it", op, line, core));
    end

    // core transition
    has_data  = 1'b0;
    forward   = 1'b0;
    granted   = CORE_I;
    new_state = CORE_I;
    case (op)
      SNP_SHARED: begin
        new_state = old_state == CORE_E || old_state == CORE_S ? CORE_S : CORE_I;
        has_data  = old_state != CORE_I;
      end
      SNP_UNIQUE: has_data = old_state != CORE_I;
      SNP_INV: has_data = old_state == CORE_M;
      SNP_FWD_SHARED: begin
        forward   = old_state != CORE_I;
        new_state = old_state == CORE_E || old_state == CORE_S ? CORE_S : CORE_I;
        granted   = old_state == CORE_M ? CORE_M : CORE_S;
      end
      default: begin
        forward = old_state != CORE_I;
        granted = old_state == CORE_M ? CORE_M : CORE_E;
      end
    endcase
    if (forward && requester == core)
      protocol_error(
          $sformatf(
          "forwarding snoop %0d of line %h names core %0d as its own requester", snpid, line, core
          ));
    if (forward) begin
      request_t request = requests[reqid];
      if (!request.valid || request.answered || request.core != requester || request.line != line ||
          (request.op != READ_SHARED && request.op != READ_UNIQUE) ||
          (request.op == READ_SHARED && op != SNP_FWD_SHARED) || (request.op == READ_UNIQUE && op != SNP_FWD_UNIQUE))
        protocol_error($sformatf(
                       "forwarding snoop %0d of line %h names request %0d of core %0d, which does not wait for it",
                       snpid,
                       line,
                       reqid,
                       requester
                       ));
      requests[reqid].answered = 1'b1;
    end

    if (tracked(core))
      check(kmr_ref_snoop(
            SOCKET,
            CLUSTER,
            core,
            longint'(line),
            op,
            new_state,
            int'(has_data),
            copy.data,
            int'(copy.poison)
            ));
    if (verbose)
      $display(
          "%0d: %0d.%0d.%0d snoop %0d %h %0d -> %0d%s%s",
          cycle,
          SOCKET,
          CLUSTER,
          core,
          op,
          line,
          old_state,
          new_state,
          has_data ? " data" : "",
          forward ? " forward" : ""
      );
    if (new_state == CORE_I) begin
      if (cache[core].exists(line)) cache[core].delete(line);
    end else begin
      cache[core][line].state = new_state;
    end

    // answer
    answer.core = core;
    answer.line = line;
    answer.snpid = snpid;
    answer.has_data = has_data;
    answer.data = copy.data;
    answer.poison = copy.poison;
    answer.poisoned_beats = poison_mask(copy);
    answer.forward = forward;
    answer.again = loop_left[core] > 0 && line == loop_line[core] && old_state != CORE_I &&
        new_state == CORE_I;
    answer.due = cycle + longint'(snoop_delay_min);
    if (snoop_delay_max > snoop_delay_min)
      answer.due += longint'($urandom_range(snoop_delay_max - snoop_delay_min));
    if (forward) begin
      answer.header = rsp_message(SNP_RESP_FWDED, snpid, core, new_state, 1'b0, 1'b0, 1'b1);
      answer.item.core = requester;
      answer.item.reqid = reqid;
      answer.item.line = line;
      answer.item.state = granted;
      answer.item.data = copy.data;
      answer.item.poison = copy.poison;
      answer.item.due = answer.due + longint'(forward_delay);
      if (forward_jitter > 0) answer.item.due += longint'($urandom_range(forward_jitter));
    end else if (has_data) begin
      answer.header =
          rsp_message(SNP_RESP_DATA, snpid, core, new_state, old_state == CORE_M, 1'b0, 1'b1);
    end else begin
      answer.header =
          rsp_message(SNP_RESP, snpid, core, new_state, 1'b0, 1'b0, old_state != CORE_I);
    end
    snooping[core][line] = snpid;
    answers.push_back(answer);
  endfunction

  function automatic void release_answer(answer_t answer);
    queue_rsp(answer.header, -1, answer.core, answer.line);
    if (answer.has_data) queue_line(answer.snpid, 1'b0, answer.data, answer.poisoned_beats, -1, -1);
    if (answer.forward) begin
      forwards.push_back(answer.item);
      forwards_sent++;
    end
    if (answer.again) begin
      loop_left[answer.core]--;
      store(answer.core, answer.line);
    end
  endfunction

  // request issue
  function automatic bit can_issue(int core);
    return req_credits > 0 && free_ids.size() > 0 && outstanding[core] < per_core_limit;
  endfunction

  function automatic void issue(int core, bit [LINE_W-1:0] line, int op, int waiting,
                                output bit [`KMR_CREQ_W-1:0] msg);
    int reqid = free_ids.pop_front();
    requests[reqid] = '{
        valid: 1'b1,
        answered: 1'b0,
        completed: 1'b0,
        stalled: 1'b0,
        core: core,
        line: line,
        op: op,
        waiting: waiting,
        beats: 2'b00,
        data: '0,
        poison: 1'b0,
        error: 1'b0,
        state: CORE_I,
        messages_left: 0,
        issued: cycle
    };
    msg = '0;
    msg[`KMR_CREQ_LINE] = line;
    msg[`KMR_CREQ_REQID] = reqid[`KMR_REQID_W-1:0];
    msg[`KMR_CREQ_CORE] = core[`KMR_CORE_W-1:0];
    msg[`KMR_CREQ_OP] = op[`KMR_CREQ_OP_W-1:0];
    req_credits--;
    requests_sent[op]++;
    outstanding[core]++;
    pending[core][line] = reqid;
    if ((op == READ_SHARED || op == READ_UNIQUE) && tracked(core))
      check(kmr_ref_request(SOCKET, CLUSTER, core, longint'(line)));
    if (verbose)
      $display(
          "%0d: %0d.%0d.%0d request %0d id %0d %h", cycle, SOCKET, CLUSTER, core, op, reqid, line
      );
  endfunction

  // The head operation of a core either completes at once, issues one request, or waits for its line.
  function automatic bit step_core(int core, bit request_free, output bit sent,
                                   output bit [`KMR_CREQ_W-1:0] msg);
    operation_t operation = operations[core][0];
    bit [LINE_W-1:0] line = operation.line;
    int state = state_of(core, line);
    sent = 1'b0;
    msg  = '0;
    if (pending[core].exists(line)) return 1'b0;
    case (operation.kind)
      OP_LOAD:
      if (state != CORE_I) begin
        load_hits++;
        do_load(core, line);
      end else begin
        if (!request_free || !can_issue(core)) return 1'b0;
        issue(core, line, READ_SHARED, OP_LOAD, msg);
        sent = 1'b1;
      end
      OP_STORE:
      if (state >= CORE_E) begin
        store_hits++;
        do_store(core, line);
      end else begin
        if (!request_free || !can_issue(core)) return 1'b0;
        issue(core, line, READ_UNIQUE, OP_STORE, msg);
        sent = 1'b1;
      end

      // ownership without a store, and the value read on the fill
      OP_OWN:
      if (state >= CORE_E) begin
        load_hits++;
        do_load(core, line);
      end else begin
        if (!request_free || !can_issue(core)) return 1'b0;
        issue(core, line, READ_UNIQUE, OP_LOAD, msg);
        sent = 1'b1;
      end
      default:
      if (state == CORE_M || (state != CORE_I && !no_evicts)) begin
        if (!request_free || !can_issue(core)) return 1'b0;
        evicts++;
        issue(core, line, state == CORE_M ? WRITE_BACK : EVICT, OP_NONE, msg);
        sent = 1'b1;

        // a clean line is gone from the cycle its Evict is sent
        if (state != CORE_M) begin
          if (tracked(core)) check(kmr_ref_evict(SOCKET, CLUSTER, core, longint'(line)));
          cache[core].delete(line);
        end
      end else if (releasing(core, line)) begin
        ask_again(core);
      end
    endcase
    void'(operations[core].pop_front());
    return 1'b1;
  endfunction

  function automatic void generate_random(int core);
    operation_t operation;
    int pick;
    if (random_left[core] == 0 || operations[core].size() != 0 || pool.size() == 0) return;
    if ($urandom_range(99) >= issue_percent) return;
    random_left[core]--;
    if (cache[core].num() >= capacity && !no_evicts) begin
      int skip = $urandom_range(cache[core].num() - 1);
      bit [LINE_W-1:0] line;
      void'(cache[core].first(line));
      for (int index = 0; index < skip; index++) void'(cache[core].next(line));
      operation.kind = OP_EVICT;
      operation.line = line;
    end else begin
      pick = $urandom_range(99);
      operation.kind = pick < load_percent ? OP_LOAD : pick < load_percent + store_percent ? OP_STORE : OP_EVICT;
      operation.line = pool[$urandom_range(pool.size()-1)];
    end
    operations[core].push_back(operation);
  endfunction

  // stalled requests may have been ended by the bridge and their credits returned
  function automatic int requests_in_flight();
    int count = 0;
    for (int id = 0; id < IDS; id++) count += int'(requests[id].valid && !requests[id].stalled);
    return count;
  endfunction

  // reset
  function automatic void clear();
    for (int core = 0; core < CORES; core++) begin
      cache[core].delete();
      pending[core].delete();
      snooping[core].delete();
      operations[core].delete();
      outstanding[core] = 0;
      random_left[core] = 0;
      loop_left[core]   = 0;
      release_on[core]  = 1'b0;
    end
    chain_on = 1'b0;
    free_ids.delete();
    for (int id = 0; id < IDS; id++) begin
      requests[id].valid   = 1'b0;
      requests[id].stalled = 1'b0;
      free_ids.push_back(id);
    end
    answers.delete();
    forwards.delete();
    rsp_queue.delete();
    dat_queue.delete();
    for (int channel = 0; channel < 3; channel++) extra_credits[channel] = 0;
    req_credits = 0;
    rsp_credits = 0;
    dat_credits = 0;
    for (int channel = 0; channel < 3; channel++) begin
      if (down_credits[channel] < 1 || down_credits[channel] > DOWN_CREDITS_MAX)
        protocol_error($sformatf(
                       "down channel %0d set to %0d credits", channel, down_credits[channel]));
      down_owed[channel]   = down_credits[channel];
      down_window[channel] = 0;
    end
    next_core = 0;
  endfunction

  initial begin
    cycle = 0;
    credit_start = 0;

    // analysis only: clean lines are never given up, so no Evict is sent and the hot pool bounds
    // the cache instead of the capacity
    no_evicts = $test$plusargs("no_evicts");
    for (int core = 0; core < CORES; core++) begin
      stall_snoops[core] = 1'b0;
      stall_compack[core] = 1'b0;
      stall_wbdata[core] = 1'b0;
      excluded[core] = 1'b0;
      hold_beats[core] = 1'b0;
    end
    clear();
  end

  // one cycle of the cluster
  always @(posedge clk) begin
    bit [`KMR_CREQ_W-1:0] req_msg;
    bit req_send;
    bit [2:0] credit_pulse;
    bit [`KMR_CREQ_W-1:0] core_msg;
    bit core_sent;
    int core;
    int pick;
    int ready[$];
    outgoing_t item;
    forward_t forwarded;

    cycle++;
    req_send = 1'b0;
    req_msg = '0;
    credit_pulse = '0;

    if (rst) begin
      clear();
      credit_start = cycle + longint'(credit_start_delay);
      m_rsp_msg <= '0;
      m_dat_msg <= '0;
    end else begin

      // credits from the bridge
      if (m_req_credit) req_credits++;
      if (m_rsp_credit) rsp_credits++;
      if (m_dat_credit) dat_credits++;
      if (rsp_credits > `KMR_CL_RSP_CREDITS)
        protocol_error("RSP up credits exceed the initial count");
      if (dat_credits > `KMR_CL_DAT_CREDITS)
        protocol_error("DAT up credits exceed the initial count");

      // messages from the bridge
      if (s_snp_valid) begin
        if (down_window[CH_SNP] == 0) protocol_error("snoop without a credit");
        down_window[CH_SNP]--;
        snoop(s_snp_msg);
      end
      if (s_rsp_valid) begin
        if (down_window[CH_RSP] == 0) protocol_error("RSP down message without a credit");
        down_window[CH_RSP]--;
        down_owed[CH_RSP]++;
        completion(s_rsp_msg);
      end
      if (s_dat_valid) begin
        if (down_window[CH_DAT] == 0) protocol_error("DAT down beat without a credit");
        down_window[CH_DAT]--;
        down_owed[CH_DAT]++;
        fill_beat(s_dat_msg);
      end

      // an Evict's credit may come back in the cycle of its Comp
      if (req_credits + requests_in_flight() > `KMR_CL_REQ_CREDITS)
        protocol_error($sformatf("REQ credits exceed %0d", `KMR_CL_REQ_CREDITS));

      // snoop answers after the core's reaction time, then forwards inside the cluster
      while (answers.size() != 0 && answers[0].due <= cycle) begin
        release_answer(answers.pop_front());
        down_owed[CH_SNP]++;
      end
      while (forwards.size() != 0 && forwards[0].due <= cycle) begin
        forwarded = forwards.pop_front();
        if (!requests[forwarded.reqid].valid || requests[forwarded.reqid].completed)
          protocol_error($sformatf(
                         "forward to request %0d, which is no longer waiting", forwarded.reqid));
        fill(forwarded.reqid, forwarded.state, forwarded.data, {2{forwarded.poison}}, 1'b0, 1'b1);
      end

      // core operations, at most one request per cycle
      for (int step = 0; step < CORES; step++) begin
        core = (next_core + step) % CORES;
        if (excluded[core]) continue;
        generate_random(core);
        if (operations[core].size() == 0) continue;
        void'(step_core(core, !req_send, core_sent, core_msg));
        if (core_sent) begin
          req_send = 1'b1;
          req_msg  = core_msg;
        end
      end
      next_core = (next_core + 1) % CORES;

      // next store of the chain
      if (chain_on && chain_due >= 0 && cycle >= chain_due) begin
        chain_core = (chain_core + 1) % CORES;
        chain_due  = -1;
        store(chain_core, chain_line);
      end

      // completion bound
      if (latency_limit > 0) begin
        for (int id = 0; id < IDS; id++) begin
          if (requests[id].valid && !requests[id].completed && !excluded[requests[id].core] &&
              cycle - requests[id].issued > longint'(latency_limit))
            protocol_error($sformatf(
                           "request %0d (opcode %0d, core %0d, line %h) without completion for %0d cycles",
                           id,
                           requests[id].op,
                           requests[id].core,
                           requests[id].line,
                           cycle - requests[id].issued
                           ));
        end
      end

      // returned credits, one per channel and cycle
      if (cycle >= credit_start)
        for (int channel = 0; channel < 3; channel++) begin
          if (down_owed[channel] == 0) continue;
          if (channel == CH_SNP && snoop_credit_hold) continue;
          if (down_credit_skip_percent > 0 && $urandom_range(99) < down_credit_skip_percent)
            continue;
          down_owed[channel]--;
          down_window[channel]++;
          credit_pulse[channel] = 1'b1;
        end

      // surplus credits, which the bridge must ignore
      for (int channel = 0; channel < 3; channel++)
      if (!credit_pulse[channel] && extra_credits[channel] > 0) begin
        extra_credits[channel]--;
        credit_pulse[channel] = 1'b1;
      end
    end

    // drive the port
    m_req_valid <= req_send;
    m_req_msg   <= req_msg;
    m_rsp_valid <= 1'b0;
    m_dat_valid <= 1'b0;
    pick = -1;
    foreach (rsp_queue[index]) if (pick < 0 && rsp_queue[index].due <= cycle) pick = index;
    if (!rst && pick >= 0 && rsp_credits > 0) begin
      item = rsp_queue[pick];
      rsp_queue.delete(pick);
      rsp_credits--;
      m_rsp_valid <= 1'b1;
      m_rsp_msg   <= item.msg[`KMR_CRSPU_W-1:0];
      if (item.core >= 0) snooping[item.core].delete(item.line);
      message_sent(item.reqid);
    end
    ready.delete();
    foreach (dat_queue[index])
    if (!beat_held(dat_queue[index]) && dat_queue[index].due <= cycle) ready.push_back(index);
    if (!rst && ready.size() != 0 && dat_credits > 0) begin
      pick = dat_shuffle_window > 1 ? $urandom_range(dat_shuffle_window - 1) : 0;
      if (pick >= ready.size()) pick = ready.size() - 1;
      item = dat_queue[ready[pick]];
      dat_queue.delete(ready[pick]);
      dat_credits--;
      m_dat_valid <= 1'b1;
      m_dat_msg   <= item.msg;
      message_sent(item.reqid);
    end
    s_snp_credit <= credit_pulse[CH_SNP];
    s_rsp_credit <= credit_pulse[CH_RSP];
    s_dat_credit <= credit_pulse[CH_DAT];
  end

endmodule
