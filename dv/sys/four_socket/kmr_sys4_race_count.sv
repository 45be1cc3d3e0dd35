`include "kmr_defs.vh"

// A race class is hit when two of its windows are open on one line of one socket. Link messages
// count from their first transmission, and the counts measure the stimulus only.
module kmr_sys4_race_count
  import kmr_sys_pkg::*;
  import kmr_link_pkg::*;
  import kmr_ref_pkg::*;
#(
    parameter int SOCKETS = 4,
    parameter int PAIRS   = 6
) (
    input logic                                          clk,
    input logic [SOCKETS-1:0]                            rst,
    input logic [SOCKETS-1:0][             CLUSTERS-1:0] req_valid,
    input logic [SOCKETS-1:0][ CLUSTERS*`KMR_CREQ_W-1:0] req_msg,
    input logic [SOCKETS-1:0][             CLUSTERS-1:0] snp_valid,
    input logic [SOCKETS-1:0][ CLUSTERS*`KMR_CSNP_W-1:0] snp_msg,
    input logic [SOCKETS-1:0][             CLUSTERS-1:0] rspu_valid,
    input logic [SOCKETS-1:0][CLUSTERS*`KMR_CRSPU_W-1:0] rspu_msg,
    input logic [SOCKETS-1:0][             CLUSTERS-1:0] rspd_valid,
    input logic [SOCKETS-1:0][CLUSTERS*`KMR_CRSPD_W-1:0] rspd_msg,
    input logic [SOCKETS-1:0][             CLUSTERS-1:0] datd_valid,
    input logic [SOCKETS-1:0][CLUSTERS*`KMR_CDATD_W-1:0] datd_msg,
    input logic [SOCKETS-1:0][                PORTS-1:0] aw_valid,
    input logic [SOCKETS-1:0][                PORTS-1:0] aw_ready,
    input logic [SOCKETS-1:0][PORTS*`KMR_AXI_ADDR_W-1:0] aw_addr,
    input logic [SOCKETS-1:0][                PORTS-1:0] ar_valid,
    input logic [SOCKETS-1:0][                PORTS-1:0] ar_ready,
    input logic [SOCKETS-1:0][PORTS*`KMR_AXI_ADDR_W-1:0] ar_addr,
    input logic [  PAIRS-1:0]                            a_tx_valid,
    input logic [  PAIRS-1:0][          `KMR_FLIT_W-1:0] a_tx_flit,
    input logic [  PAIRS-1:0]                            b_tx_valid,
    input logic [  PAIRS-1:0][          `KMR_FLIT_W-1:0] b_tx_flit
);

  // race classes, in the order of the test plan
  localparam int RC_FORWARD = 0;
  localparam int RC_CROSS_CLUSTER = 1;
  localparam int RC_WRITEBACK = 2;
  localparam int RC_EVICT = 3;
  localparam int RC_UPGRADE = 4;
  localparam int RC_SF_EVICT = 5;
  localparam int RC_DIR_EVICT = 6;
  localparam int RC_BEHIND_WB = 7;
  localparam int RC_PASSING = 8;
  localparam int CLASSES_RACE = 9;

  // window kinds, each open per socket and line
  localparam int W_READ = 0;
  localparam int W_UNIQUE = 1;
  localparam int W_UPGRADE = 2;
  localparam int W_FORWARD = 3;
  localparam int W_CROSS = 4;
  localparam int W_WB_BEFORE = 5;
  localparam int W_WB_BETWEEN = 6;
  localparam int W_SOCKET_WB = 7;
  localparam int W_HOME = 8;
  localparam int W_HOME_INV = 9;
  localparam int W_SF_EVICT = 10;
  localparam int W_REMOTE_READ = 11;

  // snoop ids name the LTT entry, request entries first, then snoop and eviction entries
  localparam int SNOOP_ENTRY_LO = `KMR_LTT_REQ_ENTRIES;
  localparam int EVICTION_ENTRY_LO = `KMR_LTT_REQ_ENTRIES + `KMR_LTT_SNP_ENTRIES;
  localparam int TAGS = 256;
  localparam int IDS = 1 << `KMR_REQID_W;
  localparam longint EVICT_NEAR = 64;
  localparam longint WRITE_NEAR = 256;

  typedef struct {
    bit valid;
    line_t line;
    int op;
    int core;
    bit upgrade;
    bit forwarded;
    bit wb_go;
  } request_t;

  typedef struct {
    line_t line;
    int home;
    bit unique_read;
  } link_read_t;

  typedef struct {
    line_t line;
    bit invalidating;
  } link_snoop_t;

  longint hits[CLASSES_RACE];
  longint writeback_before;
  longint writeback_between;
  longint writeback_after;
  longint sf_evict_request;
  longint sf_evict_snoop;
  longint sf_evict_busy;
  longint behind_request;
  longint behind_read_after_write;
  longint passing_chained;
  longint same_set_pairs;
  longint sf_evictions;
  longint dir_evictions;

  request_t requests[SOCKETS][CLUSTERS][IDS];
  int open_windows[longint];
  link_read_t link_reads[int];
  link_snoop_t link_snoops[int];
  line_t link_writebacks[int];
  int eviction_answers[int];
  line_t eviction_lines[int];
  longint last_evict[longint];
  int last_evicter[longint];
  longint last_write[longint];
  int next_new[PAIRS][2];
  line_t recent_lines[SOCKETS][$];
  longint recent_cycles[SOCKETS][$];
  logic [SOCKETS-1:0] rst_seen;

  function automatic longint cycle_now();
    return longint'(($time + 1) / 2);
  endfunction

  function automatic string class_title(int index);
    case (index)
      RC_FORWARD: return "forward in flight vs home invalidation";
      RC_CROSS_CLUSTER: return "cross-cluster read vs home snoop";
      RC_WRITEBACK: return "dirty WriteBack vs home snoop";
      RC_EVICT: return "Evict of the last copy vs another socket's read";
      RC_UPGRADE: return "upgrade from S vs home invalidation";
      RC_SF_EVICT: return "snoop filter eviction vs forward, WriteBack or request";
      RC_DIR_EVICT: return "directory eviction vs outstanding request";
      RC_BEHIND_WB: return "request behind a socket WriteBack, read after write";
      default: return "snoop passing chained requests, same-set requests";
    endcase
  endfunction

  function automatic longint window_key(int kind, int s, line_t line);
    return (longint'(kind) << 44) | (longint'(s) << 40) | longint'(line);
  endfunction

  function automatic int open_of(int kind, int s, line_t line);
    longint key = window_key(kind, s, line);
    return open_windows.exists(key) ? open_windows[key] : 0;
  endfunction

  function automatic void open_window(int kind, int s, line_t line);
    longint key = window_key(kind, s, line);
    open_windows[key] = open_of(kind, s, line) + 1;
  endfunction

  function automatic void close_window(int kind, int s, line_t line);
    longint key = window_key(kind, s, line);
    if (!open_windows.exists(key)) return;
    if (open_windows[key] <= 1) open_windows.delete(key);
    else open_windows[key]--;
  endfunction

  function automatic longint line_key(int s, line_t line);
    return (longint'(s) << 40) | longint'(line);
  endfunction

  covergroup race_class_cg with function sample (int index);
    coverpoint index {
      bins forward = {RC_FORWARD};
      bins cross_cluster = {RC_CROSS_CLUSTER};
      bins writeback = {RC_WRITEBACK};
      bins evict = {RC_EVICT};
      bins upgrade = {RC_UPGRADE};
      bins sf_evict = {RC_SF_EVICT};
      bins dir_evict = {RC_DIR_EVICT};
      bins behind_writeback = {RC_BEHIND_WB};
      bins passing = {RC_PASSING};
    }
  endgroup

  race_class_cg race_classes = new;

  function automatic void hit(int index);
    hits[index]++;
    race_classes.sample(index);
  endfunction

  // a snoop of a home reaches socket s, or a read of another socket reaches s as home
  function automatic void home_arrives(int s, line_t line, bit invalidating);
    if (open_of(W_FORWARD, s, line) > 0) hit(RC_FORWARD);
    if (open_of(W_CROSS, s, line) > 0) hit(RC_CROSS_CLUSTER);
    if (open_of(W_WB_BEFORE, s, line) > 0) begin
      hit(RC_WRITEBACK);
      writeback_before++;
    end
    if (open_of(W_WB_BETWEEN, s, line) > 0) begin
      hit(RC_WRITEBACK);
      writeback_between++;
    end
    if (open_of(W_SOCKET_WB, s, line) > 0) begin
      hit(RC_WRITEBACK);
      writeback_after++;
    end
    if (invalidating && open_of(W_UPGRADE, s, line) > 0) hit(RC_UPGRADE);
    if (open_of(W_SF_EVICT, s, line) > 0) begin
      hit(RC_SF_EVICT);
      sf_evict_snoop++;
    end
    if (open_of(W_READ, s, line) >= 2) begin
      hit(RC_PASSING);
      passing_chained++;
    end
    open_window(W_HOME, s, line);
    if (invalidating) open_window(W_HOME_INV, s, line);
  endfunction

  function automatic void home_leaves(int s, line_t line, bit invalidating);
    close_window(W_HOME, s, line);
    if (invalidating) close_window(W_HOME_INV, s, line);
  endfunction

  // cluster port events
  function automatic void on_request(int s, int c, logic [`KMR_CREQ_W-1:0] msg);
    int id = int'(msg[`KMR_CREQ_REQID]);
    line_t line = msg[`KMR_CREQ_LINE];
    int op = int'(msg[`KMR_CREQ_OP]);
    int core = int'(msg[`KMR_CREQ_CORE]);
    request_t entry = '{
        valid: 1'b1,
        line: line,
        op: op,
        core: core,
        upgrade: 1'b0,
        forwarded: 1'b0,
        wb_go: 1'b0
    };

    // two requests of one socket for different lines of one snoop filter set and slice
    while (recent_cycles[s].size() != 0 && cycle_now() - recent_cycles[s][0] > 1) begin
      void'(recent_cycles[s].pop_front());
      void'(recent_lines[s].pop_front());
    end
    foreach (recent_lines[s][i])
    if (recent_lines[s][i] != line && slice_of(
            recent_lines[s][i]
        ) == slice_of(
            line
        ) && sf_set_of(
            recent_lines[s][i]
        ) == sf_set_of(
            line
        )) begin
      hit(RC_PASSING);
      same_set_pairs++;
    end
    recent_lines[s].push_back(line);
    recent_cycles[s].push_back(cycle_now());

    if (op == OP_READ_SHARED || op == OP_READ_UNIQUE) begin
      if (open_of(W_SF_EVICT, s, line) > 0) begin
        hit(RC_SF_EVICT);
        sf_evict_request++;
      end
      if (open_of(W_SOCKET_WB, s, line) > 0) begin
        hit(RC_BEHIND_WB);
        behind_request++;
      end
      open_window(W_READ, s, line);
    end
    if (op == OP_READ_UNIQUE) begin
      open_window(W_UNIQUE, s, line);
      if (kmr_ref_core_state(s, c, core, longint'(line)) == CORE_S) begin
        entry.upgrade = 1'b1;
        if (open_of(W_HOME_INV, s, line) > 0) hit(RC_UPGRADE);
        open_window(W_UPGRADE, s, line);
      end
    end
    if (op == OP_WRITE_BACK) begin
      if (open_of(W_HOME, s, line) > 0) begin
        hit(RC_WRITEBACK);
        writeback_before++;
      end
      open_window(W_WB_BEFORE, s, line);
    end
    requests[s][c][id] = entry;
  endfunction

  function automatic void end_request(int s, int c, int id);
    request_t entry = requests[s][c][id];
    if (!entry.valid) return;
    if (entry.op == OP_READ_SHARED || entry.op == OP_READ_UNIQUE)
      close_window(W_READ, s, entry.line);
    if (entry.op == OP_READ_UNIQUE) close_window(W_UNIQUE, s, entry.line);
    if (entry.upgrade) close_window(W_UPGRADE, s, entry.line);
    if (entry.forwarded) close_window(W_FORWARD, s, entry.line);
    if (entry.op == OP_WRITE_BACK)
      close_window(entry.wb_go ? W_WB_BETWEEN : W_WB_BEFORE, s, entry.line);
    requests[s][c][id].valid = 1'b0;
  endfunction

  function automatic void on_snoop(int s, int c, logic [`KMR_CSNP_W-1:0] msg);
    line_t line = msg[`KMR_CSNP_LINE];
    int op = int'(msg[`KMR_CSNP_OP]);
    int snoop_id = int'(msg[`KMR_CSNP_SNPID]);
    int entry = snoop_id % 128;
    int id = int'(msg[`KMR_CSNP_REQID]);
    int key = s * 512 + snoop_id;

    if (op == OP_SNP_FWD_SHARED || op == OP_SNP_FWD_UNIQUE) begin
      if (requests[s][c][id].valid && requests[s][c][id].line == line &&
          !requests[s][c][id].forwarded) begin
        requests[s][c][id].forwarded = 1'b1;
        if (open_of(W_HOME, s, line) > 0) hit(RC_FORWARD);
        if (open_of(W_SF_EVICT, s, line) > 0) begin
          hit(RC_SF_EVICT);
          sf_evict_busy++;
        end
        open_window(W_FORWARD, s, line);
      end
    end else if ((op == OP_SNP_SHARED || op == OP_SNP_UNIQUE) && entry < SNOOP_ENTRY_LO) begin
      if (open_of(W_HOME, s, line) > 0) hit(RC_CROSS_CLUSTER);
      open_window(W_CROSS, s, line);
    end else if (op == OP_SNP_INV && entry >= EVICTION_ENTRY_LO) begin
      if (!eviction_answers.exists(key)) begin
        sf_evictions++;
        if (open_of(
                W_FORWARD, s, line
            ) > 0 || open_of(
                W_WB_BEFORE, s, line
            ) > 0 || open_of(
                W_WB_BETWEEN, s, line
            ) > 0) begin
          hit(RC_SF_EVICT);
          sf_evict_busy++;
        end
        if (open_of(W_HOME, s, line) > 0) begin
          hit(RC_SF_EVICT);
          sf_evict_snoop++;
        end
        open_window(W_SF_EVICT, s, line);
        eviction_answers[key] = 0;
        eviction_lines[key]   = line;
      end
      eviction_answers[key]++;
    end
  endfunction

  function automatic void on_response_up(int s, int c, logic [`KMR_CRSPU_W-1:0] msg);
    int op = int'(msg[`KMR_CRSPU_OP]);
    int id = int'(msg[`KMR_CRSPU_ID]);
    int key = s * 512 + id;
    if (op == OP_COMP_ACK || op == OP_WB_DATA) begin
      end_request(s, c, id % IDS);
      return;
    end
    if (!eviction_answers.exists(key)) return;
    eviction_answers[key]--;
    if (eviction_answers[key] <= 0) begin
      close_window(W_SF_EVICT, s, eviction_lines[key]);
      eviction_answers.delete(key);
      eviction_lines.delete(key);
    end
  endfunction

  function automatic void on_response_down(int s, int c, logic [`KMR_CRSPD_W-1:0] msg);
    int op = int'(msg[`KMR_CRSPD_OP]);
    int id = int'(msg[`KMR_CRSPD_REQID]);
    request_t entry = requests[s][c][id];
    if (!entry.valid) return;
    if (op == OP_WB_GO && entry.op == OP_WRITE_BACK && !entry.wb_go) begin
      close_window(W_WB_BEFORE, s, entry.line);
      if (open_of(W_HOME, s, entry.line) > 0) begin
        hit(RC_WRITEBACK);
        writeback_between++;
      end
      open_window(W_WB_BETWEEN, s, entry.line);
      requests[s][c][id].wb_go = 1'b1;
    end else if (op == OP_COMP && (entry.op == OP_EVICT || entry.op == OP_WRITE_BACK)) begin
      end_request(s, c, id);
    end
  endfunction

  function automatic void on_fill(int s, int c, logic [`KMR_CDATD_W-1:0] msg);
    int id = int'(msg[`KMR_CDATD_REQID]);
    if (msg[`KMR_CDATD_BEAT] || !requests[s][c][id].valid) return;
    close_window(W_CROSS, s, requests[s][c][id].line);
  endfunction

  // memory, where a read that follows a write of its line closely had to wait for the response
  function automatic void on_memory(int s, bit write, logic [`KMR_AXI_ADDR_W-1:0] address);
    line_t  line = address[`KMR_AXI_ADDR_W-1:6];
    longint key = line_key(s, line);
    if (write) begin
      last_write[key] = cycle_now();
      return;
    end
    if (last_write.exists(key) && cycle_now() - last_write[key] <= WRITE_NEAR) begin
      hit(RC_BEHIND_WB);
      behind_read_after_write++;
    end
  endfunction

  // link messages, from socket f to socket t
  // reads of one line that a socket has open at a home
  function automatic int reads_of(int requester, int home, line_t line);
    int count = 0;
    foreach (link_reads[key])
    if (key / TAGS == requester && link_reads[key].home == home && link_reads[key].line == line)
      count++;
    return count;
  endfunction

  function automatic void on_link_message(int f, int t, lmsg_t msg);
    int op = int'(msg[`KMR_LMSG_OP]);
    line_t line = msg[`KMR_LMSG_LINE];
    int tag = int'(msg[`KMR_LMSG_TAG]);
    int source = int'(msg[`KMR_LMSG_SRC_TAG]);
    longint evict_key = line_key(t, line);
    case (op)
      LOP_RD_SHARED, LOP_RD_UNIQUE: begin
        link_read_t read = '{line: line, home: t, unique_read: op == LOP_RD_UNIQUE};
        link_reads[f*TAGS+source] = read;
        if (open_of(W_SOCKET_WB, f, line) > 0) begin
          hit(RC_BEHIND_WB);
          behind_request++;
        end
        if (last_evict.exists(
                evict_key
            ) && last_evicter[evict_key] != f && cycle_now() - last_evict[evict_key] <= EVICT_NEAR)
          hit(RC_EVICT);
        open_window(W_REMOTE_READ, t, line);
        home_arrives(t, line, op == LOP_RD_UNIQUE);
      end
      LOP_WRITE_BACK: begin
        link_writebacks[f*TAGS+source] = line;
        if (open_of(W_HOME, f, line) > 0) begin
          hit(RC_WRITEBACK);
          writeback_after++;
        end
        open_window(W_SOCKET_WB, f, line);
      end
      LOP_EVICT: begin
        if (open_of(W_REMOTE_READ, t, line) > 0 || open_of(W_HOME, f, line) > 0) hit(RC_EVICT);
        last_evict[evict_key]   = cycle_now();
        last_evicter[evict_key] = f;
      end
      LOP_SNP_SHARED, LOP_SNP_UNIQUE, LOP_SNP_INV: begin
        link_snoop_t snoop = '{line: line, invalidating: op != LOP_SNP_SHARED};
        link_snoops[(f*TAGS+source)*4+t] = snoop;

        // A SnpInv that no request of the line at the home explains is a directory eviction, and so
        // is one sent to a socket whose own read of the line is the only one open at the home.
        if (op == LOP_SNP_INV && open_of(
                W_REMOTE_READ, f, line
            ) == 0 && open_of(
                W_READ, f, line
            ) == 0 && open_of(
                W_READ, t, line
            ) > 0)
          hit(RC_DIR_EVICT);
        if (op == LOP_SNP_INV && open_of(W_REMOTE_READ, f, line) == 1 && open_of(W_READ, f, line) == 0 &&
            reads_of(t, f, line) == 1)
          hit(RC_DIR_EVICT);
        if (op == LOP_SNP_INV && open_of(W_REMOTE_READ, f, line) == 0 && open_of(W_READ, f, line) == 0)
          dir_evictions++;
        home_arrives(t, line, snoop.invalidating);
      end
      LOP_SNP_RESP: begin
        snoop_answered(f, t, tag);
      end
      default: ;
    endcase
  endfunction

  // a SnpResp or SnpRespData from socket f to the home t closes the home's snoop of that socket
  function automatic void snoop_answered(int f, int t, int tag);
    int key = (t * TAGS + tag) * 4 + f;
    if (link_snoops.exists(key)) begin
      home_leaves(f, link_snoops[key].line, link_snoops[key].invalidating);
      link_snoops.delete(key);
    end
  endfunction

  function automatic void on_link_data(int f, int t, ldat_hdr_t header);
    int op = int'(header[`KMR_LDAT_OP]);
    int tag = int'(header[`KMR_LDAT_TAG]);
    int source = int'(header[`KMR_LDAT_SRC_TAG]);
    int key;
    if (header[`KMR_LDAT_BEAT]) return;
    case (op)
      LOP_DATA: begin
        key = t * TAGS + tag;
        if (link_reads.exists(key)) begin
          close_window(W_REMOTE_READ, f, link_reads[key].line);
          home_leaves(f, link_reads[key].line, link_reads[key].unique_read);
          link_reads.delete(key);
        end
      end
      LOP_SNP_RESP_DATA: begin
        snoop_answered(f, t, tag);
      end
      LOP_WB_DATA: begin
        key = f * TAGS + source;
        if (link_writebacks.exists(key)) begin
          close_window(W_SOCKET_WB, f, link_writebacks[key]);
          link_writebacks.delete(key);
        end
      end
      default: ;
    endcase
  endfunction

  function automatic int pair_socket(int p, int d);
    int a_socket = p < 4 ? p : p - 4;
    int b_socket = p < 4 ? (p + 1) % 4 : p - 2;
    return d == 0 ? a_socket : b_socket;
  endfunction

  function automatic void on_flit(int p, int d, flit_t flit);
    bit [`KMR_SLOT_W-1:0] slot;
    int kind = int'(flit[`KMR_FLIT_TYPE]);
    int f = pair_socket(p, d);
    int t = pair_socket(p, 1 - d);
    if (kind == int'(`KMR_FLIT_INIT) || kind == int'(`KMR_FLIT_INIT_ACK)) begin
      next_new[p][d] = 0;
      return;
    end
    if (!flit_sequenced(flit) || int'(flit[`KMR_FLIT_SEQ]) != next_new[p][d]) return;
    next_new[p][d] = (next_new[p][d] + 1) % `KMR_REPLAY_DEPTH;
    for (int index = 0; index < flit_slots(flit); index++) begin
      slot = flit_slot(flit, index);
      if (slot[`KMR_SLOT_VALID]) on_link_message(f, t, slot[`KMR_SLOT_MSG]);
    end
    if (kind == int'(`KMR_FLIT_DATA)) on_link_data(f, t, flit_dat_hdr(flit));
  endfunction

  // everything of a socket that a reset of it ends
  function automatic void forget_socket(int s);
    longint keys[$];
    for (int c = 0; c < CLUSTERS; c++)
    for (int id = 0; id < IDS; id++) requests[s][c][id].valid = 1'b0;
    foreach (open_windows[key]) if (((key >> 40) & 3) == longint'(s)) keys.push_back(key);
    foreach (keys[i]) open_windows.delete(keys[i]);
    recent_lines[s].delete();
    recent_cycles[s].delete();
  endfunction

  function automatic longint hits_of(int index);
    return hits[index];
  endfunction

  // back-invalidations of snoop filter victims, and home SnpInv messages that no read explains
  function automatic longint evictions_of(bit directory);
    return directory ? dir_evictions : sf_evictions;
  endfunction

  function automatic void report();
    for (int index = 0; index < CLASSES_RACE; index++)
    $display("RACE CLASS %0d (%s): %0d", index + 1, class_title(index), hits[index]);
    $display(
        "RACE CLASS detail: WriteBack before WbGo %0d, between WbGo and WbData %0d, socket WriteBack %0d; snoop filter eviction against a request %0d, a home snoop %0d, a busy line %0d; request behind a socket WriteBack %0d, memory read after a write %0d; snoop passing chained requests %0d, same-set requests %0d",
        writeback_before, writeback_between, writeback_after, sf_evict_request, sf_evict_snoop,
        sf_evict_busy, behind_request, behind_read_after_write, passing_chained, same_set_pairs);
    $display("EVICTIONS snoop filter victims %0d, directory back-invalidation snoops %0d",
             sf_evictions, dir_evictions);
  endfunction

  initial begin
    for (int index = 0; index < CLASSES_RACE; index++) hits[index] = 0;
    writeback_before = 0;
    writeback_between = 0;
    writeback_after = 0;
    sf_evict_request = 0;
    sf_evict_snoop = 0;
    sf_evict_busy = 0;
    behind_request = 0;
    behind_read_after_write = 0;
    passing_chained = 0;
    same_set_pairs = 0;
    sf_evictions = 0;
    dir_evictions = 0;
    rst_seen = '0;
    foreach (requests[s, c, id]) requests[s][c][id].valid = 1'b0;
    foreach (next_new[p, d]) next_new[p][d] = 0;
  end

  final report();

  always @(posedge clk) begin
    for (int s = 0; s < SOCKETS; s++) begin
      if (rst[s] === 1'b1) begin
        if (!rst_seen[s]) forget_socket(s);
        rst_seen[s] = 1'b1;
        continue;
      end
      rst_seen[s] = 1'b0;
      for (int c = 0; c < CLUSTERS; c++) begin
        if (req_valid[s][c] === 1'b1) on_request(s, c, req_msg[s][c*`KMR_CREQ_W+:`KMR_CREQ_W]);
        if (snp_valid[s][c] === 1'b1) on_snoop(s, c, snp_msg[s][c*`KMR_CSNP_W+:`KMR_CSNP_W]);
        if (rspu_valid[s][c] === 1'b1)
          on_response_up(s, c, rspu_msg[s][c*`KMR_CRSPU_W+:`KMR_CRSPU_W]);
        if (rspd_valid[s][c] === 1'b1)
          on_response_down(s, c, rspd_msg[s][c*`KMR_CRSPD_W+:`KMR_CRSPD_W]);
        if (datd_valid[s][c] === 1'b1) on_fill(s, c, datd_msg[s][c*`KMR_CDATD_W+:`KMR_CDATD_W]);
      end
      for (int q = 0; q < PORTS; q++) begin
        if (aw_valid[s][q] === 1'b1 && aw_ready[s][q] === 1'b1)
          on_memory(s, 1'b1, aw_addr[s][q*`KMR_AXI_ADDR_W+:`KMR_AXI_ADDR_W]);
        if (ar_valid[s][q] === 1'b1 && ar_ready[s][q] === 1'b1)
          on_memory(s, 1'b0, ar_addr[s][q*`KMR_AXI_ADDR_W+:`KMR_AXI_ADDR_W]);
      end
    end
    for (int p = 0; p < PAIRS; p++) begin
      if (a_tx_valid[p] === 1'b1) on_flit(p, 0, a_tx_flit[p]);
      if (b_tx_valid[p] === 1'b1) on_flit(p, 1, b_tx_flit[p]);
    end
  end

endmodule
