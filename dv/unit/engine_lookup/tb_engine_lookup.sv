`include "kmr_defs.vh"

module tb_engine_lookup;

  localparam int SLICE = 2;
  localparam int CLUSTERS = `KMR_CLUSTERS;
  localparam int WAYS = `KMR_SF_WAYS;
  localparam int WAY_W = `KMR_SF_WAY_W;
  localparam int DATA_W = `KMR_SF_DATA_W;
  localparam int ENTRY_W = `KMR_SF_ENTRY_W;
  localparam int SETS = `KMR_SF_SLICE_SETS;
  localparam int SET_W = `KMR_SF_SET_W;
  localparam int BANKS = `KMR_SF_BANKS;
  localparam int ENTRIES = `KMR_LTT_ENTRIES;
  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int LINE_W = `KMR_LINE_W;
  localparam int CORES = `KMR_CORES;
  localparam int REQ_FIRST = 0;
  localparam int SNP_FIRST = `KMR_LTT_REQ_ENTRIES;
  localparam int EVICT_FIRST = `KMR_LTT_REQ_ENTRIES + `KMR_LTT_SNP_ENTRIES;
  localparam int SWEEP = SETS / BANKS;
  localparam longint WATCHDOG_CYCLES = 3000000;
  localparam int SCRUB_TEST_INTERVAL = 4;

  localparam int KIND_SNOOP = 0;
  localparam int KIND_REQUEST = 1;
  localparam int KIND_SCRUB = 2;
  localparam int KIND_WALK = 3;
  localparam int SOCKET = 1;

  localparam int ERR_NONE = 0;
  localparam int ERR_CE = 1;
  localparam int ERR_UE = 2;

  // order of model items that become visible to the same forward-stage cycle
  localparam int ORDER_INJECT = 0;
  localparam int ORDER_EVENT = 1;
  localparam int ORDER_DIRECT = 2;
  localparam int ORDER_BUILD = 3;

  typedef logic [DATA_W-1:0] entry_t;
  typedef logic [LINE_W-1:0] line_t;

  // dut
  logic clk;
  logic rst;
  logic [23:0] cfg_scrub_interval;
  logic init_done;
  logic snp_valid;
  logic snp_ready;
  line_t snp_line;
  logic [INDEX_W-1:0] snp_index;
  logic req_valid;
  logic req_ready;
  line_t req_line;
  logic [INDEX_W-1:0] req_index;
  logic req_insert;
  logic dir_scrub_valid;
  logic [`KMR_DIR_SET_W-1:0] dir_scrub_set;
  logic remove_valid;
  logic [INDEX_W-1:0] remove_index;
  logic wake_valid;
  logic [INDEX_W-1:0] wake_index;
  logic busy_query_valid;
  logic [SET_W-1:0] busy_query_set;
  logic [CLUSTERS*WAYS-1:0] busy_ways;
  logic rec_valid;
  logic [1:0] rec_kind;
  logic [INDEX_W-1:0] rec_index;
  line_t rec_line;
  logic [SET_W-1:0] rec_set;
  logic rec_cam_hit;
  logic [INDEX_W-1:0] rec_cam_pred;
  logic [CLUSTERS-1:0] rec_hit;
  logic [CLUSTERS*WAY_W-1:0] rec_hit_way;
  logic [CLUSTERS*CORES-1:0] rec_presence;
  logic [CLUSTERS*2-1:0] rec_state;
  logic [CLUSTERS-1:0] rec_bcast_valid;
  logic [CLUSTERS*WAY_W-1:0] rec_bcast_way;
  logic [CLUSTERS*8-1:0] rec_bcast_count;
  logic [CLUSTERS-1:0] rec_victim_valid;
  logic [CLUSTERS-1:0] rec_victim_free;
  logic [CLUSTERS*WAY_W-1:0] rec_victim_way;
  logic [CLUSTERS*LINE_W-1:0] rec_victim_line;
  logic [CLUSTERS*CORES-1:0] rec_victim_presence;
  logic [CLUSTERS*2-1:0] rec_victim_state;
  logic [CLUSTERS*WAYS-1:0] rec_corrected;
  logic [CLUSTERS*WAYS-1:0] rec_uncorrectable;
  logic [CLUSTERS-1:0] dec_write_valid;
  logic [CLUSTERS*WAY_W-1:0] dec_write_way;
  logic [CLUSTERS*DATA_W-1:0] dec_write_mask;
  logic [CLUSTERS*DATA_W-1:0] dec_write_value;
  logic [CLUSTERS-1:0] dec_hold_valid;
  logic [CLUSTERS*WAY_W-1:0] dec_hold_way;
  logic dec_evict_valid;
  logic [1:0] dec_evict_cluster;
  logic [INDEX_W-1:0] dec_evict_index;
  logic [CLUSTERS-1:0] dec_walk_taken;
  logic [`KMR_LINKS-1:0] link_down;
  logic upd_valid;
  logic upd_ready;
  logic [1:0] upd_cluster;
  logic [SET_W-1:0] upd_set;
  logic [WAY_W-1:0] upd_way;
  entry_t upd_mask;
  entry_t upd_value;
  logic [CLUSTERS-1:0] err_valid;
  logic [CLUSTERS*SET_W-1:0] err_set;
  logic [CLUSTERS*WAYS-1:0] err_corrected;
  logic [CLUSTERS*WAYS-1:0] err_uncorrectable;
  logic inject_arm;
  logic [1:0] inject_cluster;
  logic [5:0] inject_bit;
  logic inject_double;
  logic inject_done;

  kmr_sf_lookup dut (
      .clk(clk),
      .rst(rst),
      .slice_id(2'(SLICE)),
      .socket_id(2'(SOCKET)),
      .link_down(link_down),
      .cfg_scrub_interval(cfg_scrub_interval),
      .m_init_done(init_done),
      .s_snp_valid(snp_valid),
      .s_snp_ready(snp_ready),
      .s_snp_line(snp_line),
      .s_snp_index(snp_index),
      .s_req_valid(req_valid),
      .s_req_ready(req_ready),
      .s_req_line(req_line),
      .s_req_index(req_index),
      .s_req_insert(req_insert),
      .m_dir_scrub_valid(dir_scrub_valid),
      .m_dir_scrub_set(dir_scrub_set),
      .s_remove_valid(remove_valid),
      .s_remove_index(remove_index),
      .m_wake_valid(wake_valid),
      .m_wake_index(wake_index),
      .s_peek_valid(1'b0),
      .s_peek_index('0),
      .m_peek_valid(),
      .m_peek_index(),
      .m_busy_query_valid(busy_query_valid),
      .m_busy_query_set(busy_query_set),
      .s_busy_ways(busy_ways),
      .m_rec_valid(rec_valid),
      .m_rec_kind(rec_kind),
      .m_rec_index(rec_index),
      .m_rec_line(rec_line),
      .m_rec_set(rec_set),
      .m_rec_cam_hit(rec_cam_hit),
      .m_rec_cam_pred(rec_cam_pred),
      .m_rec_hit(rec_hit),
      .m_rec_hit_way(rec_hit_way),
      .m_rec_presence(rec_presence),
      .m_rec_state(rec_state),
      .m_rec_bcast_valid(rec_bcast_valid),
      .m_rec_bcast_way(rec_bcast_way),
      .m_rec_bcast_count(rec_bcast_count),
      .m_rec_victim_valid(rec_victim_valid),
      .m_rec_victim_free(rec_victim_free),
      .m_rec_victim_way(rec_victim_way),
      .m_rec_victim_line(rec_victim_line),
      .m_rec_victim_presence(rec_victim_presence),
      .m_rec_victim_state(rec_victim_state),
      .m_rec_corrected(rec_corrected),
      .m_rec_uncorrectable(rec_uncorrectable),
      .s_dec_write_valid(dec_write_valid),
      .s_dec_write_way(dec_write_way),
      .s_dec_write_mask(dec_write_mask),
      .s_dec_write_value(dec_write_value),
      .s_dec_hold_valid(dec_hold_valid),
      .s_dec_hold_way(dec_hold_way),
      .s_dec_evict_valid(dec_evict_valid),
      .s_dec_evict_cluster(dec_evict_cluster),
      .s_dec_evict_index(dec_evict_index),
      .s_dec_walk_taken(dec_walk_taken),
      .s_upd_valid(upd_valid),
      .s_upd_ready(upd_ready),
      .s_upd_cluster(upd_cluster),
      .s_upd_set(upd_set),
      .s_upd_way(upd_way),
      .s_upd_mask(upd_mask),
      .s_upd_value(upd_value),
      .s_wait_valid('0),
      .s_wait_set('0),
      .s_push_valid(1'b0),
      .s_push_set('0),
      .m_err_valid(err_valid),
      .m_err_set(err_set),
      .m_err_corrected(err_corrected),
      .m_err_uncorrectable(err_uncorrectable),
      .s_inject_arm(inject_arm),
      .s_inject_cluster(inject_cluster),
      .s_inject_bit(inject_bit),
      .s_inject_double(inject_double),
      .m_inject_done(inject_done)
  );

  initial clk = 0;
  always #2 clk = ~clk;

  // test state
  string mode;
  int seed;
  longint cycle = 0;
  longint cycles_limit;
  int issue_percent;
  int snoop_percent;
  int direct_percent;
  int inject_period;
  int hot_percent;
  longint records_seen;
  longint chain_only_records;
  longint rr_count;

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1);
  endtask

  // lines
  function automatic line_t line_of(input logic [26:0] tag, input int set);
    line_t line;
    line = {tag, 13'b0};
    line[12:2] = SET_W'(set) ^ line[23:13] ^ line[34:24];
    line[1:0] = 2'(SLICE) ^ `KMR_SLICE_OF(line);
    return line;
  endfunction

  function automatic int set_of(input line_t line);
    return int'(`KMR_SF_SET_OF(line));
  endfunction

  function automatic logic [26:0] tag_of(input line_t line);
    return line[39:13];
  endfunction

  // tags of test lines are never zero, the tag of a scrub lookup
  function automatic logic [26:0] random_tag();
    return 27'($urandom_range(32'h7ff_ffff)) | 27'h100;
  endfunction

  // homes lost through the links that the test takes down; the compare stage of a record seen
  // in cycle c used the links driven in cycle c - 2
  logic [`KMR_LINKS-1:0] link_down_want;
  logic [3:0] lost_hist[longint];
  logic [3:0] check_lost;

  function automatic logic [3:0] lost_of(input logic [`KMR_LINKS-1:0] down);
    logic [3:0] lost;
    lost = '0;
    for (int link = 0; link < `KMR_LINKS; link++) if (down[link]) lost[(SOCKET+link+1)%4] = 1;
    return lost;
  endfunction

  function automatic logic [3:0] lost_at(input longint at);
    return lost_hist.exists(at) ? lost_hist[at] : '0;
  endfunction

  // the engine completes requests of a lost home with error fills, so new lines avoid them
  function automatic line_t pick_line();
    line_t line;
    for (int attempt = 0; attempt < 64; attempt++) begin
      line = pick_any_line();
      if (!lost_of(link_down_want)[line[39:38]]) return line;
    end
    for (int home = 0; home < 4; home++) begin
      if (!lost_of(link_down_want)[home]) begin
        line[39:38] = 2'(home);
        return line_of(tag_of(line), set_of(line));
      end
    end
    return line;
  endfunction

  // a few sets hold many more lines than ways, so victims, evictions and holds meet on them
  int hot_sets[4];
  line_t hot_lines[4][48];

  function automatic line_t pick_any_line();
    if ($urandom_range(99) < hot_percent) begin
      int hot;
      hot = $urandom_range(3);
      return hot_lines[hot][$urandom_range(47)];
    end
    return line_of(random_tag(), $urandom_range(SETS - 1));
  endfunction

  // snoop filter model
  entry_t model_value[int];
  int model_err[int];
  longint last_touch[int];
  int injected[int];
  int injections_placed;
  int injections_reported;

  // flipped bits of each injected entry, and per set the lines lost while valid and not yet
  // released by a count write, which the broadcast count must cover
  logic [ENTRY_W-1:0] model_flips[int];
  int uncovered[int];
  int coverage_checks;

  function automatic int key_of(input int cluster, input int set, input int way);
    return (cluster * SETS + set) * WAYS + way;
  endfunction

  function automatic entry_t value_at(input int key);
    return model_value.exists(key) ? model_value[key] : '0;
  endfunction

  function automatic int err_at(input int key);
    return model_err.exists(key) ? model_err[key] : ERR_NONE;
  endfunction

  function automatic bit bad_at(input int key);
    return err_at(key) == ERR_UE;
  endfunction

  // one write of the update path: the lost entries of the set join its broadcast way, then the
  // write lands (a partial one only on a readable entry in S or O), and a count write lowers the
  // count of a broadcast way that was there before
  int lost_converted;
  int count_releases;
  int bcast_rewritten;

  function automatic void model_write(input int cluster, input int set, input int way,
                                      input entry_t mask, input entry_t value);
    int key;
    int bcast_way;
    int first_lost;
    int lost_count;
    int count;
    int old_count;
    bit had_bcast;
    bit maybe_bcast_lost;
    int lost_lines;
    entry_t current;
    bcast_way = -1;
    first_lost = -1;
    lost_count = 0;
    maybe_bcast_lost = 0;
    lost_lines = 0;
    /*verilator unroll_disable*/ for (int other = 0; other < WAYS; other++) begin
      int other_key;
      entry_t other_value;
      other_key = key_of(cluster, set, other);
      other_value = value_at(other_key);
      if (bad_at(other_key) && !(other == way && &mask)) begin
        entry_t raw;
        lost_count++;
        if (first_lost < 0) first_lost = other;
        // a lost way within two bits of a broadcast way may have held the count
        raw = other_value;
        if (model_flips.exists(other_key)) raw ^= model_flips[other_key][DATA_W-1:0];
        if ($countones({raw[36:35] ^ 2'b11, raw[34:8]}) <= 2) maybe_bcast_lost = 1;
        if (other_value[36:35] == 2'd1 || other_value[36:35] == 2'd2) lost_lines++;
      end else if (!bad_at(other_key) && other_value[36:35] == 2'd3 && bcast_way < 0) begin
        bcast_way = other;
      end
    end
    /*verilator unroll_disable*/ for (int other = 0; other < WAYS; other++) begin
      if (err_at(key_of(cluster, set, other)) == ERR_CE) model_err[key_of(cluster, set, other)] = ERR_NONE;
    end
    had_bcast = bcast_way >= 0;
    count = had_bcast ? int'(value_at(key_of(cluster, set, bcast_way)) [7:0]) : 0;
    old_count = count;
    if (lost_count > 0) begin
      /*verilator unroll_disable*/ for (int other = 0; other < WAYS; other++) begin
        int other_key;
        other_key = key_of(cluster, set, other);
        if (bad_at(other_key) && !(other == way && &mask)) begin
          model_value[other_key] = '0;
          model_err[other_key] = ERR_NONE;
          lost_converted++;
          note(other_key, "lost, joins the broadcast way");
        end
      end
      if (!had_bcast) bcast_way = first_lost;
      // three or more lost ways in one rewrite saturate the count, and so does a count that may
      // have been lost with its broadcast way
      count = count == 255 || lost_count >= 3 || count + lost_count >= 255
          || !had_bcast && maybe_bcast_lost ? 255 : count + lost_count;
    end
    if (!uncovered.exists(cluster * SETS + set)) uncovered[cluster*SETS+set] = 0;
    uncovered[cluster*SETS+set] += lost_lines;
    if (mask == '0 && value[36:35] == 2'd3) begin
      if (uncovered[cluster*SETS+set] > 0) uncovered[cluster*SETS+set]--;
      if (had_bcast && count != 255 && count != 0) count--;
    end
    if (bcast_way >= 0) begin
      entry_t entry;
      entry = '0;
      if (count != 0) begin
        entry[36:35] = 2'd3;
        entry[7:0] = 8'(count);
      end else begin
        count_releases++;
      end
      model_value[key_of(cluster, set, bcast_way)] = entry;
    end
    // the broadcast way is rewritten when it is made or its count moves
    bcast_rewritten = bcast_way >= 0 && (!had_bcast || count != old_count) ? bcast_way : -1;
    key = key_of(cluster, set, way);
    current = value_at(key);
    if (&mask) begin
      model_value[key] = value;
      model_err[key]   = ERR_NONE;
    end else if (mask != '0 && !bad_at(key) && (current[36:35] == 2'd1 || current[36:35] == 2'd2))
    begin
      model_value[key] = current & ~mask | value & mask;
    end
  endfunction

  typedef struct {
    longint visible;
    int order;
    longint serial;
    int kind;
    int cluster;
    int set;
    int way;
    entry_t mask;
    entry_t value;
    int err_class;
    logic [ENTRY_W-1:0] flips;
    logic [WAYS-1:0] corrected;
  } item_t;

  localparam int ITEM_WRITE = 0;
  localparam int ITEM_EVENT = 1;
  localparam int ITEM_INJECT = 2;

  item_t pending[$];
  longint item_serial;

  function automatic bit item_before(input item_t a, input item_t b);
    if (a.visible != b.visible) return a.visible < b.visible;
    if (a.order != b.order) return a.order < b.order;
    return a.serial < b.serial;
  endfunction

  function automatic void add_item(input item_t item);
    int position;
    item.serial = item_serial++;
    position = pending.size();
    while (position > 0 && item_before(item, pending[position-1])) position--;
    pending.insert(position, item);
  endfunction

  function automatic void add_write(input longint visible, input int order, input int cluster,
                                    input int set, input int way, input entry_t mask,
                                    input entry_t value);
    item_t item;
    item = '{default: 0};
    item.visible = visible;
    item.order = order;
    item.kind = ITEM_WRITE;
    item.cluster = cluster;
    item.set = set;
    item.way = way;
    item.mask = mask;
    item.value = value;
    add_item(item);
    last_touch[cluster*SETS+set] = cycle;
  endfunction

  // history of every model change per entry, printed when a record differs
  string history[int][$];

  function automatic void note(input int key, input string text);
    history[key].push_back($sformatf("cycle %0d: %s", cycle, text));
    if (history[key].size() > 12) void'(history[key].pop_front());
  endfunction

  // Writes applied to the model wait here, with the set as it was before them, until the update
  // path writes their set back. An error armed through the inject port lands on the write that the
  // update path chooses, so the model then replays the later writes of the set on top of it.
  typedef struct {
    int way;
    entry_t mask;
    entry_t value;
    logic [WAYS-1:0][DATA_W-1:0] values;
    logic [WAYS-1:0][1:0] errs;
    logic [WAYS-1:0][ENTRY_W-1:0] flips;
    int uncovered;
    bit candidate;
    int bcast_way;
  } logged_t;

  logged_t write_log[int][$];

  function automatic logged_t snapshot(input int cluster, input int set, input int way,
                                       input entry_t mask, input entry_t value);
    logged_t record;
    entry_t current;
    int key;
    record.way = way;
    record.mask = mask;
    record.value = value;
    /*verilator unroll_disable*/ for (int other = 0; other < WAYS; other++) begin
      key = key_of(cluster, set, other);
      record.values[other] = value_at(key);
      record.errs[other] = 2'(err_at(key));
      record.flips[other] = model_flips.exists(key) ? model_flips[key] : '0;
    end
    record.uncovered = uncovered.exists(cluster * SETS + set) ? uncovered[cluster*SETS+set] : 0;

    // a write takes an armed error when it lands and changes its way
    key = key_of(cluster, set, way);
    current = value_at(key);
    record.candidate = &mask || mask != '0 && !bad_at(key)
        && (current[36:35] == 2'd1 || current[36:35] == 2'd2) && ((current ^ value) & mask) != '0;
    return record;
  endfunction

  // a write that leaves its own way as it was passes an armed error on to a rewritten broadcast way
  function automatic void log_write(input int cluster, input int set, input int way,
                                    input entry_t mask, input entry_t value);
    write_log[cluster*SETS+set].push_back(snapshot(cluster, set, way, mask, value));
    model_write(cluster, set, way, mask, value);
    write_log[cluster*SETS+set][$].bcast_way = bcast_rewritten;
  endfunction

  function automatic int inject_way_of(input logged_t record);
    return record.candidate ? record.way : record.bcast_way;
  endfunction

  function automatic void restore(input int cluster, input int set, input logged_t record);
    /*verilator unroll_disable*/ for (int other = 0; other < WAYS; other++) begin
      int key;
      key = key_of(cluster, set, other);
      model_value[key] = record.values[other];
      model_err[key] = int'(record.errs[other]);
      if (record.flips[other] != '0) model_flips[key] = record.flips[other];
      else model_flips.delete(key);
    end
    uncovered[cluster*SETS+set] = record.uncovered;
  endfunction

  // the write taken by the update path carries the armed error
  function automatic void replay_injected(input int cluster, input int set, input logged_t record,
                                          input logic [ENTRY_W-1:0] flips);
    int key;
    int way;
    logged_t later[$];
    way = inject_way_of(record);
    key = key_of(cluster, set, way);
    restore(cluster, set, record);
    model_write(cluster, set, record.way, record.mask, record.value);
    model_err[key] = $countones(flips) == 1 ? ERR_CE : ERR_UE;
    model_flips[key] = flips;
    // an error the write itself finds in its way is reported before the new one can be
    if (record.errs[way] != 2'(ERR_NONE)) injected_later[key] = $countones(flips);
    else injected[key] = $countones(flips);
    injections_placed++;
    if ($countones(flips) == 1) single_flips++;
    note(key, $sformatf("armed error %h", flips));
    later = write_log[cluster*SETS+set];
    write_log[cluster*SETS+set].delete();
    foreach (later[index]) begin
      log_write(cluster, set, later[index].way, later[index].mask, later[index].value);
    end
  endfunction

  // update path write-backs, and the armed error of the inject port
  logic [CLUSTERS-1:0] write_back;
  logic [CLUSTERS-1:0] write_inject;
  logic [CLUSTERS*SET_W-1:0] write_back_set;
  logic [CLUSTERS*WAY_W-1:0] write_back_way;
  logic [CLUSTERS*WAY_W-1:0] write_inject_way;

  for (genvar cluster = 0; cluster < CLUSTERS; cluster++) begin : g_write_back
    assign write_back[cluster] = dut.u_update.g_cluster[cluster].u_queue.written_back;
    assign write_inject[cluster] = dut.u_update.g_cluster[cluster].u_queue.m_write_inject;
    assign write_back_set[cluster*SET_W+:SET_W] =
        dut.u_update.g_cluster[cluster].u_queue.apply_set_reg;
    assign write_back_way[cluster*WAY_W+:WAY_W] =
        dut.u_update.g_cluster[cluster].u_queue.apply_way_reg;
    assign write_inject_way[cluster*WAY_W+:WAY_W] =
        dut.u_update.g_cluster[cluster].u_queue.m_write_inject_way;
  end

  int injected_later[int];
  bit arm_set;
  longint arm_cycle;
  int arm_cluster;
  int arm_bit;
  bit arm_double;
  bit arm_taken;
  longint done_due;
  int port_injections;
  int port_candidates_passed;

  // the tb stands in for the register block, which clears ARM in the cycle after the done pulse
  task automatic arm(input int cluster, input int first, input bit double_flip);
    arm_set = 1;
    arm_cycle = cycle;
    arm_cluster = cluster;
    arm_bit = first;
    arm_double = double_flip;
    arm_taken = 0;
    inject_arm = 1;
    inject_cluster = 2'(cluster);
    inject_bit = 6'(first);
    inject_double = double_flip;
  endtask

  longint disarm_cycle;

  task automatic disarm();
    arm_set = 0;
    disarm_cycle = cycle;
    inject_arm = 0;
  endtask

  // arming again needs one cycle with ARM low, which ends the previous injection
  function automatic bit may_arm();
    return !arm_set && disarm_cycle < cycle;
  endfunction

  task automatic write_backs();
    if (inject_done) begin
      if (done_due != cycle) fail("inject done without an injected write");
      disarm();
    end else if (done_due == cycle) begin
      fail("no inject done after the injected write");
    end
    /*verilator unroll_disable*/ for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
      int set;
      logged_t record;
      bit armed;
      if (!write_back[cluster]) begin
        if (write_inject[cluster]) fail("an error injected into a write that was not taken");
        continue;
      end
      set = int'(write_back_set[cluster*SET_W+:SET_W]);
      if (write_log[cluster*SETS+set].size() == 0)
        fail($sformatf("cluster %0d wrote set %0h back without a write in the model", cluster, set));
      record = write_log[cluster*SETS+set].pop_front();
      if (record.way != int'(write_back_way[cluster*WAY_W+:WAY_W]))
        fail($sformatf("cluster %0d set %0h: write of way %0d, expected way %0d", cluster, set,
                       write_back_way[cluster*WAY_W+:WAY_W], record.way));
      armed = arm_set && !arm_taken && arm_cycle < cycle && arm_cluster == cluster
          && arm_bit < ENTRY_W;
      if (write_inject[cluster] != (armed && (record.candidate || record.bcast_way >= 0)))
        fail($sformatf(
             "cluster %0d set %0h way %0d: error injected %0b, expected %0b (armed %0b, write changes the way %0b, broadcast way rewritten %0d)",
             cluster, set, record.way, write_inject[cluster],
             armed && (record.candidate || record.bcast_way >= 0), armed, record.candidate,
             record.bcast_way));
      if (armed && !record.candidate && record.bcast_way < 0) port_candidates_passed++;
      if (write_inject[cluster] && int'(write_inject_way[cluster*WAY_W+:WAY_W]) != inject_way_of(record))
        fail($sformatf("cluster %0d set %0h: error injected into way %0d, expected way %0d", cluster,
                       set, write_inject_way[cluster*WAY_W+:WAY_W], inject_way_of(record)));
      if (write_inject[cluster]) begin
        logic [ENTRY_W-1:0] flips;
        flips = '0;
        flips[arm_bit] = 1;
        if (arm_double) flips[(arm_bit+1)%ENTRY_W] = 1;
        replay_injected(cluster, set, record, flips);
        arm_taken = 1;
        done_due = cycle + 1;
        port_injections++;
        last_touch[cluster*SETS+set] = cycle;
      end
    end
  endtask

  // everything visible to a lookup whose forward stage is in the given cycle
  function automatic void apply_items(input longint forward_cycle);
    while (pending.size() > 0 && pending[0].visible <= forward_cycle) begin
      item_t item;
      item = pending.pop_front();
      case (item.kind)
        ITEM_WRITE: begin
          log_write(item.cluster, item.set, item.way, item.mask, item.value);
          note(key_of(item.cluster, item.set, item.way), $sformatf(
               "write visible %0d order %0d mask %h value %h, now %h",
               item.visible,
               item.order,
               item.mask,
               item.value,
               value_at(
                   key_of(item.cluster, item.set, item.way)
               )
               ));
        end
        ITEM_INJECT: begin
          model_err[key_of(item.cluster, item.set, item.way)] = item.err_class;
          model_flips[key_of(item.cluster, item.set, item.way)] = item.flips;
          note(key_of(item.cluster, item.set, item.way), $sformatf("error %0d", item.err_class));
        end
        default: begin
          /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
            int key;
            key = key_of(item.cluster, item.set, way);
            if (item.corrected[way] && err_at(key) == ERR_CE) model_err[key] = ERR_NONE;
          end
        end
      endcase
    end
  endfunction

  // transaction table stand-in
  typedef enum int {
    FREE,
    IN_FLIGHT,
    WAITING,
    WOKEN,
    ACTIVE
  } phase_t;

  typedef struct {
    int cluster;
    int set;
    int way;
    longint decided;
  } hold_t;

  phase_t phase[ENTRIES];
  int kind_of[ENTRIES];
  line_t entry_line[ENTRIES];
  bit entry_inserting[ENTRIES];
  bit woken_early[ENTRIES];
  int requester[ENTRIES];
  longint ends_at[ENTRIES];
  longint removed_at[ENTRIES];
  hold_t holds[ENTRIES][$];
  int life;
  int remove_percent;

  function automatic int free_index(input int first, input int count);
    int start;
    start = $urandom_range(count - 1);
    for (int step = 0; step < count; step++) begin
      int index;
      index = first + (start + step) % count;
      if (phase[index] == FREE && removed_at[index] < cycle) return index;
    end
    return -1;
  endfunction

  // an eviction goes ahead only of lookups still in flight that insert a new entry
  function automatic bit line_settled(input line_t line);
    /*verilator unroll_disable*/ for (int index = 0; index < ENTRIES; index++) begin
      if (phase[index] != FREE && entry_line[index] == line
          && !(phase[index] == IN_FLIGHT && entry_inserting[index]))
        return 1;
    end
    return 0;
  endfunction

  function automatic bit line_in_flight(input line_t line);
    /*verilator unroll_disable*/ for (int index = 0; index < ENTRIES; index++) begin
      if (phase[index] == IN_FLIGHT && entry_inserting[index] && entry_line[index] == line)
        return 1;
    end
    return 0;
  endfunction

  // ways held by entries in the given set, decided within the given cycles
  function automatic logic [CLUSTERS*WAYS-1:0] held_ways(input int set, input longint from,
                                                         input longint to);
    logic [CLUSTERS*WAYS-1:0] busy;
    busy = '0;
    /*verilator unroll_disable*/ for (int index = 0; index < ENTRIES; index++) begin
      foreach (holds[index][hold]) begin
        if (holds[index][hold].set == set && holds[index][hold].decided >= from
            && holds[index][hold].decided <= to)
          busy[holds[index][hold].cluster*WAYS+holds[index][hold].way] = 1;
      end
    end
    return busy;
  endfunction

  // cam model, run five cycles behind so that the search of each cycle is known
  int chain[line_t][$];
  int removal_log[longint];
  int head_log_index[longint];
  line_t head_log_line[longint];
  longint wake_seen[longint];

  typedef struct {
    int kind;
    int index;
    line_t line;
    int set;
    bit insert;
  } lookup_t;

  lookup_t accepted_lookups[$];

  // Lookups in flight in issue order, each marked when it was issued past a hold of its set or a
  // direct write of its set was taken while it read the array
  typedef struct {
    longint at;
    bit held;
  } issued_t;

  issued_t issue_held[$];

  // first record cycle whose victim check sees the entry in the cam
  longint cam_from[ENTRIES];
  int victims_locked;

  function automatic bit line_locked(input line_t line, input longint at);
    /*verilator unroll_disable*/ for (int index = 0; index < ENTRIES; index++) begin
      if (phase[index] != FREE && entry_line[index] == line && cam_from[index] <= at) return 1;
    end
    return 0;
  endfunction

  function automatic int chain_position(input line_t line, input int index);
    if (!chain.exists(line)) return -1;
    foreach (chain[line][position]) if (chain[line][position] == index) return position;
    return -1;
  endfunction

  // one cycle of the cam: search, eviction entry and removal together, the wake one cycle later
  task automatic cam_step(input longint at, input bit searched, input lookup_t lookup,
                          output bit hit, output int pred);
    int removed;
    line_t removed_line;
    bit removed_head;
    longint wake_expected;
    longint wake_got;

    hit  = 0;
    pred = -1;
    if (searched) begin
      hit  = chain.exists(lookup.line) && chain[lookup.line].size() > 0;
      pred = hit ? chain[lookup.line][$] : -1;
      if (head_log_index.exists(at) && head_log_line[at] == lookup.line) begin
        if (!hit) pred = head_log_index[at];
        hit = 1;
      end
    end

    removed = removal_log.exists(at) ? removal_log[at] : -1;
    removed_head = 0;
    if (removed >= 0) begin
      removed_line = entry_line_at_removal[at];
      removed_head = chain_position(removed_line, removed) == 0;
    end
    if (head_log_index.exists(at)) begin
      if (!chain.exists(head_log_line[at])) chain[head_log_line[at]] = {};
      chain[head_log_line[at]].push_front(head_log_index[at]);
    end
    if (searched && lookup.insert) begin
      if (!chain.exists(lookup.line)) chain[lookup.line] = {};
      chain[lookup.line].push_back(lookup.index);
    end
    wake_expected = -1;
    if (removed >= 0) begin
      int position;
      position = chain_position(removed_line, removed);
      if (position < 0) fail($sformatf("model: entry %0d removed but not chained", removed));
      chain[removed_line].delete(position);
      if (removed_head && chain[removed_line].size() > 0) wake_expected = chain[removed_line][0];
      if (chain[removed_line].size() == 0) chain.delete(removed_line);
    end

    wake_got = wake_seen.exists(at + 1) ? wake_seen[at+1] : -1;
    if (wake_got != wake_expected)
      fail($sformatf(
           "cam wake after cycle %0d: index %0d, expected %0d", at, wake_got, wake_expected));
    if (wake_expected >= 0) wakes_checked++;
    wake_seen.delete(at + 1);
    removal_log.delete(at);
    entry_line_at_removal.delete(at);
    head_log_index.delete(at);
    head_log_line.delete(at);
  endtask

  line_t entry_line_at_removal[longint];
  int wakes_checked;

  // record check
  logic [CLUSTERS*WAYS-1:0] busy_expected[longint];

  function automatic int lowest(input logic [WAYS-1:0] vector);
    for (int way = 0; way < WAYS; way++) if (vector[way]) return way;
    return -1;
  endfunction

  task automatic check_record(input lookup_t lookup, input logic [CLUSTERS*WAYS-1:0] busy,
                              input int pointer);
    logic [26:0] tag;
    bit walk;
    walk = lookup.kind == KIND_WALK;
    if (walk) pointer = 0;
    tag = lookup.kind == KIND_SCRUB ? '0 : tag_of(lookup.line);
    if (int'(rec_kind) != lookup.kind || rec_set != SET_W'(lookup.set)
        || lookup.kind < KIND_SCRUB && (rec_line != lookup.line || int'(rec_index) != lookup.index))
      fail($sformatf(
           "record kind %0d set %0h line %h index %0d, expected kind %0d set %0h line %h index %0d",
           rec_kind,
           rec_set,
           rec_line,
           rec_index,
           lookup.kind,
           lookup.set,
           lookup.line,
           lookup.index
           ));
    /*verilator unroll_disable*/ for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
      logic [WAYS-1:0] hit;
      logic [WAYS-1:0] bcast;
      logic [WAYS-1:0] free;
      logic [WAYS-1:0] candidate;
      logic [WAYS-1:0] corrected;
      logic [WAYS-1:0] bad;
      int hit_way;
      int bcast_way;
      int victim;
      /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
        int key;
        entry_t value;
        logic busy_way;
        key = key_of(cluster, lookup.set, way);
        value = value_at(key);
        bad[way] = bad_at(key);
        corrected[way] = err_at(key) == ERR_CE;
        busy_way = busy[cluster*WAYS+way];
        hit[way] = !walk && !bad[way] && (value[36:35] == 1 || value[36:35] == 2)
            && value[26:0] == tag;
        bcast[way] = !bad[way] && value[36:35] == 3;
        free[way] = !walk && !bad[way] && !busy_way && value[36:35] == 0;
        candidate[way] = !bad[way] && !busy_way && (value[36:35] == 1 || value[36:35] == 2)
            && (!walk || check_lost[value[26:25]]);
      end
      if ($countones(hit) > 1) fail($sformatf("model: line found twice in cluster %0d", cluster));
      hit_way = lowest(hit);
      bcast_way = lowest(bcast);
      victim = lowest(free);
      if (victim < 0) begin
        /*verilator unroll_disable*/ for (int step = 0; step < WAYS; step++) begin
          if (candidate[(pointer+step)%WAYS]) begin
            victim = (pointer + step) % WAYS;
            break;
          end
        end
      end
      if (rec_corrected[cluster*WAYS+:WAYS] != corrected
          || rec_uncorrectable[cluster*WAYS+:WAYS] != bad)
        fail($sformatf(
             "cluster %0d set %0h: flags ce %h bad %h, expected ce %h bad %h",
             cluster,
             lookup.set,
             rec_corrected[cluster*WAYS+:WAYS],
             rec_uncorrectable[cluster*WAYS+:WAYS],
             corrected,
             bad
             ));
      if (rec_hit[cluster] != (hit_way >= 0)) hit_mismatch(cluster, lookup, hit_way);
      if (hit_way >= 0) begin
        entry_t value;
        value = value_at(key_of(cluster, lookup.set, hit_way));
        if (int'(rec_hit_way[cluster*WAY_W+:WAY_W]) != hit_way
            || rec_presence[cluster*CORES+:CORES] != value[34:27]
            || rec_state[cluster*2+:2] != value[36:35])
          hit_mismatch(cluster, lookup, hit_way);
      end
      // every line lost while valid and not yet released is covered by the count, or the
      // lookup itself sees an uncorrectable way
      if (uncovered.exists(cluster * SETS + lookup.set) && uncovered[cluster*SETS+lookup.set] > 0)
      begin
        coverage_checks++;
        if (rec_uncorrectable[cluster*WAYS+:WAYS] == 0 && !(rec_bcast_valid[cluster]
            && int'(rec_bcast_count[cluster*8+:8]) >= uncovered[cluster*SETS+lookup.set]))
          fail($sformatf(
               "cluster %0d set %0h: %0d lost lines, broadcast way %0b count %0d",
               cluster,
               lookup.set,
               uncovered[cluster*SETS+lookup.set],
               rec_bcast_valid[cluster],
               rec_bcast_count[cluster*8+:8]
               ));
      end
      if (rec_bcast_valid[cluster] != (bcast_way >= 0)
          || bcast_way >= 0 && (int'(rec_bcast_way[cluster*WAY_W+:WAY_W]) != bcast_way
          || rec_bcast_count[cluster*8+:8] != value_at(
              key_of(cluster, lookup.set, bcast_way)
          ) [7:0]))
        fail($sformatf(
             "cluster %0d set %0h: broadcast way %0b %0d, expected %0d",
             cluster,
             lookup.set,
             rec_bcast_valid[cluster],
             rec_bcast_way[cluster*WAY_W+:WAY_W],
             bcast_way
             ));
      // a victim whose line has an operation in the cam is refused
      if (victim >= 0 && free == 0 && line_locked(
              line_of(value_at(key_of(cluster, lookup.set, victim)) [26:0], lookup.set), cycle
          )) begin
        victim = -1;
        victims_locked++;
      end
      if (rec_victim_valid[cluster] != (victim >= 0)
          || victim >= 0 && (int'(rec_victim_way[cluster*WAY_W+:WAY_W]) != victim
          || rec_victim_free[cluster] != (free != 0)))
        dump_set(cluster, lookup.set);
      if (rec_victim_valid[cluster] != (victim >= 0)
          || victim >= 0 && (int'(rec_victim_way[cluster*WAY_W+:WAY_W]) != victim
          || rec_victim_free[cluster] != (free != 0)))
        fail($sformatf(
             "cluster %0d set %0h: victim %0b way %0d free %0b, expected way %0d (busy %h pointer %0d)",
             cluster,
             lookup.set,
             rec_victim_valid[cluster],
             rec_victim_way[cluster*WAY_W+:WAY_W],
             rec_victim_free[cluster],
             victim,
             busy[cluster*WAYS+:WAYS],
             pointer
             ));
      if (victim >= 0) begin
        entry_t value;
        value = value_at(key_of(cluster, lookup.set, victim));
        if (rec_victim_presence[cluster*CORES+:CORES] != value[34:27]
            || rec_victim_state[cluster*2+:2] != value[36:35]
            || !rec_victim_free[cluster]
            && rec_victim_line[cluster*LINE_W+:LINE_W] != line_of(
                value[26:0], lookup.set
            ))
          fail(
              $sformatf(
              "cluster %0d set %0h victim way %0d: entry fields differ", cluster, lookup.set, victim
              ));
      end
    end
  endtask

  function automatic void dump_set(input int cluster, input int set);
    /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
      int key;
      key = key_of(cluster, set, way);
      $display("  model cluster %0d set %0h way %0d: state %0d presence %h tag %h err %0d",
               cluster, set, way, value_at(key) [36:35], value_at(key) [34:27], value_at(key
               ) [26:0], err_at(key));
      if (history.exists(key)) foreach (history[key][line]) $display("    %s", history[key][line]);
    end
  endfunction

  task automatic hit_mismatch(input int cluster, input lookup_t lookup, input int hit_way);
    fail($sformatf(
         "cluster %0d set %0h line %h: hit %0b way %0d presence %h state %0d, expected way %0d",
         cluster,
         lookup.set,
         lookup.line,
         rec_hit[cluster],
         rec_hit_way[cluster*WAY_W+:WAY_W],
         rec_presence[cluster*CORES+:CORES],
         rec_state[cluster*2+:2],
         hit_way
         ));
  endtask

  // decision stand-in
  int evictions;
  int allocations;
  int chained_seen;
  int evict_fixups;

  function automatic entry_t presence_write(output entry_t mask);
    entry_t value;
    mask = '0;
    value = '0;
    mask[34:27] = '1;
    value[34:27] = 8'($urandom_range(255)) | 8'(1 << $urandom_range(7));
    if ($urandom_range(3) == 0) begin
      mask[36:35]  = '1;
      value[36:35] = 2'(1 + $urandom_range(1));
    end
    return value;
  endfunction

  task automatic set_write(input int cluster, input int way, input entry_t mask,
                           input entry_t value, input int set);
    dec_write_valid[cluster] = 1;
    dec_write_way[cluster*WAY_W+:WAY_W] = WAY_W'(way);
    dec_write_mask[cluster*DATA_W+:DATA_W] = mask;
    dec_write_value[cluster*DATA_W+:DATA_W] = value;
    add_write(cycle + 1, ORDER_BUILD, cluster, set, way, mask, value);
  endtask

  task automatic set_hold(input int index, input int cluster, input int way, input int set);
    holds[index].push_back('{cluster, set, way, cycle});
    dec_hold_valid[cluster] = 1;
    dec_hold_way[cluster*WAY_W+:WAY_W] = WAY_W'(way);
  endtask

  task automatic decide(input lookup_t lookup, input bit chained);
    int index;
    index = lookup.index;
    if (lookup.kind == KIND_SCRUB) return;
    if (lookup.kind == KIND_WALK) begin
      decide_walk(lookup);
      return;
    end

    // a new request behind an active line waits for its wake
    if (lookup.kind == KIND_REQUEST && lookup.insert && chained) begin
      chained_seen++;
      if (woken_early[index]) phase[index] = WOKEN;
      else phase[index] = WAITING;
      woken_early[index] = 0;
      return;
    end
    woken_early[index] = 0;
    phase[index] = ACTIVE;
    ends_at[index] = cycle + 8 + $urandom_range(life);

    // a request of a lost home gets an error fill and changes no entry
    if (lookup.kind == KIND_REQUEST && check_lost[lookup.line[39:38]]) begin
      lost_requests++;
      return;
    end

    // directed lookups keep what they saw, and a parked request holds nothing
    if (lookup.kind == KIND_REQUEST && action[index] != ACT_RANDOM) begin
      directed_seen[index] = 1;
      directed_victim_valid[index] = rec_victim_valid;
      directed_victim_way[index] = rec_victim_way;
      directed_victim_presence[index] = rec_victim_presence;
      directed_bcast_valid[index] = rec_bcast_valid;
      directed_bcast_way[index] = rec_bcast_way;
      directed_bcast_count[index] = rec_bcast_count;
      directed_bad[index] = rec_uncorrectable;
      directed_hit[index] = rec_hit;
      if (action[index] == ACT_PARK) begin
        ends_at[index] = WATCHDOG_CYCLES;
        return;
      end
    end

    /*verilator unroll_disable*/ for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
      entry_t mask;
      entry_t value;
      if (rec_hit[cluster]) begin
        int way;
        way = rec_hit_way[cluster*WAY_W+:WAY_W];
        set_hold(index, cluster, way, lookup.set);
        if (lookup.kind == KIND_SNOOP) begin
          if ($urandom_range(1) == 0) begin
            mask = '0;
            value = '0;
            mask[36:27] = '1;
            value[36:27] = $urandom_range(1) ? 10'd0 : {2'd1, rec_presence[cluster*CORES+:CORES]};
            set_write(cluster, way, mask, value, lookup.set);
          end
        end else if ($urandom_range(2) != 0) begin
          value = presence_write(mask);
          set_write(cluster, way, mask, value, lookup.set);
        end
      end else if (lookup.kind == KIND_REQUEST && cluster == requester[index]
                   && rec_victim_valid[cluster]) begin
        int way;
        int evict_index;
        line_t victim_line;
        way = rec_victim_way[cluster*WAY_W+:WAY_W];
        victim_line = rec_victim_line[cluster*LINE_W+:LINE_W];
        evict_index = -1;
        if (!rec_victim_free[cluster] && !line_settled(victim_line))
          evict_index = free_index(EVICT_FIRST, ENTRIES - EVICT_FIRST);
        if (rec_victim_free[cluster] || evict_index >= 0) begin
          mask  = '1;
          value = {2'(1 + $urandom_range(1)), 8'(1 << $urandom_range(7)), tag_of(lookup.line)};
          set_write(cluster, way, mask, value, lookup.set);
          set_hold(index, cluster, way, lookup.set);
          allocations++;
          if (evict_index >= 0) begin
            if (line_in_flight(victim_line)) evict_fixups++;
            dec_evict_valid = 1;
            dec_evict_cluster = 2'(cluster);
            dec_evict_index = INDEX_W'(evict_index);
            phase[evict_index] = ACTIVE;
            kind_of[evict_index] = KIND_SNOOP;
            entry_line[evict_index] = victim_line;
            ends_at[evict_index] = evictions_kept ? WATCHDOG_CYCLES : cycle + 10 + $urandom_range(life);
            action[evict_index] = ACT_RANDOM;
            last_evict_index = evict_index;
            head_log_index[cycle+1] = evict_index;
            cam_from[evict_index] = cycle + 2;
            head_log_line[cycle+1] = victim_line;
            evictions++;
          end
        end
      end
    end
    if (lookup.kind == KIND_REQUEST && action[index] == ACT_KEEP) ends_at[index] = WATCHDOG_CYCLES;
    if (lookup.kind == KIND_REQUEST && action[index] == ACT_END) ends_at[index] = cycle + 4;
  endtask

  // The engine stand-in takes each offered way of a walk record with walk_take_percent when an
  // eviction entry is free, and enters the first taken line into the cam. With walk_one_take it
  // takes only the offer of the lowest cluster, as the engine does.
  int walk_take_percent;
  bit walk_one_take;
  int walk_taken;
  int walk_offers;
  int lost_requests;
  bit walk_freed[ENTRIES];
  bit walk_cam[ENTRIES];
  bit walk_write_due[ENTRIES];
  longint walk_freed_at[ENTRIES];
  int walk_cluster[ENTRIES];
  int walk_set[ENTRIES];
  int walk_way[ENTRIES];
  int walk_write_index;

  task automatic decide_walk(input lookup_t lookup);
    bit cam_used;
    cam_used = 0;
    /*verilator unroll_disable*/ for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
      int index;
      int way;
      line_t line;
      bit settled;
      if (!rec_victim_valid[cluster]) continue;
      walk_offers++;
      if (walk_one_take && dec_walk_taken != 0) continue;
      if ($urandom_range(99) >= walk_take_percent) continue;
      index = free_index(EVICT_FIRST, ENTRIES - EVICT_FIRST);
      if (index < 0) begin
        if (walk_one_take) break;
        continue;
      end
      way = rec_victim_way[cluster*WAY_W+:WAY_W];
      line = rec_victim_line[cluster*LINE_W+:LINE_W];
      settled = line_settled(line);
      dec_walk_taken[cluster] = 1;
      phase[index] = ACTIVE;
      kind_of[index] = KIND_WALK;
      entry_line[index] = line;
      entry_inserting[index] = 0;
      action[index] = ACT_RANDOM;
      set_hold(index, cluster, way, lookup.set);
      // a back-invalidation of every holder, about two cycles per snoop
      ends_at[index] = cycle + 8 + 2 * $countones(rec_victim_presence[cluster*CORES+:CORES])
          + $urandom_range(4);
      walk_freed[index] = 0;
      walk_write_due[index] = 0;
      walk_cluster[index] = cluster;
      walk_set[index] = lookup.set;
      walk_way[index] = way;
      walk_cam[index] = 0;
      cam_from[index] = WATCHDOG_CYCLES;
      walk_taken++;
      if (!cam_used && !settled) begin
        cam_used = 1;
        walk_cam[index] = 1;
        if (line_in_flight(line)) evict_fixups++;
        dec_evict_valid = 1;
        dec_evict_cluster = 2'(cluster);
        dec_evict_index = INDEX_W'(index);
        head_log_index[cycle+1] = index;
        head_log_line[cycle+1] = line;
        cam_from[index] = cycle + 2;
      end
    end
  endtask

  // directed lookups: one request offered at a time, with the decision the test chooses
  localparam int ACT_RANDOM = 0;
  localparam int ACT_KEEP = 1;
  localparam int ACT_END = 2;
  localparam int ACT_PARK = 3;

  int action[ENTRIES];
  bit directed_seen[ENTRIES];
  logic [CLUSTERS-1:0] directed_victim_valid[ENTRIES];
  logic [CLUSTERS*WAY_W-1:0] directed_victim_way[ENTRIES];
  logic [CLUSTERS*CORES-1:0] directed_victim_presence[ENTRIES];
  int end_on_write = -1;
  logic [CLUSTERS-1:0] directed_bcast_valid[ENTRIES];
  logic [CLUSTERS*WAY_W-1:0] directed_bcast_way[ENTRIES];
  logic [CLUSTERS*8-1:0] directed_bcast_count[ENTRIES];
  logic [CLUSTERS*WAYS-1:0] directed_bad[ENTRIES];
  logic [CLUSTERS-1:0] directed_hit[ENTRIES];
  longint directed_accepted[ENTRIES];
  longint race_write_cycle;
  bit evictions_kept;
  int last_evict_index;
  bit directed_due;
  int directed_index;
  line_t directed_line;
  bit directed_insert;
  int directed_requester;

  // error injection through the macro storage
  localparam int MACRO_SIZE = 256;
  localparam int MACRO_COLUMNS = (WAYS * ENTRY_W + MACRO_SIZE - 1) / MACRO_SIZE;

  event inject_event;
  int flip_count;
  int flip_cluster;
  int flip_bank;
  int flip_row;
  int flip_column[2];
  int flip_bit[2];

  for (genvar cluster = 0; cluster < CLUSTERS; cluster++) begin : g_inject_cluster
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_inject_bank
      for (genvar column = 0; column < MACRO_COLUMNS; column++) begin : g_inject_column
        always @(inject_event) begin
          for (int flip = 0; flip < flip_count; flip++) begin
            if (flip_cluster == cluster && flip_bank == bank && flip_column[flip] == column) begin
              dut.g_cluster[cluster].u_array.g_bank[bank].u_ram.g_macros.g_row[0].g_column[column]
                  .g_256x256.u_macro.memory[flip_row][flip_bit[flip]] =
                  ~dut.g_cluster[cluster].u_array.g_bank[bank].u_ram.g_macros.g_row[0]
                  .g_column[column].g_256x256.u_macro.memory[flip_row][flip_bit[flip]];
            end
          end
        end
      end
    end
  end

  logic [BANKS-1:0] bank_pending[CLUSTERS];
  assign bank_pending[0] = dut.g_cluster[0].bank_pending;
  assign bank_pending[1] = dut.g_cluster[1].bank_pending;
  assign bank_pending[2] = dut.g_cluster[2].bank_pending;
  assign bank_pending[3] = dut.g_cluster[3].bank_pending;

  // one or two flips in one stored entry of a set that no write has touched for a while, so that
  // no staged or queued write can overwrite them
  bit inject_placed;

  task automatic try_inject(input int cluster, input int set, input int count,
                            input int chosen_way = -1, input int chosen_bit = -1);
    int way;
    int first;
    int key;
    logic [ENTRY_W-1:0] flips;
    item_t item;
    inject_placed = 0;
    if (last_touch.exists(cluster * SETS + set) && last_touch[cluster*SETS+set] > cycle - 120)
      return;
    if (bank_pending[cluster][set%BANKS]) return;
    foreach (accepted_lookups[position]) if (accepted_lookups[position].set == set) return;
    way = chosen_way >= 0 ? chosen_way : $urandom_range(WAYS - 1);
    key = key_of(cluster, set, way);
    if (err_at(key) != ERR_NONE || injected.exists(key) || &value_at(key)) return;
    first = $urandom_range(ENTRY_W - 1);
    flip_count = count;
    flip_cluster = cluster;
    flip_bank = set % BANKS;
    flip_row = set / BANKS;
    flips = '0;
    for (int flip = 0; flip < count; flip++) begin
      int entry_bit;
      int line_bit;
      // a chosen bit flips with its upper neighbour
      if (chosen_bit >= 0) entry_bit = (chosen_bit + flip) % ENTRY_W;
      else entry_bit = (first + flip * (1 + $urandom_range(ENTRY_W - 2))) % ENTRY_W;
      flips[entry_bit] = 1;
      line_bit = way * ENTRY_W + entry_bit;
      flip_column[flip] = line_bit / MACRO_SIZE;
      flip_bit[flip] = line_bit % MACRO_SIZE;
    end
    ->inject_event;
    inject_placed = 1;
    injected[key] = count;
    injections_placed++;
    if (count == 1) single_flips++;
    item = '{default: 0};
    // no lookup of the set is in flight, so the error comes ahead of every later write of the set
    item.visible = cycle;
    item.order = ORDER_INJECT;
    item.kind = ITEM_INJECT;
    item.cluster = cluster;
    item.set = set;
    item.way = way;
    item.err_class = count == 1 ? ERR_CE : ERR_UE;
    item.flips = flips;
    add_item(item);
  endtask

  int single_flips;

  // per-cycle work: results at the falling edge, then the inputs of the next rising edge
  bit busy_query_seen;
  int busy_query_seen_set;
  bit busy_due;
  int busy_due_set;
  int scrub_counter;
  longint request_lookups;
  longint scrub_lookups;
  longint scrubs_before_request;
  longint last_scrub_before_request;

  task automatic reset_model();
    model_value.delete();
    write_log.delete();
    injected_later.delete();
    arm_set = 0;
    arm_taken = 0;
    done_due = -1;
    inject_arm = 0;
    history.delete();
    model_err.delete();
    last_touch.delete();
    injected.delete();
    model_flips.delete();
    uncovered.delete();
    pending.delete();
    chain.delete();
    removal_log.delete();
    entry_line_at_removal.delete();
    head_log_index.delete();
    head_log_line.delete();
    wake_seen.delete();
    accepted_lookups.delete();
    issue_held.delete();
    busy_expected.delete();
    /*verilator unroll_disable*/ for (int index = 0; index < ENTRIES; index++) begin
      phase[index] = FREE;
      action[index] = ACT_RANDOM;
      woken_early[index] = 0;
      holds[index].delete();
      removed_at[index] = -1;
    end
    rr_count = 0;
    scrub_counter = 0;
    last_scrub_before_request = -16;
    directory_scrubs.delete();
    busy_query_seen = 0;
    busy_due = 0;
    link_down_want = '0;
    lost_hist.delete();
    walk_reads.delete();
  endtask

  int directory_scrubs[$];

  task automatic observe();
    lookup_t lookup;
    bit searched;
    bit hit;
    int pred;
    bit chain_only;
    bit held;

    if (dut.search && dut.u_issue.c_insert_reg) cam_from[dut.u_issue.c_index_reg] = cycle + 1;

    if (wake_valid) begin
      int index;
      index = wake_index;
      wake_seen[cycle] = index;
      if (phase[index] == WAITING) phase[index] = WOKEN;
      else if (phase[index] == IN_FLIGHT) woken_early[index] = 1;
    end

    // error reports of the update path
    /*verilator unroll_disable*/ for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
      if (err_valid[cluster]) begin
        item_t item;
        int set;
        set = err_set[cluster*SET_W+:SET_W];
        /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
          int key;
          key = key_of(cluster, set, way);
          if (err_corrected[cluster*WAYS+way] || err_uncorrectable[cluster*WAYS+way]) begin
            if (!injected.exists(key))
              fail($sformatf(
                   "error report for cluster %0d set %0h way %0d without an injection",
                   cluster,
                   set,
                   way
                   ));
            if (err_uncorrectable[cluster*WAYS+way] != (injected[key] == 2)
                || err_corrected[cluster*WAYS+way] != (injected[key] == 1))
              fail($sformatf(
                   "error report for cluster %0d set %0h way %0d has the wrong class",
                   cluster,
                   set,
                   way
                   ));
            injected.delete(key);
            injections_reported++;
            if (injected_later.exists(key)) begin
              injected[key] = injected_later[key];
              injected_later.delete(key);
            end
          end
        end
        item = '{default: 0};
        item.visible = cycle;
        item.order = ORDER_EVENT;
        item.kind = ITEM_EVENT;
        item.cluster = cluster;
        item.set = set;
        item.corrected = err_corrected[cluster*WAYS+:WAYS];
        add_item(item);
        last_touch[cluster*SETS+set] = cycle;
      end
    end

    // model contents seen by the forward stage of this cycle's record
    apply_items(cycle - 2);
    write_backs();

    // record of the lookup issued five cycles ago
    dec_write_valid = '0;
    dec_hold_valid = '0;
    dec_evict_valid = 0;
    dec_walk_taken = '0;
    searched = 0;
    check_lost = lost_at(cycle - 2);
    chain_only = 0;
    held = 0;
    if (rec_valid) begin
      if (accepted_lookups.size() == 0) fail("record without a lookup");
      if (issue_held.size() == 0) fail("record without an issue");
      else held = issue_held.pop_front().held;
      lookup = accepted_lookups.pop_front();
      searched = lookup.kind < KIND_SCRUB;
    end

    // cam model up to the search of this record
    cam_step(cycle - 5, searched, lookup, hit, pred);

    // A new request that found its line in the cam is only chained and must write nothing. When
    // it was issued past a hold, it may have read the set before older writes, so its record is
    // not compared.
    chain_only = searched && lookup.kind == KIND_REQUEST && lookup.insert && hit
        && lookup.index < SNP_FIRST;
    if (rec_valid && held && !chain_only) fail("a lookup that decides was issued past a hold");
    if (rec_valid) begin
      int pointer;
      if (!busy_expected.exists(cycle)) fail("no busy vector was driven for this record");
      pointer = int'(rr_count % WAYS);
      rr_count++;
      records_seen++;
      if (chain_only && held) chain_only_records++;
      else check_record(lookup, busy_expected[cycle], pointer);
      busy_expected.delete(cycle);
      /*verilator unroll_disable*/ for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
        if (!chain_only
            && (rec_corrected[cluster*WAYS+:WAYS] | rec_uncorrectable[cluster*WAYS+:WAYS]) != 0)
          last_touch[cluster*SETS+lookup.set] = cycle;
      end
    end
    if (searched) begin
      // an eviction entry written while the lookup was between search and forward goes ahead of it
      for (longint at = cycle - 4; at <= cycle - 2; at++) begin
        if (head_log_index.exists(
                at
            ) && head_log_line[at] == lookup.line && lookup.insert && !hit) begin
          hit  = 1;
          pred = head_log_index[at];
        end
      end
      if (rec_cam_hit != hit || hit && int'(rec_cam_pred) != pred)
        fail($sformatf(
             "cam result for line %h index %0d: hit %0b pred %0d, expected hit %0b pred %0d",
             lookup.line,
             lookup.index,
             rec_cam_hit,
             rec_cam_pred,
             hit,
             pred
             ));
    end
    if (rec_valid) begin
      decide(lookup, hit);
      // a cluster whose entries showed an error gets a write of nothing, so its set is rewritten
      /*verilator unroll_disable*/ for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
        if (!chain_only && !dec_write_valid[cluster]
            && (rec_corrected[cluster*WAYS+:WAYS] | rec_uncorrectable[cluster*WAYS+:WAYS]) != 0)
          add_write(cycle + 1, ORDER_BUILD, cluster, lookup.set, 0, '0, '0);
      end
    end

    if (busy_query_valid) begin
      busy_query_seen = 1;
      busy_query_seen_set = busy_query_set;
    end else begin
      busy_query_seen = 0;
    end
  endtask

  // inputs for the coming rising edge
  task automatic drive(input bit new_lookups);
    int remove_pick;
    remove_valid = 0;
    snp_valid = 0;
    req_valid = 0;
    upd_valid = 0;
    link_down = link_down_want;
    lost_hist[cycle] = lost_of(link_down_want);
    lost_hist.delete(cycle - 16);

    // a walk entry without a cam entry ends the cycle after its free write was taken
    /*verilator unroll_disable*/ for (int index = EVICT_FIRST; index < ENTRIES; index++) begin
      if (phase[index] == ACTIVE && kind_of[index] == KIND_WALK && walk_freed[index]
          && !walk_cam[index] && walk_freed_at[index] < cycle) begin
        holds[index].delete();
        phase[index] = FREE;
        removed_at[index] = cycle;
      end
    end

    // busy ways for the compare stage of this cycle: holds decided three or more cycles ago; the
    // slice adds the one decided two cycles ago
    if (busy_due) begin
      busy_ways = held_ways(busy_due_set, 0, cycle - 3);
      busy_expected[cycle+1] = busy_ways | held_ways(busy_due_set, cycle - 2, cycle - 2);
    end else begin
      busy_ways = '0;
    end
    busy_due = busy_query_seen;
    busy_due_set = busy_query_seen_set;

    // removal of one entry that has run its course, never on a line whose eviction entry is
    // written in this cycle
    remove_pick = -1;
    /*verilator unroll_disable*/ for (int step = 0; step < ENTRIES; step++) begin
      int index;
      index = (int'(cycle) + step) % ENTRIES;
      if (phase[index] == ACTIVE && ends_at[index] <= cycle
          && (kind_of[index] != KIND_WALK || walk_cam[index] && walk_freed[index]
          && walk_freed_at[index] < cycle) && !(head_log_index.exists(
              cycle
          ) && head_log_line[cycle] == entry_line[index])) begin
        remove_pick = index;
        break;
      end
    end
    if (remove_pick >= 0 && $urandom_range(99) < remove_percent) begin
      remove_valid = 1;
      remove_index = INDEX_W'(remove_pick);
      removal_log[cycle] = remove_pick;
      entry_line_at_removal[cycle] = entry_line[remove_pick];
      holds[remove_pick].delete();
      phase[remove_pick] = FREE;
      removed_at[remove_pick] = cycle;
    end

    // directed race inputs, offered until taken
    if (race_write_due) begin
      upd_valid = 1;
      upd_cluster = 2'(race_cluster);
      upd_set = SET_W'(race_set);
      upd_way = WAY_W'(race_way);
      upd_mask = race_mask;
      upd_value = race_value;
    end
    // a walk entry frees its way before it ends
    walk_write_index = -1;
    if (!race_write_due) begin
      /*verilator unroll_disable*/ for (int index = EVICT_FIRST; index < ENTRIES; index++) begin
        if (phase[index] == ACTIVE && kind_of[index] == KIND_WALK && !walk_freed[index]
            && ends_at[index] <= cycle) begin
          walk_write_index = index;
          upd_valid = 1;
          upd_cluster = 2'(walk_cluster[index]);
          upd_set = SET_W'(walk_set[index]);
          upd_way = WAY_W'(walk_way[index]);
          upd_mask = '1;
          upd_value = '0;
          break;
        end
      end
    end

    if (race_lookup_due) begin
      int index;
      index = free_index(REQ_FIRST, SNP_FIRST - REQ_FIRST);
      req_valid = 1;
      req_index = INDEX_W'(index);
      req_line = race_line;
      req_insert = 1;
    end

    if (directed_due && !race_lookup_due) begin
      req_valid  = 1;
      req_index  = INDEX_W'(directed_index);
      req_line   = directed_line;
      req_insert = directed_insert;
    end

    if (!new_lookups || race_lookup_due || directed_due) return;

    if ($urandom_range(99) < snoop_percent) begin
      int index;
      index = free_index(SNP_FIRST, EVICT_FIRST - SNP_FIRST);
      if (index >= 0) begin
        snp_valid = 1;
        snp_index = INDEX_W'(index);
        snp_line  = pick_line();
      end
    end

    // a woken request repeats its lookup, otherwise a new one
    if ($urandom_range(99) < issue_percent) begin
      int woken;
      woken = -1;
      for (int index = REQ_FIRST; index < SNP_FIRST; index++) begin
        if (phase[index] == WOKEN) begin
          woken = index;
          break;
        end
      end
      if (woken >= 0 && $urandom_range(1) == 0) begin
        req_valid  = 1;
        req_index  = INDEX_W'(woken);
        req_line   = entry_line[woken];
        req_insert = 0;
      end else begin
        int index;
        index = free_index(REQ_FIRST, SNP_FIRST - REQ_FIRST);
        if (index >= 0) begin
          req_valid  = 1;
          req_index  = INDEX_W'(index);
          req_line   = pick_line();
          req_insert = 1;
        end
      end
    end

    // completions and fills write the ways of active entries
    if (!race_write_due && walk_write_index < 0 && $urandom_range(99) < direct_percent) begin
      int index;
      index = $urandom_range(ENTRIES - 1);
      if (phase[index] == ACTIVE && holds[index].size() > 0 && kind_of[index] != KIND_WALK) begin
        hold_t  hold;
        entry_t mask;
        entry_t value;
        hold = holds[index][$urandom_range(holds[index].size()-1)];
        if ($urandom_range(29) == 0) begin
          mask  = '0;
          value = '0;
          value[36:35] = 2'd3;
        end else begin
          value = presence_write(mask);
        end
        upd_valid = 1;
        upd_cluster = 2'(hold.cluster);
        upd_set = SET_W'(hold.set);
        upd_way = WAY_W'(hold.way);
        upd_mask = mask;
        upd_value = value;
      end
    end
  endtask

  // handshakes of this cycle, once the inputs have settled
  task automatic settle();
    #1;
    if (dut.issue) issue_held.push_back('{cycle, dut.u_issue.hold});
    if (upd_valid && upd_ready) begin
      foreach (issue_held[position]) begin
        if (issue_held[position].at == cycle - 1 && dut.r_chain_reg && dut.r_set_reg == upd_set
            || issue_held[position].at == cycle - 2 && dut.e_chain_reg && dut.e_set_reg == upd_set)
          issue_held[position].held = 1;
      end
    end
    // The directory set of each scrub step, in walk order. The valid is sampled here, once this
    // cycle's inputs are driven, because a direct write offered now for the set holds the issue.
    if (dir_scrub_valid) begin
      if (directory_scrubs.size() == 0) fail("directory scrub without a scrub step");
      if (int'(dir_scrub_set) != directory_scrubs.pop_front())
        fail($sformatf("directory scrub of set %0h out of walk order", dir_scrub_set));
    end
    // a new lost home starts a new pass of the sweep
    if (dut.u_issue.u_walk.rise) sweep_reads.delete();
    if (snp_valid && snp_ready || dut.u_issue.scrub_valid && dut.u_issue.scrub_accept || dut.u_issue.walk_accept
        || req_valid && req_ready) begin
      lookups_accepted++;
      if (inject_on && inject_lookups > 0 && $urandom_range(inject_lookups - 1) == 0)
        injections_owed++;
    end
    if (snp_valid && snp_ready) begin
      int index;
      index = snp_index;
      phase[index] = IN_FLIGHT;
      cam_from[index] = WATCHDOG_CYCLES;
      kind_of[index] = KIND_SNOOP;
      entry_line[index] = snp_line;
      entry_inserting[index] = 1;
      accepted_lookups.push_back('{KIND_SNOOP, index, snp_line, set_of(snp_line), 1});
    end else if (dut.u_issue.scrub_valid && dut.u_issue.scrub_accept) begin
      accepted_lookups.push_back('{KIND_SCRUB, 0, '0, scrub_counter % SETS, 0});
      directory_scrubs.push_back(scrub_counter % (1 << `KMR_DIR_SET_W));
      scrub_counter++;
      scrub_lookups++;
      // a scrub read passes an offered request at most once in 16 cycles
      if (req_valid) begin
        if (cycle - last_scrub_before_request < 16)
          fail($sformatf("scrub reads passed requests %0d cycles apart",
                         cycle - last_scrub_before_request));
        last_scrub_before_request = cycle;
        scrubs_before_request++;
      end
    end else if (dut.u_issue.walk_accept) begin
      accepted_lookups.push_back('{KIND_WALK, 0, '0, int'(dut.u_issue.walk_set), 0});
      walk_lookups++;
      walk_reads[int'(dut.u_issue.walk_set)] = 1;
      if (dut.u_issue.u_walk.take_sweep && !dut.u_issue.u_walk.rise) begin
        if (sweep_reads.exists(int'(dut.u_issue.walk_set)))
          fail($sformatf("the sweep read set %0h twice in one pass", dut.u_issue.walk_set));
        sweep_reads[int'(dut.u_issue.walk_set)] = 1;
      end
    end else if (req_valid && req_ready) begin
      int index;
      index = req_index;
      if (req_insert) begin
        cam_from[index] = WATCHDOG_CYCLES;
        kind_of[index] = KIND_REQUEST;
        entry_line[index] = req_line;
        requester[index] = $urandom_range(CLUSTERS - 1);
      end
      entry_inserting[index] = req_insert;
      phase[index] = IN_FLIGHT;
      accepted_lookups.push_back('{KIND_REQUEST, index, req_line, set_of(req_line), req_insert});
      request_lookups++;
    end
    if (upd_valid && upd_ready) begin
      add_write(cycle + 1, ORDER_DIRECT, upd_cluster, upd_set, upd_way, upd_mask, upd_value);
      if (walk_write_index >= 0) begin
        walk_freed[walk_write_index] = 1;
        walk_freed_at[walk_write_index] = cycle;
      end
      if (race_write_due) race_write_cycle = cycle;
      if (race_write_due && end_on_write >= 0) begin
        ends_at[end_on_write] = cycle + 1;
        end_on_write = -1;
      end
      race_write_due = 0;
    end
    if (req_valid && req_ready && race_lookup_due) race_lookup_due = 0;
    if (req_valid && req_ready && directed_due) begin
      requester[directed_index] = directed_requester;
      directed_accepted[directed_index] = cycle;
      directed_due = 0;
    end else if (req_valid && req_ready && req_insert) begin
      action[req_index] = ACT_RANDOM;
    end
    if (snp_valid && snp_ready) action[snp_index] = ACT_RANDOM;
  endtask

  longint walk_lookups;
  bit walk_reads[int];
  bit sweep_reads[int];

  // the per-cycle work runs in one process, so that it is compiled once
  bit engine_on;
  bit allow_new;
  bit inject_on;
  bit inject_request;
  int inject_request_count;
  bit port_inject;
  int race_bit = -1;

  // injection per lookup: every accepted lookup owes an error with probability 1 / inject_lookups
  int inject_lookups;
  int injections_owed;
  longint lookups_accepted;

  // one directed race: a completion write and a lookup of the same entry in one cycle
  int race_cluster;
  int race_set;
  int race_way;
  bit race_write_due;
  bit race_lookup_due;
  entry_t race_mask;
  entry_t race_value;
  line_t race_line;

  always @(posedge clk) cycle <= cycle + 1;

  initial begin : engine
    engine_on = 0;
    inject_request = 0;
    race_way = -1;
    race_write_due = 0;
    race_lookup_due = 0;
    forever begin
      @(negedge clk);
      if (engine_on && !rst) begin
        observe();
        if (inject_request) begin
          if (race_way >= 0)
            try_inject(race_cluster, race_set, inject_request_count, race_way, race_bit);
          else
            try_inject($urandom_range(CLUSTERS - 1), $urandom_range(SETS - 1),
                       inject_request_count);
          inject_request = 0;
        end else if (inject_on && injections_owed > 0 && port_inject) begin
          if (may_arm()) begin
            // single and double flips take turns, so that both kinds are placed at this rate
            arm($urandom_range(CLUSTERS - 1), $urandom_range(ENTRY_W - 1), 1'(port_injections));
            injections_owed--;
          end
        end else if (inject_on && injections_owed > 0) begin
          int set;
          set = $urandom_range(1) ? hot_sets[$urandom_range(3)] : $urandom_range(SETS - 1);
          try_inject($urandom_range(CLUSTERS - 1), set, 1 + $urandom_range(1));
          if (inject_placed) injections_owed--;
        end else if (inject_on && inject_period > 0 && $urandom_range(inject_period - 1) == 0) begin
          int set;
          set = $urandom_range(1) ? hot_sets[$urandom_range(3)] : $urandom_range(SETS - 1);
          try_inject($urandom_range(CLUSTERS - 1), set, 1 + $urandom_range(1));
        end
        drive(allow_new);
        settle();
      end
    end
  end

  // configuration changes land between rising edges
  task automatic set_scrub(input int interval);
    @(negedge clk);
    cfg_scrub_interval = 24'(interval);
  endtask

  task automatic run(input longint count, input bit new_lookups, input bit inject);
    allow_new = new_lookups;
    inject_on = inject;
    engine_on = 1;
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int limit;
    allow_new = 0;
    inject_on = 0;
    limit = 0;
    while (accepted_lookups.size() > 0 || pending.size() > 0) begin
      @(posedge clk);
      if (++limit > 2000) fail("lookups did not drain");
    end
    repeat (20) @(posedge clk);
  endtask

  // every injected error not yet reported is found by the scrubber
  task automatic collect_errors();
    int limit;
    allow_new = 0;
    inject_on = 0;
    set_scrub(2);
    limit = 0;
    while (injected.size() > 0 || injected_later.size() > 0) begin
      @(posedge clk);
      if (++limit > 4096 * 8)
        fail($sformatf("%0d injected errors never reported", injected.size()));
    end
  endtask

  task automatic do_reset(input int length);
    @(negedge clk);
    engine_on = 0;
    rst = 1;
    repeat (length) begin
      @(negedge clk);
      // inputs toggle during reset and must be ignored
      snp_valid = 1'($urandom_range(1));
      req_valid = 1'($urandom_range(1));
      upd_valid = 1'($urandom_range(1));
      remove_valid = 1'($urandom_range(1));
      snp_line = pick_line();
      req_line = pick_line();
    end
    @(negedge clk);
    rst = 0;
    snp_valid = 0;
    req_valid = 0;
    upd_valid = 0;
    remove_valid = 0;
    dec_write_valid = '0;
    dec_hold_valid = '0;
    dec_evict_valid = 0;
    reset_model();
  endtask

  // the sweep ends within its bound, and a request offered all along is taken in the first cycle
  // after it
  task automatic wait_init();
    int waited;
    int index;
    waited = 0;
    index = free_index(REQ_FIRST, SNP_FIRST - REQ_FIRST);
    req_index = INDEX_W'(index);
    req_line = pick_line();
    req_insert = 1;
    req_valid = 1;
    busy_ways = '0;
    forever begin
      #1;
      if (init_done) break;
      if (req_ready || snp_ready || upd_ready) fail("a port took a transfer during the sweep");
      @(negedge clk);
      if (++waited > SWEEP + 4) fail($sformatf("sweep longer than %0d cycles", SWEEP + 4));
    end
    if (!req_ready) fail("request not taken in the first cycle after the sweep");
    kind_of[index] = KIND_REQUEST;
    cam_from[index] = WATCHDOG_CYCLES;
    entry_line[index] = req_line;
    entry_inserting[index] = 1;
    requester[index] = $urandom_range(CLUSTERS - 1);
    phase[index] = IN_FLIGHT;
    accepted_lookups.push_back('{KIND_REQUEST, index, req_line, set_of(req_line), 1});
    request_lookups++;
    first_accesses++;
    allow_new = 0;
    inject_on = 0;
    engine_on = 1;
  endtask

  int first_accesses;

  // reasons a lookup waits at issue, counted for the rate measurement only
  longint stall_hold;
  longint stall_image;
  longint stall_room;
  longint offered_idle;
  longint walk_waits;

  always @(negedge clk) begin
    if (!rst && dut.u_issue.c_valid_reg && dut.init_done && !dut.issue) begin
      if (dut.u_issue.same_set) stall_hold++;
      else if (dut.update_hold) stall_image++;
      else if (!dut.issue_room) stall_room++;
    end
    if (!rst && dut.u_issue.walk_active && !dut.u_issue.walk_valid) walk_waits++;
    if (!rst && engine_on && allow_new && !req_valid) offered_idle++;
  end

  // an error in an entry meets a partial completion write to it and a lookup of its line: a
  // double flip must drop the write, a single flip must take it and clear the flag
  int race_rounds;

  task automatic race(input int rounds);
    int placed;
    placed = 0;
    for (int round = 0; round < rounds * 20 && placed < rounds; round++) begin
      int hot;
      int cluster;
      int way;
      hot = $urandom_range(3);
      cluster = $urandom_range(CLUSTERS - 1);
      way = -1;
      /*verilator unroll_disable*/ for (int step = 0; step < WAYS; step++) begin
        int candidate;
        entry_t value;
        candidate = (round + step) % WAYS;
        value = value_at(key_of(cluster, hot_sets[hot], candidate));
        if ((value[36:35] == 1 || value[36:35] == 2) && err_at(
                key_of(cluster, hot_sets[hot], candidate)
            ) == ERR_NONE) begin
          way = candidate;
          break;
        end
      end
      if (way < 0) continue;
      race_cluster = cluster;
      race_set = hot_sets[hot];
      race_way = way;
      inject_request_count = 1 + (placed % 2);
      inject_request = 1;
      run(2, 0, 0);
      race_way = -1;
      if (!inject_placed) begin
        run(40, 0, 0);
        continue;
      end
      placed++;
      run(4, 0, 0);
      race_line = line_of(value_at(key_of(cluster, race_set, way)) [26:0], race_set);
      race_mask = '0;
      race_mask[34:27] = '1;
      race_value = '0;
      race_value[34:27] = 8'(1 << $urandom_range(7));
      race_way = way;
      race_write_due = 1;
      race_lookup_due = 1;
      run(1, 1, 0);
      while (race_write_due || race_lookup_due) run(1, 1, 0);
      race_way = -1;
      run(140, 0, 0);
    end
    race_rounds = placed;
  endtask

  // directed steps
  task automatic offer(input int index, input line_t line, input bit insert, input int cluster,
                       input int act);
    int waited;
    action[index] = act;
    directed_seen[index] = 0;
    directed_index = index;
    directed_line = line;
    directed_insert = insert;
    directed_requester = cluster;
    directed_due = 1;
    waited = 0;
    while (directed_due || !directed_seen[index]) begin
      run(1, 0, 0);
      if (++waited > 400) fail($sformatf("directed lookup of entry %0d never recorded", index));
    end
  endtask

  task automatic finish_entry(input int index);
    int waited;
    ends_at[index] = cycle;
    waited = 0;
    while (phase[index] != FREE) begin
      run(1, 0, 0);
      if (++waited > 400) fail($sformatf("entry %0d never removed", index));
    end
    // the model takes writes a few cycles after their decision
    run(4, 0, 0);
  endtask

  function automatic int entries_in_use();
    int count;
    count = 0;
    for (int index = 0; index < ENTRIES; index++) if (phase[index] != FREE) count++;
    return count;
  endfunction

  // the first access after the sweep has ended, so the directed entries start from an empty table
  task automatic quiet();
    int waited;
    waited = 0;
    drain();
    while (entries_in_use() > 0) begin
      // a request woken without traffic repeats its lookup as it would with traffic
      if (!directed_due) begin
        /*verilator unroll_disable*/ for (int index = REQ_FIRST; index < SNP_FIRST; index++) begin
          if (phase[index] == WOKEN) begin
            directed_index = index;
            directed_line = entry_line[index];
            directed_insert = 0;
            directed_requester = requester[index];
            directed_due = 1;
            break;
          end
        end
      end
      /*verilator unroll_disable*/ for (int index = 0; index < ENTRIES; index++) begin
        if (phase[index] == ACTIVE && ends_at[index] > cycle) ends_at[index] = cycle;
      end
      run(1, 0, 0);
      if (++waited > 2000) fail("entries did not end before the directed steps");
    end
    run(20, 0, 0);
  endtask

  // a double flip in one way, placed once no write of the set is near
  task automatic inject_lost(input int cluster, input int set, input int way,
                             input int chosen_bit = -1);
    int tries;
    tries = 0;
    if (way < 0) fail("no way to place an error in");
    do begin
      race_cluster = cluster;
      race_set = set;
      race_way = way;
      race_bit = chosen_bit;
      inject_request_count = 2;
      inject_request = 1;
      run(1, 0, 0);
      race_way = -1;
      race_bit = -1;
      if (!inject_placed) run(20, 0, 0);
      if (++tries > 20) fail($sformatf("no error placed in cluster %0d set %0h way %0d", cluster, set, way));
    end while (!inject_placed);
  endtask

  task automatic count_write(input int cluster, input int set);
    race_cluster = cluster;
    race_set = set;
    race_way = 0;
    race_mask = '0;
    race_value = '0;
    race_value[36:35] = 2'd3;
    race_write_due = 1;
    while (race_write_due) run(1, 0, 0);
    race_way = -1;
  endtask

  // way of the lowest valid entry of a set in the model
  function automatic int model_way_of(input int cluster, input int set, input line_t line);
    /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
      entry_t value;
      value = value_at(key_of(cluster, set, way));
      if ((value[36:35] == 1 || value[36:35] == 2) && value[26:0] == tag_of(line)) return way;
    end
    return -1;
  endfunction

  // every way of the set but one held by a kept request of the cluster, the last one by line
  // last, whose request ends
  int next_directed;

  task automatic fill_set(input int cluster, input int set, input line_t last);
    /*verilator unroll_disable*/ for (int way = 0; way < WAYS - 1; way++) begin
      offer(next_directed, line_of(random_tag(), set), 1, cluster, ACT_KEEP);
      next_directed++;
    end
    offer(next_directed, last, 1, cluster, ACT_END);
    finish_entry(next_directed);
    next_directed++;
  endtask

  task automatic victim_parked();
    int set;
    int way;
    line_t parked;
    line_t fresh;
    set = hot_sets[0];
    parked = line_of(random_tag(), set);
    fresh = line_of(random_tag(), set);
    next_directed = 0;
    fill_set(0, set, parked);
    way = model_way_of(0, set, parked);
    if (way < 0) fail("the parked line has no entry");

    // the request of the line parks in another cluster, then a new line needs the set
    offer(next_directed, parked, 1, 1, ACT_PARK);
    offer(next_directed + 1, fresh, 1, 0, ACT_PARK);
    if (directed_victim_valid[next_directed+1][0])
      fail("the entry of a line whose request is parked was chosen as victim");

    // once the parked request ends, its entry is the victim of the repeated lookup
    finish_entry(next_directed);
    offer(next_directed + 1, fresh, 0, 0, ACT_PARK);
    if (!directed_victim_valid[next_directed+1][0]
        || int'(directed_victim_way[next_directed+1][0+:WAY_W]) != way)
      fail("the entry of the ended request was not the victim");
  endtask

  task automatic victim_evicting();
    int set;
    int way;
    line_t shared;
    line_t first;
    line_t second;
    set = hot_sets[0];
    shared = line_of(random_tag(), set);
    first = line_of(random_tag(), set);
    second = line_of(random_tag(), set);
    next_directed = 0;
    fill_set(0, set, shared);
    fill_set(2, set, shared);
    way = model_way_of(2, set, shared);
    if (way < 0 || model_way_of(0, set, shared) < 0) fail("the shared line has not two entries");

    // the eviction of the line from cluster 0 is in its back-invalidation when cluster 2 needs a way
    evictions_kept = 1;
    last_evict_index = -1;
    offer(next_directed, first, 1, 0, ACT_KEEP);
    if (last_evict_index < 0 || entry_line[last_evict_index] != shared)
      fail("the shared line was not evicted from cluster 0");
    offer(next_directed + 1, second, 1, 2, ACT_PARK);
    if (directed_victim_valid[next_directed+1][2])
      fail("the entry of a line under eviction was chosen as victim");

    finish_entry(last_evict_index);
    evictions_kept = 0;
    offer(next_directed + 1, second, 0, 2, ACT_PARK);
    if (!directed_victim_valid[next_directed+1][2]
        || int'(directed_victim_way[next_directed+1][2*WAY_W+:WAY_W]) != way)
      fail("the entry of the ended eviction was not the victim");
  endtask

  // lines lost while a broadcast snoop of the set lowers the count
  task automatic count_race();
    int set;
    line_t lines[3];
    set = hot_sets[1];
    next_directed = 0;
    for (int line = 0; line < 3; line++) begin
      lines[line] = line_of(random_tag(), set);
      offer(next_directed, lines[line], 1, 0, ACT_END);
      finish_entry(next_directed);
    end
    run(130, 0, 0);
    inject_lost(0, set, model_way_of(0, set, lines[0]));
    offer(next_directed, line_of(random_tag(), set), 1, 3, ACT_END);
    finish_entry(next_directed);
    offer(next_directed, line_of(random_tag(), set), 1, 3, ACT_END);
    if (!directed_bcast_valid[next_directed][0] || directed_bcast_count[next_directed][7:0] != 1)
      fail("the first lost line did not make a broadcast way with count 1");
    finish_entry(next_directed);

    // two more lines lost within a few cycles while the count is lowered
    run(130, 0, 0);
    inject_lost(0, set, model_way_of(0, set, lines[1]));
    inject_lost(0, set, model_way_of(0, set, lines[2]));
    fork
      count_write(0, set);
      offer(next_directed, line_of(random_tag(), set), 1, 3, ACT_END);
    join
    finish_entry(next_directed);
    run(40, 0, 0);
    for (int remaining = 2; remaining >= 0; remaining--) begin
      offer(next_directed, line_of(random_tag(), set), 1, 3, ACT_END);
      finish_entry(next_directed);
      if (remaining > 0 && (!directed_bcast_valid[next_directed][0]
          || int'(directed_bcast_count[next_directed][7:0]) != remaining))
        fail($sformatf("broadcast count %0d valid %0b, expected %0d", directed_bcast_count[
             next_directed][7:0], directed_bcast_valid[next_directed][0], remaining));
      if (remaining == 0 && directed_bcast_valid[next_directed][0])
        fail("broadcast way kept after every lost line was accounted for");
      if (remaining > 0) count_write(0, set);
      run(40, 0, 0);
    end
  endtask

  // two ways of a set without a broadcast way lost together
  task automatic two_lost();
    int set;
    int ways[2];
    line_t lines[2];
    set = hot_sets[2];
    next_directed = 0;
    for (int line = 0; line < 2; line++) begin
      lines[line] = line_of(random_tag(), set);
      offer(next_directed, lines[line], 1, 1, ACT_END);
      finish_entry(next_directed);
      ways[line] = model_way_of(1, set, lines[line]);
    end
    run(130, 0, 0);
    inject_lost(1, set, ways[0]);
    inject_lost(1, set, ways[1]);
    run(4, 0, 0);
    offer(next_directed, line_of(random_tag(), set), 1, 0, ACT_END);
    if (!directed_bad[next_directed][WAYS+ways[0]] || !directed_bad[next_directed][WAYS+ways[1]])
      fail("the two lost ways were not reported");
    finish_entry(next_directed);
    run(40, 0, 0);
    offer(next_directed, line_of(random_tag(), set), 1, 0, ACT_END);
    if (!directed_bcast_valid[next_directed][1]
        || int'(directed_bcast_way[next_directed][WAY_W+:WAY_W]) != (ways[0] < ways[1] ? ways[0] : ways[1])
        || directed_bcast_count[next_directed][15:8] != 2)
      fail("two lost ways did not make one broadcast way with count 2");
    finish_entry(next_directed);
  endtask

  // the broadcast way of a set becomes uncorrectable, once with both state bits flipped so that
  // it reads as a free way, once with two bits at random
  task automatic bcast_lost();
    next_directed = 0;
    for (int round = 0; round < 2; round++) begin
      int cluster;
      int other;
      int set;
      int bcast_way;
      line_t lines[3];
      cluster = round == 0 ? 2 : 3;
      other = (cluster + 1) % CLUSTERS;
      set = hot_sets[round == 0 ? 3 : 2];

      // three lines whose tags are far from a broadcast way, lost one after another
      for (int line = 0; line < 3; line++) begin
        lines[line] = line_of(random_tag() | 27'h0ff_ff00, set);
        offer(next_directed, lines[line], 1, cluster, ACT_END);
        finish_entry(next_directed);
      end
      run(130, 0, 0);
      for (int line = 0; line < 3; line++) begin
        inject_lost(cluster, set, model_way_of(cluster, set, lines[line]));
        offer(next_directed, line_of(random_tag(), set), 1, other, ACT_END);
        finish_entry(next_directed);
        run(130, 0, 0);
      end
      offer(next_directed, line_of(random_tag(), set), 1, other, ACT_END);
      if (!directed_bcast_valid[next_directed][cluster]
          || directed_bcast_count[next_directed][cluster*8+:8] != 3)
        fail("three lost lines did not make a broadcast way with count 3");
      bcast_way = int'(directed_bcast_way[next_directed][cluster*WAY_W+:WAY_W]);
      finish_entry(next_directed);
      run(130, 0, 0);

      // the lookup that finds the lost broadcast way sees no broadcast way, only the error
      inject_lost(cluster, set, bcast_way, round == 0 ? 35 : -1);
      offer(next_directed, line_of(random_tag(), set), 1, other, ACT_END);
      if (!directed_bad[next_directed][cluster*WAYS+bcast_way]
          || directed_bcast_valid[next_directed][cluster])
        fail("the lost broadcast way was not reported as uncorrectable");
      finish_entry(next_directed);
      run(40, 0, 0);

      // its rewrite keeps the way as the broadcast way with the count saturated
      offer(next_directed, line_of(random_tag(), set), 1, other, ACT_END);
      if (!directed_bcast_valid[next_directed][cluster]
          || int'(directed_bcast_way[next_directed][cluster*WAY_W+:WAY_W]) != bcast_way
          || directed_bcast_count[next_directed][cluster*8+:8] != 8'd255)
        fail($sformatf(
             "lost broadcast way: broadcast way %0b %0d count %0d, expected way %0d count 255",
             directed_bcast_valid[next_directed][cluster],
             directed_bcast_way[next_directed][cluster*WAY_W+:WAY_W],
             directed_bcast_count[next_directed][cluster*8+:8],
             bcast_way
             ));
      finish_entry(next_directed);

      // a saturated count is never lowered
      count_write(cluster, set);
      run(40, 0, 0);
      offer(next_directed, line_of(random_tag(), set), 1, other, ACT_END);
      if (!directed_bcast_valid[next_directed][cluster]
          || directed_bcast_count[next_directed][cluster*8+:8] != 8'd255)
        fail("a count write lowered a saturated count");
      finish_entry(next_directed);
      run(40, 0, 0);
    end
  endtask

  // A free way whose double error leaves it within two bits of a broadcast way cannot be told
  // from a lost broadcast way, so its set takes the count 255 and keeps it until reset.
  task automatic free_lost();
    int set;
    int way;
    set = hot_sets[2];
    way = $urandom_range(WAYS - 1);
    next_directed = 0;
    inject_lost(2, set, way, $urandom_range(6));
    offer(next_directed, line_of(random_tag(), set), 1, 0, ACT_END);
    if (!directed_bad[next_directed][2*WAYS+way]) fail("the free way with a double error was not seen");
    finish_entry(next_directed);
    run(40, 0, 0);
    for (int round = 0; round < 2; round++) begin
      offer(next_directed, line_of(random_tag(), set), 1, 0, ACT_END);
      if (!directed_bcast_valid[next_directed][2]
          || int'(directed_bcast_way[next_directed][2*WAY_W+:WAY_W]) != way
          || directed_bcast_count[next_directed][2*8+:8] != 8'd255)
        fail($sformatf("free way %0d lost: broadcast way %0b %0d count %0d, expected count 255",
                       way, directed_bcast_valid[next_directed][2],
                       directed_bcast_way[next_directed][2*WAY_W+:WAY_W],
                       directed_bcast_count[next_directed][2*8+:8]));
      finish_entry(next_directed);
      count_write(2, set);
      run(40, 0, 0);
    end
  endtask

  // A completion write that frees a line (state I) is seen by every lookup of the line taken in
  // the same cycle as the write or later, whatever the gap.
  task automatic free_gap();
    int set;
    int freed_seen;
    set = hot_sets[1];
    next_directed = 0;
    freed_seen = 0;
    for (int round = 0; round < 26; round++) begin
      int gap;
      int cluster;
      int way;
      line_t line;
      gap = round % 13;
      cluster = round % CLUSTERS;
      line = line_of(random_tag(), set);
      offer(next_directed, line, 1, cluster, ACT_END);
      finish_entry(next_directed);
      run(30, 0, 0);
      way = model_way_of(cluster, set, line);
      if (way < 0) fail("the line to be freed has no entry");
      race_cluster = cluster;
      race_set = set;
      race_way = way;
      race_mask = '0;
      race_mask[36:35] = '1;
      race_value = '0;
      race_write_due = 1;
      if (gap > 0) run(gap, 0, 0);
      offer(next_directed, line, 1, cluster, ACT_END);
      if (directed_accepted[next_directed] >= race_write_cycle && !race_write_due) begin
        freed_seen++;
        if (directed_hit[next_directed][cluster])
          fail($sformatf(
               "lookup taken %0d cycles after the write that freed its line still found way %0d",
               directed_accepted[next_directed] - race_write_cycle, way));
      end
      finish_entry(next_directed);
      while (race_write_due) run(1, 0, 0);
      race_way = -1;
      run(30, 0, 0);
    end
    if (freed_seen < 20) fail($sformatf("only %0d lookups followed their free write", freed_seen));
    $display("lookups after a free write of their line %0d", freed_seen);
  endtask

  // Link-down walk: every valid way of a lost home is handed over and freed, every set is read,
  // and the walk ends within 4,096 + 2M + 32K cycles of the last containment, M being the larger
  // of the lost ways of the slice and the largest number of copies held in one of its clusters,
  // and K the most lost ways of one set, then. With traffic, requests and snoops keep coming, and
  // the ways and cam entries of operations in flight hold the walk back.
  int densest;

  function automatic int lost_ways(input logic [3:0] lost);
    int count;
    int in_set[int];
    count = 0;
    densest = 0;
    /*verilator unroll_disable*/ for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
      for (int set = 0; set < SETS; set++) begin
        /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
          int key;
          entry_t value;
          key = key_of(cluster, set, way);
          value = value_at(key);
          if (!bad_at(key) && (value[36:35] == 1 || value[36:35] == 2) && lost[value[26:25]])
          begin
            count++;
            in_set[set] = in_set.exists(set) ? in_set[set] + 1 : 1;
            if (in_set[set] > densest) densest = in_set[set];
          end
        end
      end
    end
    return count;
  endfunction

  function automatic int largest_copies();
    int largest;
    largest = 0;
    /*verilator unroll_disable*/ for (int cluster = 0; cluster < CLUSTERS; cluster++) begin
      int copies;
      copies = 0;
      for (int set = 0; set < SETS; set++) begin
        /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
          entry_t value;
          value = value_at(key_of(cluster, set, way));
          if (value[36:35] == 1 || value[36:35] == 2) copies += $countones(value[34:27]);
        end
      end
      if (copies > largest) largest = copies;
    end
    return largest;
  endfunction

  task automatic walk_run(input bit traffic, input int downs, input int first_link = -1);
    int links[$];
    int copies;
    int lost_before;
    int bound;
    longint start;
    longint taken_before;
    longint lookups_before;
    links = '{0, 1, 2};
    links.shuffle();
    if (first_link >= 0) links = '{first_link, (first_link + 1) % 3, (first_link + 2) % 3};
    for (int down = 0; down < downs; down++) begin
      if (down > 0) run(200 + $urandom_range(1500), traffic, 0);
      copies = largest_copies();
      link_down_want[links[down]] = 1;
      lost_before = lost_ways(lost_of(link_down_want));
      start = cycle;
      walk_reads.delete();
      taken_before = walk_taken;
      lookups_before = walk_lookups;
      $display("link %0d down at cycle %0d: %0d lost ways, P %0d", links[down], cycle,
               lost_before, copies);
      run(4, traffic, 0);
      if (!dut.u_issue.walk_active) fail("no walk after the containment");
    end
    bound = 4096 + 2 * (lost_before > copies ? lost_before : copies) + 32 * densest;
    stall_hold = 0;
    stall_image = 0;
    stall_room = 0;
    walk_waits = 0;
    while (dut.u_issue.walk_active) begin
      run(1, traffic, 0);
      if (cycle - start > bound)
        fail($sformatf({"walk not done within %0d cycles: %0d lost ways left, %0d walk lookups, ",
                        "%0d ways taken, issue stalls %0d %0d %0d, walk waiting %0d"}, bound,
                       lost_ways(lost_of(link_down_want)), walk_lookups - lookups_before,
                       walk_taken - taken_before, stall_hold, stall_image, stall_room,
                       walk_waits));
    end
    $display(
        "MEASURED walk_cycles %0d bound %0d (W %0d, P %0d, K %0d), walk lookups %0d, ways taken %0d",
        cycle - start, bound, lost_before, copies, densest, walk_lookups - lookups_before,
        walk_taken - taken_before);
    $display("issue stalls: same set %0d, update pending %0d, queue room %0d; walk waiting %0d",
             stall_hold, stall_image, stall_room, walk_waits);
    if (walk_reads.size() != SETS || sweep_reads.size() != SETS)
      fail($sformatf("the walk read %0d of %0d sets, %0d of them in its sweep", walk_reads.size(),
                     SETS, sweep_reads.size()));
    if (lost_before < 100) fail($sformatf("only %0d lost ways to walk", lost_before));
    run(4, traffic, 0);
    drain();
    run(100, 0, 0);
    if (lost_ways(lost_of(link_down_want)) != 0)
      fail($sformatf("%0d ways of a lost home left after the walk",
                     lost_ways(lost_of(link_down_want))));
  endtask

  // Every way of some sets holds a line of the home that is then lost, in all four clusters of
  // three sets in four and in one to three clusters of the others, so the lost ways of the slice
  // outnumber the copies of any one cluster. With a broadcast way, one cluster of each set keeps a
  // broadcast way with a count in place of one line, and the walk leaves it as it was.
  localparam int FULL_SETS = 160;

  task automatic fill_way(input int cluster, input int set, input int way, input entry_t value);
    race_cluster = cluster;
    race_set = set;
    race_way = way;
    race_mask = '1;
    race_value = value;
    race_write_due = 1;
    while (race_write_due) run(1, 0, 0);
    race_way = -1;
  endtask

  task automatic walk_full(input bit traffic, input bit bcast);
    int link;
    int home;
    int sets[$];
    int bcast_keys[$];
    entry_t bcast_values[$];
    link = $urandom_range(2);
    home = (SOCKET + link + 1) % 4;
    for (int set = 0; set < SETS - 1; set++) sets.push_back(set);
    sets.shuffle();
    // the last set of the first pass is full, so its ways are taken after the sweep has ended
    sets.push_front(SETS - 1);
    /*verilator unroll_disable*/ for (int position = 0; position < FULL_SETS; position++) begin
      int set;
      int clusters;
      set = sets[position];
      clusters = position % 4 != 3 ? CLUSTERS : 1 + $urandom_range(CLUSTERS - 2);
      /*verilator unroll_disable*/ for (int cluster = 0; cluster < clusters; cluster++) begin
        int bcast_way;
        bcast_way = bcast && cluster == position % clusters ? $urandom_range(WAYS - 1) : -1;
        /*verilator unroll_disable*/ for (int way = 0; way < WAYS; way++) begin
          entry_t value;
          value = '0;
          if (way == bcast_way) begin
            value[36:35] = 2'd3;
            value[7:0] = 8'(1 + $urandom_range(253));
            bcast_keys.push_back(key_of(cluster, set, way));
            bcast_values.push_back(value);
          end else begin
            value[36:35] = 2'(1 + $urandom_range(1));
            value[34:27] = 8'(1 << $urandom_range(7));
            value[26:0] = 27'(home) << 25 | 27'($urandom_range(20'hf_ffff)) << 5 | 27'h100
                | 27'(way);
          end
          fill_way(cluster, set, way, value);
        end
      end
    end
    drain();
    run(20, 0, 0);
    walk_run(traffic, 1, link);
    foreach (bcast_keys[position]) begin
      if (value_at(bcast_keys[position]) != bcast_values[position])
        fail($sformatf("broadcast way %0d changed from %h to %h by the walk", bcast_keys[position],
                       bcast_values[position], value_at(bcast_keys[position])));
    end
    if (bcast && bcast_keys.size() < FULL_SETS / 2)
      fail($sformatf("only %0d broadcast ways placed", bcast_keys.size()));
    $display("broadcast ways kept %0d", bcast_keys.size());
  endtask

  // An operation whose last completion write changes the presence bits of its way ends in the
  // first cycle after the write is taken, while a request of another line of the set, whose only
  // possible victim is that way, is offered from eight cycles before the write to eight after.
  // The request either finds the way busy or reads the written presence bits.
  task automatic end_gap();
    int set;
    int cluster;
    int way;
    int holder;
    int request;
    int busy_seen;
    int victim_seen;
    line_t last;
    set = hot_sets[2];
    cluster = 1;
    next_directed = 0;
    remove_percent = 100;
    last = line_of(random_tag(), set);
    fill_set(cluster, set, last);
    way = model_way_of(cluster, set, last);
    if (way < 0) fail("the ended line has no entry");
    holder = next_directed;
    request = next_directed + 1;
    busy_seen = 0;
    victim_seen = 0;
    for (int round = 0; round < 34; round++) begin
      int gap;
      logic [CORES-1:0] written;
      gap = round % 17 - 8;
      offer(holder, last, 1, cluster, ACT_KEEP);
      run(20, 0, 0);
      written = 8'(1 << (round % CORES)) | 8'(1 << ((round + 3) % CORES));
      race_cluster = cluster;
      race_set = set;
      race_way = way;
      race_mask = '0;
      race_mask[34:27] = '1;
      race_value = '0;
      race_value[34:27] = written;
      end_on_write = holder;
      action[request] = ACT_PARK;
      directed_seen[request] = 0;
      directed_index = request;
      directed_line = line_of(random_tag(), set);
      directed_insert = 1;
      directed_requester = cluster;
      if (gap < 0) begin
        directed_due = 1;
        run(-gap, 0, 0);
        race_write_due = 1;
      end else begin
        race_write_due = 1;
        run(gap, 0, 0);
        directed_due = 1;
      end
      for (int waited = 0; directed_due || race_write_due || !directed_seen[request]
           || phase[holder] != FREE; waited++) begin
        run(1, 0, 0);
        if (waited > 400) fail("the directed request or the ending operation did not finish");
      end
      race_way = -1;
      if (directed_victim_valid[request][cluster]) begin
        victim_seen++;
        if (int'(directed_victim_way[request][cluster*WAY_W+:WAY_W]) != way)
          fail($sformatf("victim way %0d, the only candidate is %0d",
                         directed_victim_way[request][cluster*WAY_W+:WAY_W], way));
        if (directed_victim_presence[request][cluster*CORES+:CORES] != written)
          fail($sformatf(
               "request accepted %0d cycles after the ending write took way %0d with presence %h, written %h",
               directed_accepted[request] - race_write_cycle, way,
               directed_victim_presence[request][cluster*CORES+:CORES], written));
      end else begin
        busy_seen++;
      end
      finish_entry(request);
      run(10, 0, 0);
    end
    $display("ending operation: victim with the written presence %0d, way busy %0d", victim_seen,
             busy_seen);
    if (victim_seen < 8 || busy_seen < 4)
      fail("the gaps did not cover both outcomes");
  endtask

  task automatic direct_write(input int cluster, input int set, input int way, input entry_t mask,
                              input entry_t value);
    race_cluster = cluster;
    race_set = set;
    race_way = way;
    race_mask = mask;
    race_value = value;
    race_write_due = 1;
    while (race_write_due) run(1, 0, 0);
    race_way = -1;
    run(20, 0, 0);
  endtask

  // The armed error passes over writes that leave their way as it was and goes into the first
  // one that changes it. An arm beyond the entry width is never taken, and a double error on the
  // top check bit wraps to bit 0.
  task automatic inject_choice();
    int set;
    int way;
    int free_way;
    line_t line;
    entry_t mask;
    entry_t value;
    entry_t current;
    set = hot_sets[0];
    next_directed = 0;
    line = line_of(random_tag(), set);
    offer(next_directed, line, 1, 1, ACT_END);
    finish_entry(next_directed);
    next_directed++;
    run(40, 0, 0);
    way = model_way_of(1, set, line);
    if (way < 0) fail("the directed line has no entry");
    free_way = -1;
    for (int other = WAYS - 1; other >= 0; other--) begin
      current = value_at(key_of(1, set, other));
      if (current[36:35] == 2'd0) free_way = other;
    end
    if (free_way < 0) fail("the directed set has no free way");

    arm(1, $urandom_range(ENTRY_W - 1), 0);
    count_write(1, set);
    run(20, 0, 0);
    mask = '0;
    mask[34:27] = '1;
    value = '0;
    value[34:27] = 8'hff;
    direct_write(1, set, free_way, mask, value);
    current = value_at(key_of(1, set, way));
    value[34:27] = current[34:27];
    direct_write(1, set, way, mask, value);
    if (arm_taken) fail("an armed error went into a write that left its way unchanged");
    value[34:27] = current[34:27] ^ 8'h81;
    direct_write(1, set, way, mask, value);
    if (!arm_taken || arm_set) fail("the armed error did not go into the write that changed the way");
    offer(next_directed, line, 1, 2, ACT_END);
    finish_entry(next_directed);
    next_directed++;

    arm(2, ENTRY_W + $urandom_range(63 - ENTRY_W), 1);
    offer(next_directed, line_of(random_tag(), set), 1, 2, ACT_END);
    finish_entry(next_directed);
    next_directed++;
    run(40, 0, 0);
    if (arm_taken) fail("an arm beyond the entry width was taken");
    disarm();
    run(2, 0, 0);

    line = line_of(random_tag(), set);
    arm(3, ENTRY_W - 1, 1);
    offer(next_directed, line, 1, 3, ACT_END);
    finish_entry(next_directed);
    next_directed++;
    run(20, 0, 0);
    if (!arm_taken || arm_set) fail("the double error was not placed");
    way = model_way_of(3, set, line);
    if (way < 0) fail("the line with the double error has no entry");
    offer(next_directed, line_of(random_tag(), set), 1, 0, ACT_END);
    if (!directed_bad[next_directed][3*WAYS+way])
      fail("the double error on the top check bit and bit 0 was not uncorrectable");
    finish_entry(next_directed);
  endtask

  // An armed error goes into the broadcast way when a count write rewrites it, and when a lookup
  // that finds a lost way makes it. Either way the broadcast way is then lost with its count, and
  // the next rewrite saturates the count.
  task automatic inject_bcast();
    next_directed = 0;
    for (int round = 0; round < 2; round++) begin
      int cluster;
      int other;
      int set;
      int bcast_way;
      int lost_way;
      line_t lines[2];
      cluster = round == 0 ? 1 : 2;
      other = (cluster + 2) % CLUSTERS;
      set = hot_sets[round == 0 ? 1 : 3];
      for (int line = 0; line < 2; line++) begin
        lines[line] = line_of(random_tag(), set);
        offer(next_directed, lines[line], 1, cluster, ACT_END);
        finish_entry(next_directed);
      end
      run(130, 0, 0);

      lost_way = model_way_of(cluster, set, lines[0]);
      inject_lost(cluster, set, lost_way);
      if (round == 1) arm(cluster, $urandom_range(ENTRY_W - 1), 1);
      offer(next_directed, line_of(random_tag(), set), 1, other, ACT_END);
      finish_entry(next_directed);
      run(40, 0, 0);
      if (round == 0) begin
        inject_lost(cluster, set, model_way_of(cluster, set, lines[1]));
        offer(next_directed, line_of(random_tag(), set), 1, other, ACT_END);
        finish_entry(next_directed);
        run(40, 0, 0);
        offer(next_directed, line_of(random_tag(), set), 1, other, ACT_END);
        if (!directed_bcast_valid[next_directed][cluster]
            || directed_bcast_count[next_directed][cluster*8+:8] != 2)
          fail("two lost lines did not make a broadcast way with count 2");
        bcast_way = int'(directed_bcast_way[next_directed][cluster*WAY_W+:WAY_W]);
        finish_entry(next_directed);
        run(40, 0, 0);
        arm(cluster, $urandom_range(ENTRY_W - 1), 1);
        count_write(cluster, set);
        run(40, 0, 0);
      end else begin
        bcast_way = lost_way;
      end
      if (!arm_taken || arm_set)
        fail($sformatf("the armed error did not go into the broadcast way of cluster %0d", cluster));
      disarm();
      run(2, 0, 0);

      offer(next_directed, line_of(random_tag(), set), 1, other, ACT_END);
      if (!directed_bad[next_directed][cluster*WAYS+bcast_way]
          || directed_bcast_valid[next_directed][cluster])
        fail("the broadcast way with the armed error was not uncorrectable");
      finish_entry(next_directed);
      run(40, 0, 0);
      offer(next_directed, line_of(random_tag(), set), 1, other, ACT_END);
      if (!directed_bcast_valid[next_directed][cluster]
          || directed_bcast_count[next_directed][cluster*8+:8] != 8'd255)
        fail("the lost broadcast way did not saturate the count");
      finish_entry(next_directed);
      run(40, 0, 0);
    end
  endtask

  // main
  initial begin
    longint start_cycle;
    longint start_lookups;
    longint start_scrubs;
    longint start_passes;
    longint start_stalls;
    longint stalls;
    real rate;
    real scrub_rate;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_limit)) cycles_limit = 20000;
    void'($urandom(seed));
    issue_percent = 70;
    snoop_percent = 20;
    direct_percent = 40;
    inject_period = 0;
    inject_lookups = 0;
    injections_owed = 0;
    port_inject = 0;
    port_injections = 0;
    port_candidates_passed = 0;
    disarm_cycle = -1;
    inject_cluster = '0;
    inject_bit = '0;
    inject_double = 0;
    hot_percent = 50;
    life = 60;
    remove_percent = 75;
    cfg_scrub_interval = 0;
    first_accesses = 0;
    for (int hot = 0; hot < 4; hot++) begin
      hot_sets[hot] = $urandom_range(SETS - 1);
      // the second hot set shares the bank of the first
      if (hot == 1)
        hot_sets[hot] = (hot_sets[0] + BANKS * (1 + $urandom_range(SETS / BANKS - 2))) % SETS;
      for (int line = 0; line < 48; line++) begin
        hot_lines[hot][line] = line_of(random_tag(), hot_sets[hot]);
      end
    end

    records_seen = 0;
    chain_only_records = 0;
    snp_valid = 0;
    req_valid = 0;
    upd_valid = 0;
    remove_valid = 0;
    busy_ways = '0;
    dec_write_valid = '0;
    dec_hold_valid = '0;
    dec_evict_valid = 0;
    dec_walk_taken = '0;
    link_down = '0;
    walk_take_percent = 100;
    walk_one_take = 0;
    reset_model();
    rst = 1;
    do_reset(5);
    wait_init();

    case (mode)
      "random": begin
        inject_period = 400;
        set_scrub(64);
        run(cycles_limit, 1, 1);
        drain();
        collect_errors();
      end
      "alias": begin
        hot_percent   = 100;
        snoop_percent = 30;
        run(cycles_limit, 1, 0);
        drain();
        if (evict_fixups == 0) fail("no eviction went ahead of a lookup in flight");
      end
      "ecc": begin
        hot_percent   = 80;
        inject_period = 30;
        set_scrub(16);
        run(cycles_limit, 1, 1);
        drain();
        collect_errors();
        if (single_flips < 10 || injections_placed - single_flips < 10)
          fail($sformatf(
               "only %0d single and %0d double flips placed",
               single_flips,
               injections_placed - single_flips
               ));
      end
      "scrub": begin
        // the scrubber alone finds errors in sets that no lookup reads
        run(200, 0, 0);
        for (int count = 0; count < 60; count++) begin
          inject_request_count = 1 + $urandom_range(1);
          inject_request = 1;
          run(3, 0, 0);
        end
        set_scrub(3);
        run(4096 * 4 + 200, 0, 0);
        if (injected.size() > 0)
          fail($sformatf("scrub walk left %0d errors unreported", injected.size()));
        if (injections_placed < 40) fail($sformatf("only %0d errors injected", injections_placed));
      end
      "reset": begin
        inject_period = 300;
        set_scrub(32);
        for (int round = 0; round < 4; round++) begin
          run(cycles_limit / 4, 1, 1);
          do_reset(1 + $urandom_range(6));
          wait_init();
        end
        run(2000, 1, 1);
        drain();
        if (first_accesses != 5) fail("a first access after a sweep was not made");
      end
      "race": begin
        hot_percent = 100;
        run(cycles_limit, 1, 0);
        drain();
        run(130, 0, 0);
        race(40);
        drain();
        collect_errors();
        if (race_rounds < 30) fail($sformatf("only %0d races placed", race_rounds));
      end
      "rate": begin
        // conflict-free: fresh random lines offered in every cycle, entries end soon
        issue_percent = 100;
        snoop_percent = 0;
        direct_percent = 100;
        hot_percent = 0;
        life = 16;
        remove_percent = 100;
        run(2000, 1, 0);
        stall_hold = 0;
        stall_image = 0;
        stall_room = 0;
        offered_idle = 0;
        start_cycle = cycle;
        start_lookups = request_lookups;
        run(cycles_limit, 1, 0);
        rate = real'(request_lookups - start_lookups) / real'(cycle - start_cycle);
        $display("MEASURED engine_lookup_rate %0.3f", rate);
        $display(
            "issue stalls per cycle: same set %0.4f, update pending %0.4f, queue room %0.4f; no request offered %0.4f",
            real'(stall_hold) / real'(cycle - start_cycle),
            real'(stall_image) / real'(cycle - start_cycle),
            real'(stall_room) / real'(cycle - start_cycle),
            real'(offered_idle) / real'(cycle - start_cycle));
        drain();
        if (rate < 0.9) fail($sformatf("lookup rate %0.3f below the specification's 0.9", rate));
      end
      "scrub_starve": begin
        // conflict-free requests offered in every cycle, measured without the scrubber, at SCRUB 1,
        // where it takes one slot in 16 cycles and must still finish a pass, and at SCRUB 20, where
        // it keeps its interval
        issue_percent = 100;
        snoop_percent = 0;
        direct_percent = 100;
        hot_percent = 0;
        life = 16;
        remove_percent = 100;
        run(2000, 1, 0);
        start_cycle = cycle;
        start_lookups = request_lookups;
        run(cycles_limit, 1, 0);
        rate = real'(request_lookups - start_lookups) / real'(cycle - start_cycle);

        set_scrub(1);
        run(100, 1, 0);
        start_cycle = cycle;
        start_lookups = request_lookups;
        start_scrubs = scrub_lookups;
        start_passes = scrubs_before_request;
        start_stalls = stall_hold + stall_image + stall_room;
        run(SETS * 17, 1, 0);
        stalls = stall_hold + stall_image + stall_room - start_stalls;
        scrub_rate = real'(request_lookups - start_lookups) / real'(cycle - start_cycle);
        $display("MEASURED scrub_starve_request_rate %0.3f against %0.3f without scrubbing", scrub_rate,
                 rate);
        $display("scrub reads %0d, %0d of them ahead of a request, in %0d cycles, %0d of them held at issue",
                 scrub_lookups - start_scrubs, scrubs_before_request - start_passes,
                 cycle - start_cycle, stalls);
        if (scrub_rate < rate - 1.0 / 16.0 - 0.01)
          fail($sformatf("request lookup rate %0.3f at SCRUB 1 against %0.3f without scrubbing",
                         scrub_rate, rate));
        if (scrub_rate + real'(scrub_lookups - start_scrubs) / real'(cycle - start_cycle) < 0.9)
          fail("fewer than 0.9 lookups per cycle at SCRUB 1");
        // a late read waits only for cycles in which issue is held
        if (16 * (scrub_lookups - start_scrubs) < cycle - start_cycle - stalls - 16)
          fail($sformatf("only %0d scrub reads in %0d cycles at SCRUB 1, %0d of them held",
                         scrub_lookups - start_scrubs, cycle - start_cycle, stalls));
        if (scrub_lookups - start_scrubs < SETS) fail("a scrub pass did not end at SCRUB 1");
        if (scrubs_before_request - start_passes == 0) fail("no scrub read went ahead of a request");

        set_scrub(20);
        run(100, 1, 0);
        start_scrubs = scrub_lookups;
        run(20 * 400, 1, 0);
        if (scrub_lookups - start_scrubs < 399 || scrub_lookups - start_scrubs > 401)
          fail($sformatf("%0d scrub reads in 8,000 cycles at SCRUB 20", scrub_lookups - start_scrubs));
        drain();
      end
      "victim_parked": begin
        quiet();
        victim_parked();
        drain();
      end
      "victim_evicting": begin
        quiet();
        victim_evicting();
        drain();
      end
      "count_race": begin
        quiet();
        count_race();
        drain();
        collect_errors();
      end
      "two_lost": begin
        quiet();
        two_lost();
        drain();
        collect_errors();
      end
      "bcast_lost": begin
        quiet();
        bcast_lost();
        drain();
        collect_errors();
      end
      "inject_bcast": begin
        quiet();
        inject_bcast();
        drain();
        collect_errors();
        if (port_injections != 2)
          fail($sformatf("%0d errors placed through the port, expected 2", port_injections));
      end
      "scrub_change": begin
        // SCRUB written while scrub reads fall due, idle and under requests
        set_scrub(1);
        run(40, 0, 0);
        set_scrub(17);
        run(120, 0, 0);
        set_scrub(2);
        run(40, 0, 0);
        set_scrub(1024);
        run(2200, 0, 0);
        for (int step = 0; step < 300; step++) begin
          case ($urandom_range(5))
            0: set_scrub(1);
            1: set_scrub(2);
            2: set_scrub(3);
            3: set_scrub(15);
            4: set_scrub(17);
            default: set_scrub(18);
          endcase
          run(1 + $urandom_range(40), 1, 0);
        end
        set_scrub(16);
        drain();
        if (scrub_lookups < 300) fail($sformatf("only %0d scrub reads", scrub_lookups));
      end
      "scrub_pass": begin
        // single-bit errors in sets that no lookup reads are found, logged once and written back
        // corrected within one pass of the scrubber; the next pass reads them clean
        quiet();
        set_scrub(SCRUB_TEST_INTERVAL);
        run(100, 0, 0);
        start_cycle = cycle;
        while (injections_placed < 40) begin
          inject_request_count = 1;
          inject_request = 1;
          run(3, 0, 0);
          if (cycle - start_cycle > 4000) fail("single-bit errors could not be placed");
        end
        start_cycle = cycle;
        while (injected.size() > 0) begin
          run(1, 0, 0);
          if (cycle - start_cycle > SETS * SCRUB_TEST_INTERVAL + 200)
            fail($sformatf("%0d single-bit errors not corrected within one scrub pass",
                           injected.size()));
        end
        $display("MEASURED scrub_pass_cycles %0d of %0d", cycle - start_cycle,
                 SETS * SCRUB_TEST_INTERVAL);
        start_lookups = records_seen;
        run(SETS * SCRUB_TEST_INTERVAL + 200, 0, 0);
        if (records_seen - start_lookups < SETS) fail("the second scrub pass did not read every set");
        if (injections_reported != injections_placed || single_flips != injections_placed)
          fail($sformatf("%0d single-bit errors placed, %0d reported", injections_placed,
                         injections_reported));
      end
      "free_gap": begin
        quiet();
        free_gap();
        drain();
      end
      "end_gap": begin
        quiet();
        end_gap();
        drain();
      end
      "free_lost": begin
        quiet();
        free_lost();
        drain();
        collect_errors();
      end
      "inject_port": begin
        quiet();
        inject_choice();
        drain();
        collect_errors();
        if (port_injections != 2 || port_candidates_passed < 3)
          fail($sformatf("%0d errors placed through the port, %0d writes passed over",
                         port_injections, port_candidates_passed));
      end
      "inject_rate": begin
        // one error per 10,000 lookups through the inject port at the reset value of SCRUB, then
        // a full scrub walk that must report nothing twice
        inject_lookups = 10000;
        port_inject = 1;
        issue_percent = 100;
        hot_percent = 25;
        life = 30;
        set_scrub(1024);
        run(cycles_limit, 1, 1);
        drain();
        collect_errors();
        run(SETS * 3, 0, 0);
        $display("lookups %0d, errors per 10,000 lookups %0.2f", lookups_accepted,
                 10000.0 * real'(injections_placed) / real'(lookups_accepted));
        if (port_injections != injections_placed)
          fail($sformatf("%0d errors placed, %0d of them through the inject port", injections_placed,
                         port_injections));
        if (single_flips < 5 || injections_placed - single_flips < 5)
          fail($sformatf(
               "only %0d single and %0d double flips placed",
               single_flips,
               injections_placed - single_flips
               ));
      end
      "walk_full", "walk_bcast": begin
        hot_percent = 20;
        walk_one_take = 1;
        run(cycles_limit, 1, 0);
        quiet();
        walk_full(mode == "walk_full", mode == "walk_bcast");
        $display("walk offers %0d taken %0d, lost requests %0d", walk_offers, walk_taken,
                 lost_requests);
      end
      "walk", "walk_traffic", "walk_two": begin
        hot_percent = 20;
        walk_take_percent = mode == "walk" ? 100 : 70;
        run(cycles_limit, 1, 0);
        if (mode == "walk") quiet();
        walk_run(mode != "walk", mode == "walk_two" ? 2 : 1);
        $display("walk offers %0d taken %0d, lost requests %0d", walk_offers, walk_taken,
                 lost_requests);
      end
      default: fail($sformatf("unknown mode %s", mode));
    endcase

    $display("records %0d allocations %0d evictions %0d (%0d ahead of lookups in flight)",
             records_seen, allocations, evictions, evict_fixups);
    $display("chained %0d (%0d records not compared) wakes %0d lost entries %0d broadcast ways released %0d",
             chained_seen, chain_only_records, wakes_checked, lost_converted, count_releases);
    $display("victims refused for a line in the cam %0d", victims_locked);
    $display("errors injected %0d (%0d single) reported %0d", injections_placed, single_flips,
             injections_reported);
    $display("lookups with lost lines to cover %0d", coverage_checks);
    $display("inject port: %0d errors placed, %0d armed writes passed over", port_injections,
             port_candidates_passed);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    forever begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycle);
        $fatal(1);
      end
    end
  end

endmodule
