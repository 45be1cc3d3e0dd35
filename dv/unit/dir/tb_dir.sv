`include "kmr_defs.vh"

module tb_dir;

  localparam int WAYS = `KMR_DIR_WAYS;
  localparam int DATA_W = `KMR_DIR_DATA_W;
  localparam int ENTRY_W = `KMR_DIR_ENTRY_W;
  localparam int SET_W = `KMR_DIR_SET_W;
  localparam int SETS = `KMR_DIR_SLICE_SETS;
  localparam int TAG_W = `KMR_DIR_TAG_W;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int LINKS = `KMR_LINKS;
  localparam int LATENCY = 7;
  localparam int CLAIM_WINDOW = 3;
  localparam int SWEEP_LIMIT = 4096;
  localparam int TAGS_PER_SET = 24;
  localparam int HOT_SETS = 4;
  localparam int STATE_LSB = `KMR_DIR_E_OWNED + 1;
  localparam longint WATCHDOG = 2000000;

  localparam int OP_LOOKUP = 0;
  localparam int OP_RELEASE = 1;
  localparam int OP_WALK = 2;
  localparam int OP_SCRUB = 3;

  localparam logic [1:0] SOCKET = 2'd2;
  localparam logic [1:0] SLICE = 2'd1;

  typedef logic [DATA_W-1:0] entry_t;
  typedef logic [ENTRY_W-1:0] flip_t;

  typedef struct {
    int op;
    int set;
    logic [LINE_W-1:0] line;
    longint issued;
  } access_t;

  typedef struct {
    longint due;
    int op;
    int set;
    logic [LINE_W-1:0] line;
    bit hit;
    int hit_way;
    logic [LINKS-1:0] sharers;
    bit owned;
    bit bcast;
    bit victim_valid;
    bit victim_free;
    int victim_way;
    logic [LINE_W-1:0] victim_line;
    logic [LINKS-1:0] victim_sharers;
    bit victim_owned;
    logic [WAYS*DATA_W-1:0] entries;
    logic [WAYS-1:0] busy;
    bit ce;
    int ce_count;
    int ce_way;
    logic [LINE_W-1:0] ce_line;
    bit ue;
    int ue_count;
    int ue_way;
    logic [LINE_W-1:0] ue_line;
  } expect_t;

  typedef struct {
    longint at;
    int set;
    int way;
  } claim_t;

  // a home tracker transaction that holds a way
  typedef struct {
    int set;
    int way;
    logic [LINE_W-1:0] line;
    logic [LINE_W-1:0] victim_line;
    bit has_victim_line;
    bit write;
    entry_t entry;
    longint when;
  } txn_t;

  typedef struct {
    int set;
    int way;
    entry_t entry;
    int txn;
  } write_t;

  logic clk = 1'b0;
  logic rst;
  string mode;
  int seed;
  longint cycles_limit;
  longint cycle;

  always #2 clk = ~clk;

  // dut
  logic init_done;
  logic lookup_valid;
  logic lookup_ready;
  logic lookup_release;
  logic [LINE_W-1:0] lookup_line;
  logic walk_valid;
  logic walk_ready;
  logic [SET_W-1:0] walk_set;
  logic scrub_valid;
  logic scrub_ready;
  logic [SET_W-1:0] scrub_set;
  logic busy_valid;
  logic [SET_W-1:0] busy_set;
  logic [WAYS-1:0] busy_ways;
  logic result_valid;
  logic [1:0] result_op;
  logic [LINE_W-1:0] result_line;
  logic [SET_W-1:0] result_set;
  logic result_hit;
  logic [3:0] result_hit_way;
  logic [LINKS-1:0] result_sharers;
  logic result_owned;
  logic result_bcast;
  logic result_victim_valid;
  logic result_victim_free;
  logic [3:0] result_victim_way;
  logic [LINE_W-1:0] result_victim_line;
  logic [LINKS-1:0] result_victim_sharers;
  logic result_victim_owned;
  logic [WAYS*DATA_W-1:0] result_entries;
  logic [WAYS-1:0] result_busy;
  logic update_valid;
  logic update_ready;
  logic [SET_W-1:0] update_set;
  logic [3:0] update_way;
  entry_t update_entry;
  logic err_ce_valid;
  logic [`KMR_DIR_ERR_W-1:0] err_ce_count;
  logic [3:0] err_ce_way;
  logic [LINE_W-1:0] err_ce_line;
  logic err_ue_valid;
  logic [`KMR_DIR_ERR_W-1:0] err_ue_count;
  logic [3:0] err_ue_way;
  logic [LINE_W-1:0] err_ue_line;
  logic inject_arm;
  logic [5:0] inject_bit;
  logic inject_double;
  logic inject_done;

  kmr_dir dut (
      .clk(clk),
      .rst(rst),
      .socket_id(SOCKET),
      .slice_id(SLICE),
      .m_init_done(init_done),
      .s_lookup_valid(lookup_valid),
      .s_lookup_ready(lookup_ready),
      .s_lookup_release(lookup_release),
      .s_lookup_line(lookup_line),
      .s_walk_valid(walk_valid),
      .s_walk_ready(walk_ready),
      .s_walk_set(walk_set),
      .s_scrub_valid(scrub_valid),
      .s_scrub_ready(scrub_ready),
      .s_scrub_set(scrub_set),
      .m_busy_valid(busy_valid),
      .m_busy_set(busy_set),
      .s_busy_ways(busy_ways),
      .m_result_valid(result_valid),
      .m_result_op(result_op),
      .m_result_line(result_line),
      .m_result_set(result_set),
      .m_result_hit(result_hit),
      .m_result_hit_way(result_hit_way),
      .m_result_sharers(result_sharers),
      .m_result_owned(result_owned),
      .m_result_bcast(result_bcast),
      .m_result_victim_valid(result_victim_valid),
      .m_result_victim_free(result_victim_free),
      .m_result_victim_way(result_victim_way),
      .m_result_victim_line(result_victim_line),
      .m_result_victim_sharers(result_victim_sharers),
      .m_result_victim_owned(result_victim_owned),
      .m_result_entries(result_entries),
      .m_result_busy(result_busy),
      .s_update_valid(update_valid),
      .s_update_ready(update_ready),
      .s_update_set(update_set),
      .s_update_way(update_way),
      .s_update_entry(update_entry),
      .m_err_ce_valid(err_ce_valid),
      .m_err_ce_count(err_ce_count),
      .m_err_ce_way(err_ce_way),
      .m_err_ce_line(err_ce_line),
      .m_err_ue_valid(err_ue_valid),
      .m_err_ue_count(err_ue_count),
      .m_err_ue_way(err_ue_way),
      .m_err_ue_line(err_ue_line),
      .s_inject_arm(inject_arm),
      .s_inject_bit(inject_bit),
      .s_inject_double(inject_double),
      .m_inject_done(inject_done)
  );

  // home tracker busy answer, one row per set
  logic [WAYS-1:0] busy_map[SETS];

  assign busy_ways = busy_map[busy_set];

  // ram backdoor, applied between clock edges
  event flip_go;
  int flip_half;
  int flip_way;
  int flip_row;
  flip_t flip_mask;

  genvar half_index;
  genvar way_index;
  generate
    for (half_index = 0; half_index < 2; half_index++) begin : g_backdoor_half
      for (way_index = 0; way_index < WAYS; way_index++) begin : g_backdoor_way
        always @(flip_go) begin
          if (flip_half == half_index && flip_way == way_index) begin
            dut.g_half[half_index].g_way[way_index].u_ram.g_macros.g_row[0].g_column[0].g_2048x39
                .u_macro.memory[flip_row][ENTRY_W-1:0] =
                dut.g_half[half_index].g_way[way_index].u_ram.g_macros.g_row[0].g_column[0]
                .g_2048x39.u_macro.memory[flip_row][ENTRY_W-1:0] ^ flip_mask;
          end
        end
      end
    end
  endgenerate

  // reference state
  entry_t model[int];
  flip_t flips[int];
  logic [LINE_W-1:0] line_of_tag[longint];
  access_t accesses[$];
  expect_t expected[$];
  claim_t claims[$];
  int pointer;

  // traffic state
  int hot_sets[HOT_SETS];
  logic [LINE_W-1:0] pool[$];
  bit line_active[logic [LINE_W-1:0]];
  txn_t txns[int];
  int next_txn;
  write_t writes[$];
  bit write_sent;
  int release_sets[$];
  int lookup_percent;
  int walk_percent;
  int release_percent;
  int max_delay;
  bit quiet;
  bit finishing;
  bit port_inject_phase;
  bit directed_walk_due;
  int directed_walk_set;
  int inject_done_count;
  longint repairs_armed;
  longint refused_arms;
  longint reset_at;
  longint reset_release;
  longint sweep_start;
  bit first_access_due;
  bit previous_init_done;

  // counters
  longint issued;
  longint results;
  longint hits;
  longint free_victims;
  longint live_victims;
  longint no_victims;
  longint same_set_next;
  longint releases;
  longint walks;
  longint updates;
  longint ce_reports;
  longint ue_reports;
  longint conversions;
  longint injections;
  longint port_injections;
  longint resets;
  longint claim_masked;
  longint victims_refused;
  longint repair_forwards[3];
  longint staged_forwards;
  longint offered_cycles;
  longint taken_cycles;
  int last_issue_set;
  longint last_issue_cycle;

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1, "tb_dir");
  endtask

  function automatic int key_of(input int set, input int way);
    return set * WAYS + way;
  endfunction

  function automatic entry_t model_entry(input int set, input int way);
    int key = key_of(set, way);
    return model.exists(key) ? model[key] : '0;
  endfunction

  function automatic flip_t model_flips(input int set, input int way);
    int key = key_of(set, way);
    return flips.exists(key) ? flips[key] : '0;
  endfunction

  function automatic logic [1:0] state_of(input entry_t entry);
    return entry[STATE_LSB+:2];
  endfunction

  function automatic entry_t bcast_entry(input int count);
    entry_t entry = '0;
    entry[STATE_LSB+:2] = `KMR_DIR_ST_BCAST;
    entry[7:0] = count[7:0];
    return entry;
  endfunction

  // directory set of a line, written out from the interface table
  function automatic int dir_set_of(input logic [LINE_W-1:0] line);
    return int'(line[13:2] ^ line[25:14] ^ line[37:26]);
  endfunction

  function automatic logic [1:0] slice_of(input logic [LINE_W-1:0] line);
    logic [1:0] folded = '0;
    for (int group = 0; group < 20; group++) folded ^= line[2*group+:2];
    return folded;
  endfunction

  // a line of this home and slice in directory set `set` with tag `tag`
  function automatic logic [LINE_W-1:0] make_line(input int set, input logic [TAG_W-1:0] tag);
    logic [LINE_W-1:0] line = '0;
    line[39:38] = SOCKET;
    line[37:14] = tag;
    line[13:2]  = set[11:0] ^ line[25:14] ^ line[37:26];
    line[1:0]   = SLICE ^ slice_of(line);
    return line;
  endfunction

  function automatic longint tag_key(input int set, input logic [TAG_W-1:0] tag);
    return (longint'(set) << TAG_W) + longint'(tag);
  endfunction

  function automatic logic [WAYS-1:0] lowest(input logic [WAYS-1:0] vector);
    for (int way = 0; way < WAYS; way++) begin
      if (vector[way]) return WAYS'(1) << way;
    end
    return '0;
  endfunction

  function automatic int index_of(input logic [WAYS-1:0] one_hot);
    for (int way = 0; way < WAYS; way++) begin
      if (one_hot[way]) return way;
    end
    return -1;
  endfunction

  function automatic logic [LINE_W-1:0] known_line(input int set, input entry_t entry);
    longint key = tag_key(set, entry[TAG_W-1:0]);
    if (!line_of_tag.exists(key)) begin
      $display("TEST FAILED: cycle %0d: set %0d holds tag %h that no line of the pool has", cycle,
               set, entry[TAG_W-1:0]);
      $fatal(1, "tb_dir");
    end
    return line_of_tag[key];
  endfunction

  // a lost way whose raw bits 29:8 are within two flips of a broadcast way may have been one
  function automatic bit near_broadcast(input entry_t raw);
    return $countones({raw[STATE_LSB+:2] ^ 2'b11, raw[STATE_LSB-1:8]}) <= 2;
  endfunction

  // reference for one access, taken at its busy query: sees every write accepted before that
  // cycle and the repair of every older access
  function automatic expect_t reference(input access_t access, input logic [WAYS-1:0] busy);
    expect_t result;
    entry_t image[WAYS];
    logic [WAYS-1:0] corrected;
    logic [WAYS-1:0] lost_now;
    logic [WAYS-1:0] near_bcast;
    logic [WAYS-1:0] live;
    logic [WAYS-1:0] free;
    logic [WAYS-1:0] bcast;
    logic [WAYS-1:0] hit;
    logic [WAYS-1:0] claimed;
    logic [WAYS-1:0] open;
    logic [WAYS-1:0] candidates;
    int bcast_way;
    int count;
    int corrected_way;
    int lost_way;
    logic [WAYS-1:0] convert;
    int converted;
    int first_lost;
    bit saturate;
    bit release_now;

    result = '{default: 0};
    result.due = access.issued + LATENCY;
    result.op = access.op;
    result.set = access.set;
    result.line = access.line;
    result.busy = busy;
    for (int way = 0; way < WAYS; way++) begin
      flip_t flip = model_flips(access.set, way);
      image[way] = model_entry(access.set, way);
      corrected[way] = $countones(flip) == 1;
      lost_now[way] = $countones(flip) >= 2;
      near_bcast[way] = near_broadcast(image[way] ^ flip[DATA_W-1:0]);
      live[way] = !lost_now[way] && state_of(image[way]) == `KMR_DIR_ST_VALID;
      free[way] = !lost_now[way] && state_of(image[way]) == `KMR_DIR_ST_INV;
      bcast[way] = !lost_now[way] && state_of(image[way]) == `KMR_DIR_ST_BCAST;
      hit[way] = access.op == OP_LOOKUP && live[way] && image[way][TAG_W-1:0] == access.line[37:14];
    end
    bcast_way = index_of(lowest(bcast));
    count = bcast_way >= 0 ? int'(image[bcast_way][7:0]) : 0;

    // every way in error is one event, and each report names the lowest way of its kind
    corrected_way = index_of(lowest(corrected));
    lost_way = index_of(lowest(lost_now));
    result.ce_count = $countones(corrected);
    result.ue_count = $countones(lost_now);
    if (corrected_way >= 0) begin
      result.ce = 1;
      result.ce_way = corrected_way;
      result.ce_line = make_line(access.set, image[corrected_way][TAG_W-1:0]);
      if (state_of(
              image[corrected_way]
          ) ==
          `KMR_DIR_ST_VALID
          && known_line(
              access.set, image[corrected_way]
          ) != result.ce_line) begin
        $display("TEST FAILED: cycle %0d: line reconstruction", cycle);
        $fatal(1, "tb_dir");
      end
    end
    if (lost_way >= 0) begin
      entry_t raw = image[lost_way] ^ model_flips(access.set, lost_way);
      result.ue = 1;
      result.ue_way = lost_way;
      result.ue_line = access.op == OP_LOOKUP && $countones(raw[TAG_W-1:0] ^ access.line[37:14]) <= 2 ?
          access.line : make_line(access.set, raw[TAG_W-1:0]);
    end

    // Every corrected way is written back. A lost way that the home tracker holds is freed,
    // because its holder writes it whole, and the other lost ways join the broadcast way.
    for (int way = 0; way < WAYS; way++) begin
      if (corrected[way]) flips.delete(key_of(access.set, way));
    end
    convert = lost_now & ~busy;
    converted = $countones(convert);
    first_lost = index_of(lowest(convert));
    saturate = converted >= 3 || (bcast_way < 0 && (lost_now & near_bcast) != 0);
    for (int way = 0; way < WAYS; way++) begin
      if (!lost_now[way]) continue;
      flips.delete(key_of(access.set, way));
      if (bcast_way < 0 && way == first_lost) begin
        image[way] = bcast_entry(saturate ? 255 : converted);
        bcast[way] = 1;
      end else begin
        image[way] = '0;
        free[way]  = 1;
      end
      model[key_of(access.set, way)] = image[way];
    end
    lost_now = '0;
    conversions += converted;
    release_now = access.op == OP_RELEASE && bcast_way >= 0;
    if (bcast_way >= 0 && count != 255 && (converted != 0 || release_now)) begin
      int updated = saturate ? 255 : count + converted - int'(release_now);
      if (updated > 255) updated = 255;
      if (updated != count) begin
        if (updated == 0) begin
          image[bcast_way] = '0;
          bcast[bcast_way] = 0;
          free[bcast_way]  = 1;
        end else begin
          image[bcast_way] = bcast_entry(updated);
        end
        model[key_of(access.set, bcast_way)] = image[bcast_way];
      end
    end

    // victim among ways not busy, not handed out in the last three results and not the hit
    claimed = '0;
    foreach (claims[index]) begin
      if (claims[index].set == access.set && claims[index].at >= cycle - CLAIM_WINDOW) begin
        claimed[claims[index].way] = 1;
      end
    end
    result.hit = hit != 0;
    result.hit_way = index_of(lowest(hit));
    if (result.hit) begin
      result.sharers = image[result.hit_way][`KMR_DIR_E_SHARERS];
      result.owned   = image[result.hit_way][`KMR_DIR_E_OWNED];
    end
    if (access.op == OP_LOOKUP) begin
      open = ~busy & ~claimed & ~hit;
      if (((free | live) & ~busy & ~hit & claimed) != 0) claim_masked++;
      candidates = free & open;
      if (candidates != 0) begin
        result.victim_valid = 1;
        result.victim_free  = 1;
        result.victim_way   = index_of(lowest(candidates));
      end else begin
        candidates = live & open;
        for (int step = 0; step < WAYS; step++) begin
          int way = (pointer + step) % WAYS;
          if (candidates[way]) begin
            result.victim_valid = 1;
            result.victim_way   = way;
            break;
          end
        end
        if (result.victim_valid) pointer = (result.victim_way + 1) % WAYS;
      end
      if (result.victim_valid) begin
        entry_t victim = image[result.victim_way];
        result.victim_line = make_line(access.set, victim[TAG_W-1:0]);
        result.victim_sharers = victim[`KMR_DIR_E_SHARERS];
        result.victim_owned = victim[`KMR_DIR_E_OWNED];
        if (!result.victim_free && known_line(access.set, victim) != result.victim_line) begin
          $display("TEST FAILED: cycle %0d: line reconstruction", cycle);
          $fatal(1, "tb_dir");
        end
      end
      if (result.hit || result.victim_valid) begin
        claims.push_back('{cycle, access.set, result.hit ? result.hit_way : result.victim_way});
      end
    end
    while (claims.size() != 0 && claims[0].at < cycle - CLAIM_WINDOW) void'(claims.pop_front());

    result.bcast = bcast != 0;
    for (int way = 0; way < WAYS; way++) result.entries[way*DATA_W+:DATA_W] = image[way];
    return result;
  endfunction

  task automatic compare_result(input expect_t want);
    string where;
    where = $sformatf(
        "result of the access issued at cycle %0d (op %0d, set %0d)",
        want.due - LATENCY,
        want.op,
        want.set
    );
    if (!result_valid) fail({where, ": no result"});
    if (int'(result_op) != want.op || int'(result_set) != want.set) begin
      fail($sformatf("%s: op %0d set %0d", where, result_op, result_set));
    end
    if (want.op < OP_WALK && result_line != want.line) fail({where, ": line"});
    if (err_ce_valid != want.ce || (want.ce && (int'(err_ce_count) != want.ce_count
        || int'(err_ce_way) != want.ce_way || err_ce_line != want.ce_line))) begin
      fail($sformatf(
           "%s: ce %0d count %0d way %0d line %h, expected %0d count %0d way %0d line %h",
           where,
           err_ce_valid,
           err_ce_count,
           err_ce_way,
           err_ce_line,
           want.ce,
           want.ce_count,
           want.ce_way,
           want.ce_line
           ));
    end
    if (err_ue_valid != want.ue || (want.ue && (int'(err_ue_count) != want.ue_count
        || int'(err_ue_way) != want.ue_way || err_ue_line != want.ue_line))) begin
      fail($sformatf(
           "%s: ue %0d count %0d way %0d line %h, expected %0d count %0d way %0d line %h",
           where,
           err_ue_valid,
           err_ue_count,
           err_ue_way,
           err_ue_line,
           want.ue,
           want.ue_count,
           want.ue_way,
           want.ue_line
           ));
    end
    if (result_hit != want.hit || (want.hit && int'(result_hit_way) != want.hit_way)) begin
      fail($sformatf(
           "%s: hit %0d way %0d, expected %0d way %0d",
           where,
           result_hit,
           result_hit_way,
           want.hit,
           want.hit_way
           ));
    end
    if (want.hit && (result_sharers != want.sharers || result_owned != want.owned)) begin
      fail({where, ": hit entry"});
    end
    if (result_bcast != want.bcast) fail($sformatf("%s: bcast %0d", where, result_bcast));
    if (result_victim_valid != want.victim_valid) begin
      fail($sformatf(
           "%s: victim valid %0d, expected %0d", where, result_victim_valid, want.victim_valid));
    end
    if (want.victim_valid) begin
      if (result_victim_free != want.victim_free || int'(result_victim_way) != want.victim_way) begin
        fail($sformatf(
             "%s: victim way %0d free %0d, expected way %0d free %0d",
             where,
             result_victim_way,
             result_victim_free,
             want.victim_way,
             want.victim_free
             ));
      end
      if (result_victim_line != want.victim_line || result_victim_sharers != want.victim_sharers
          || result_victim_owned != want.victim_owned) begin
        fail($sformatf(
             "%s: victim line %h, expected %h", where, result_victim_line, want.victim_line));
      end
    end
    if (result_entries != want.entries) begin
      for (int way = 0; way < WAYS; way++) begin
        if (result_entries[way*DATA_W+:DATA_W] != want.entries[way*DATA_W+:DATA_W]) begin
          fail($sformatf(
               "%s: way %0d holds %h, expected %h",
               where,
               way,
               result_entries[way*DATA_W+:DATA_W],
               want.entries[way*DATA_W+:DATA_W]
               ));
        end
      end
    end
    if (result_busy != want.busy) fail({where, ": busy"});
  endtask

  // home tracker behaviour on a lookup result: take the hit or the victim, write later
  task automatic take_result(input expect_t want);
    txn_t txn;
    int   id;
    bit   write;

    if (want.op != OP_LOOKUP) return;
    if (!want.hit && want.bcast && $urandom_range(99) < 50) release_sets.push_back(want.set);
    if (!want.hit && !want.victim_valid) begin
      line_active.delete(want.line);
      return;
    end
    // a victim whose line has a lookup of its own in flight is turned down, as the home
    // tracker does when its line search finds the victim active
    if (!want.hit && !want.victim_free && line_active.exists(want.victim_line)) begin
      line_active.delete(want.line);
      victims_refused++;
      return;
    end
    txn = '{default: 0};
    txn.set = want.set;
    txn.line = want.line;
    txn.way = want.hit ? want.hit_way : want.victim_way;
    if (busy_map[txn.set][txn.way])
      fail($sformatf("way %0d of set %0d handed out while busy", txn.way, txn.set));
    write = $urandom_range(99) < 85;
    txn.write = write;
    txn.when = cycle + 1 + $urandom_range(max_delay);
    if (want.hit) begin
      if ($urandom_range(99) < 15) begin
        txn.entry = '0;
      end else begin
        txn.entry = model_entry(txn.set, txn.way);
        txn.entry[`KMR_DIR_E_SHARERS] = LINKS'($urandom());
        txn.entry[`KMR_DIR_E_OWNED] = $onehot(txn.entry[`KMR_DIR_E_SHARERS]) && $urandom_range(1);
      end
    end else begin
      txn.entry = '0;
      txn.entry[TAG_W-1:0] = want.line[37:14];
      txn.entry[STATE_LSB+:2] = `KMR_DIR_ST_VALID;
      txn.entry[`KMR_DIR_E_SHARERS] = LINKS'($urandom_range(1, 7));
      txn.entry[`KMR_DIR_E_OWNED] = $onehot(txn.entry[`KMR_DIR_E_SHARERS]) && $urandom_range(1);
      if (!want.victim_free) begin
        txn.victim_line = want.victim_line;
        txn.has_victim_line = 1;
        line_active[want.victim_line] = 1;
        txn.when += $urandom_range(max_delay * 2);
      end
    end
    id = next_txn++;
    txns[id] = txn;
    busy_map[txn.set][txn.way] <= 1'b1;
  endtask

  task automatic end_txn(input int id);
    busy_map[txns[id].set][txns[id].way] <= 1'b0;
    line_active.delete(txns[id].line);
    if (txns[id].has_victim_line) line_active.delete(txns[id].victim_line);
    txns.delete(id);
  endtask

  task automatic clear_state();
    model.delete();
    flips.delete();
    accesses.delete();
    expected.delete();
    claims.delete();
    line_active.delete();
    txns.delete();
    writes.delete();
    release_sets.delete();
    write_sent = 0;
    pointer = 0;
    for (int set = 0; set < SETS; set++) busy_map[set] <= '0;
  endtask

  function automatic logic [LINE_W-1:0] pick_line();
    logic [LINE_W-1:0] line;
    for (int attempt = 0; attempt < 8; attempt++) begin
      line = pool[$urandom_range(pool.size()-1)];
      if (!line_active.exists(line)) return line;
    end
    return '0;
  endfunction

  function automatic bit dut_quiet();
    return dut.u_write.valid_reg == '0 && !dut.repair_valid && !dut.read_valid_reg
        && !dut.walk_held_reg && !dut.scrub_held_reg
        && !dut.decode_valid_reg && !dut.forward_valid_reg && !dut.u_resolve.a_valid_reg
        && !dut.u_resolve.b_valid_reg && !dut.u_resolve.r_valid_reg && !result_valid
        && accesses.size() == 0
        && expected.size() == 0 && !update_valid;
  endfunction

  // one error in the ram: a single flip is corrected, two are not
  task automatic inject_backdoor();
    int set = $urandom_range(
        99
    ) < 80 ? hot_sets[$urandom_range(
        HOT_SETS-1
    )] : $urandom_range(
        SETS - 1
    );
    int way = $urandom_range(WAYS - 1);
    int first = $urandom_range(ENTRY_W - 1);
    int second = (first + 1 + $urandom_range(ENTRY_W - 2)) % ENTRY_W;
    bit twice = $urandom_range(99) < 40;
    flip_t mask = flip_t'(1) << first;
    if (twice) mask |= flip_t'(1) << second;
    if (model_flips(set, way) != '0) return;
    flip_half = set >> 11;
    flip_way  = way;
    flip_row  = set % 2048;
    flip_mask = mask;
    ->flip_go;
    #1;
    flips[key_of(set, way)] = mask;
    injections++;
  endtask

  // setup
  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_limit)) cycles_limit = 40000;
    lookup_percent = 70;
    walk_percent = 4;
    release_percent = 4;
    max_delay = 12;
    if (mode == "b2b" || mode == "inject_b2b") begin
      lookup_percent = 95;
      max_delay = 4;
    end
    for (int index = 0; index < HOT_SETS; index++) begin
      hot_sets[index] = (mode == "b2b" || mode == "inject_b2b") ? 'h5a3 : $urandom_range(SETS - 1);
    end
    for (int index = 0; index < HOT_SETS; index++) begin
      for (int tag_index = 0; tag_index < TAGS_PER_SET; tag_index++) begin
        automatic logic [TAG_W-1:0] tag = TAG_W'($urandom());
        automatic logic [LINE_W-1:0] line = make_line(hot_sets[index], tag);
        automatic longint key = tag_key(hot_sets[index], tag);
        if (dir_set_of(line) != hot_sets[index] || slice_of(line) != SLICE) begin
          $display("TEST FAILED: line construction");
          $fatal(1, "tb_dir");
        end
        if (!line_of_tag.exists(key)) begin
          line_of_tag[key] = line;
          pool.push_back(line);
        end
      end
    end
    for (int index = 0; index < 64; index++) begin
      automatic int set = $urandom_range(SETS - 1);
      automatic logic [TAG_W-1:0] tag = TAG_W'($urandom());
      automatic longint key = tag_key(set, tag);
      if (mode == "b2b" || mode == "inject_b2b") break;
      if (!line_of_tag.exists(key)) begin
        line_of_tag[key] = make_line(set, tag);
        pool.push_back(line_of_tag[key]);
      end
    end
    $display("tb_dir: mode %s seed %0d cycles %0d pool %0d lines", mode, seed, cycles_limit,
             pool.size());
  end

  // stimulus and checking, one pass per clock edge
  initial begin
    rst = 1'b1;
    lookup_valid = 1'b0;
    lookup_release = 1'b0;
    lookup_line = '0;
    walk_valid = 1'b0;
    walk_set = '0;
    scrub_valid = 1'b0;
    scrub_set = '0;
    update_valid = 1'b0;
    update_set = '0;
    update_way = '0;
    update_entry = '0;
    inject_arm = 1'b0;
    directed_walk_due = 0;
    inject_done_count = 0;
    inject_bit = '0;
    inject_double = 1'b0;
    quiet = 0;
    finishing = 0;
    cycle = 0;
    next_txn = 0;
    last_issue_set = -1;
    previous_init_done = 0;
    reset_release = 4;
    reset_at = 3000 + $urandom_range(3000);
    for (int set = 0; set < SETS; set++) busy_map[set] = '0;
    clear_state();
    forever begin
      @(posedge clk);
      cycle++;
      step();
    end
  end

  task automatic step();
    // the cycle `now` has just ended, and what is driven here takes effect in the next one
    longint now = cycle - 1;

    if (now > WATCHDOG) fail("watchdog");

    if (rst) begin
      if (lookup_ready || walk_ready || scrub_ready || update_ready) fail("ready during reset");
      if (now >= reset_release) begin
        // a lookup waits through the sweep, so it goes in the first cycle after it
        logic [LINE_W-1:0] line = pool[$urandom_range(pool.size()-1)];
        rst <= 1'b0;
        sweep_start = now + 1;
        lookup_valid <= 1'b1;
        lookup_release <= 1'b0;
        lookup_line <= line;
        line_active[line] = 1;
        first_access_due  = 1;
      end
      previous_init_done = 0;
      return;
    end

    // sweep
    if (!init_done) begin
      if (now - sweep_start >= SWEEP_LIMIT) fail("sweep longer than 4096 cycles");
      if (lookup_ready || walk_ready || scrub_ready || update_ready) fail("ready during the sweep");
    end

    // access issue, where a walk or scrub read may wait in the directory and a read of its own may
    // go first
    if (dut.issue_valid) begin
      access_t access;
      access.op = int'(dut.issue_op);
      access.set = int'(dut.issue_set);
      access.line = access.op < OP_WALK ? lookup_line : '0;
      access.issued = now;
      accesses.push_back(access);
      if (access.op < OP_WALK && !(lookup_valid && lookup_ready)) fail("lookup issued without its handshake");
      if (access.op < OP_WALK && access.set != dir_set_of(lookup_line)) fail("lookup issued for another set");
    end
    if (first_access_due && init_done) begin
      if (previous_init_done || !(lookup_valid && lookup_ready)) begin
        fail("first lookup not taken in the first cycle after the sweep");
      end
      first_access_due = 0;
    end
    previous_init_done = init_done;
    if (init_done && (lookup_valid || walk_valid || scrub_valid)) begin
      offered_cycles++;
      if ((lookup_valid && lookup_ready) || (walk_valid && walk_ready) || (scrub_valid && scrub_ready))
        taken_cycles++;
    end
    if (dut.issue_valid) begin
      int set = accesses[$].set;
      issued++;
      if (set == last_issue_set && last_issue_cycle == now - 1) same_set_next++;
      last_issue_set   = set;
      last_issue_cycle = now;
    end

    // reference at the busy query of the access issued four cycles ago
    if (accesses.size() != 0 && accesses[0].issued == now - 4) begin
      access_t access = accesses.pop_front();
      if (!busy_valid || int'(busy_set) != access.set) fail("busy query");
      expected.push_back(reference(access, busy_ways));
    end else if (busy_valid) begin
      fail("busy query without an access");
    end

    // port write
    if (update_valid && update_ready) begin
      int set = int'(update_set);
      int way = int'(update_way);
      if (!busy_map[set][way]) fail("tracker wrote a way it does not hold");
      if (writes.size() == 0 || !write_sent) fail("write bookkeeping");
      model[key_of(set, way)] = update_entry;
      flips.delete(key_of(set, way));
      updates++;
      if (writes[0].txn >= 0) end_txn(writes[0].txn);
      void'(writes.pop_front());
      write_sent = 0;
    end

    // results
    if (expected.size() != 0 && expected[0].due == now) begin
      expect_t want = expected.pop_front();
      compare_result(want);
      results++;
      if (want.hit) hits++;
      if (want.victim_valid && want.victim_free) free_victims++;
      if (want.victim_valid && !want.victim_free) live_victims++;
      if (want.op == OP_LOOKUP && !want.hit && !want.victim_valid) no_victims++;
      ce_reports += want.ce_count;
      ue_reports += want.ue_count;
      take_result(want);
    end else if (result_valid) begin
      fail("result without an access");
    end else if (err_ce_valid || err_ue_valid) begin
      fail("error report without a result");
    end

    // reset in mid-traffic, at most 6 cycles long
    if (mode == "reset" && now >= reset_at && !port_inject_phase) begin
      rst <= 1'b1;
      reset_release = now + 1 + $urandom_range(5);
      reset_at = now + 3000 + $urandom_range(4000);
      resets++;
      clear_state();
      lookup_valid <= 1'b0;
      walk_valid   <= 1'b0;
      scrub_valid  <= 1'b0;
      update_valid <= 1'b0;
      return;
    end

    drive();
  endtask

  task automatic drive();
    longint now = cycle - 1;
    int due[$];

    // transactions whose time has come queue their write or let go
    foreach (txns[id]) begin
      if (txns[id].when == now) due.push_back(id);
    end
    foreach (due[index]) begin
      int id = due[index];
      if (txns[id].write) begin
        writes.push_back('{txns[id].set, txns[id].way, txns[id].entry, id});
      end else begin
        end_txn(id);
      end
    end

    // writes, the armed injection write ahead of all others
    if (update_valid && !update_ready) begin
    end else if (writes.size() != 0 && !write_sent && ((!quiet && !finishing) || writes[0].txn < 0)) begin
      update_valid <= 1'b1;
      update_set   <= SET_W'(writes[0].set);
      update_way   <= 4'(writes[0].way);
      update_entry <= writes[0].entry;
      write_sent = 1;
    end else begin
      update_valid <= 1'b0;
      update_set   <= SET_W'($urandom());
      update_way   <= 4'($urandom());
      update_entry <= entry_t'($urandom());
    end

    // lookups and releases
    if (lookup_valid && !lookup_ready) begin
    end else if (!quiet && !finishing && $urandom_range(99) < lookup_percent) begin
      logic [LINE_W-1:0] line;
      if (release_sets.size() != 0 && $urandom_range(99) < 30) begin
        line = make_line(release_sets.pop_front(), TAG_W'($urandom()));
        lookup_valid <= 1'b1;
        lookup_release <= 1'b1;
        lookup_line <= line;
        releases++;
      end else if ($urandom_range(99) < release_percent) begin
        lookup_valid <= 1'b1;
        lookup_release <= 1'b1;
        lookup_line <= pool[$urandom_range(pool.size()-1)];
        releases++;
      end else begin
        line = pick_line();
        lookup_valid <= line != '0;
        lookup_release <= 1'b0;
        lookup_line <= line;
        if (line != '0) line_active[line] = 1;
      end
    end else begin
      lookup_valid <= 1'b0;
      lookup_release <= 1'($urandom());
      lookup_line <= LINE_W'({$urandom(), $urandom()});
    end

    // walks, on the clean-up walk port or the scrub port
    if ((walk_valid && !walk_ready) || (scrub_valid && !scrub_ready)) begin
    end else if (directed_walk_due) begin
      bit scrub = 1'($urandom_range(1));
      walk_valid <= !scrub;
      scrub_valid <= scrub;
      walk_set <= SET_W'(directed_walk_set);
      scrub_set <= SET_W'(directed_walk_set);
      directed_walk_due = 0;
      walks++;
    end else if (!quiet && !finishing && $urandom_range(99) < walk_percent) begin
      bit scrub = 1'($urandom_range(1));
      int set = $urandom_range(99) < 70 ? hot_sets[$urandom_range(HOT_SETS-1)] : $urandom_range(SETS - 1);
      walk_valid <= !scrub;
      scrub_valid <= scrub;
      walk_set <= SET_W'(set);
      scrub_set <= SET_W'(set);
      walks++;
    end else begin
      walk_valid  <= 1'b0;
      scrub_valid <= 1'b0;
      walk_set    <= SET_W'($urandom());
      scrub_set   <= SET_W'($urandom());
    end
  endtask

  // injection phases: traffic stops, the pipeline drains, errors go into the ram
  initial begin
    port_inject_phase = 0;
    if (mode == "walk_pass") begin
      wait (!rst && init_done);
      repeat (500) @(posedge clk);
      quiet = 1;
      do @(posedge clk); while (!dut_quiet() || lookup_valid || walk_valid || scrub_valid);
      walk_pass();
      quiet = 0;
    end
    if (mode == "busy_once" || mode == "ce_pair" || mode == "ue_pair" || mode == "ce_ue") begin
      wait (!rst && init_done);
      while (!finishing) begin
        repeat (300 + $urandom_range(300)) @(posedge clk);
        if (finishing) break;
        quiet = 1;
        do @(posedge clk); while (!dut_quiet() || lookup_valid || walk_valid || scrub_valid);
        port_inject_phase = 1;
        if (mode == "busy_once") busy_error_round();
        else error_pair_round();
        port_inject_phase = 0;
        quiet = 0;
      end
    end
    if (mode == "inject" || mode == "inject_b2b" || mode == "bcast_flip") begin
      wait (!rst && init_done);
      while (!finishing) begin
        repeat (mode == "inject_b2b" ? 40 + $urandom_range(
            60
        ) : 300 + $urandom_range(
            300
        ))
        @(posedge clk);
        if (finishing) break;
        quiet = 1;
        do @(posedge clk); while (!dut_quiet() || lookup_valid || walk_valid || scrub_valid);
        repeat (2) @(posedge clk);
        if (!dut_quiet()) fail("pipeline not quiet");
        @(negedge clk);
        if (mode == "bcast_flip") begin
          bcast_flip_round();
        end else begin
          repeat (1 + $urandom_range(3)) inject_backdoor();
          if ($urandom_range(99) < 30) inject_through_port();
        end
        quiet = 0;
      end
    end
  end

  always @(posedge clk) if (!rst && inject_done) inject_done_count++;

  // the read that follows the marked write
  initial begin
    if (mode == "inject_read" || mode == "inject_same_cycle" || mode == "inject_rewrite"
        || mode == "inject_unread") begin
      wait (!rst && init_done);
      repeat (500) @(posedge clk);
      while (!finishing) begin
        quiet = 1;
        do @(posedge clk); while (!dut_quiet() || lookup_valid || walk_valid || scrub_valid);
        port_inject_phase = 1;
        if (mode == "inject_rewrite") inject_then_rewrite();
        else if (mode == "inject_unread") inject_unread_round();
        else inject_then_read(mode == "inject_same_cycle");
        port_inject_phase = 0;
        quiet = 0;
        repeat (100 + $urandom_range(100)) @(posedge clk);
      end
    end
  end

  task automatic wait_quiet();
    do @(posedge clk); while (!dut_quiet() || walk_valid || scrub_valid || directed_walk_due);
  endtask

  // injection through the inject port: the next port write takes the flips. Half the time a
  // scrub walk first finds a corrected entry in the set and repairs it while the error is armed,
  // and the repair must not take it. A bit beyond the entry never flips anything.
  task automatic inject_through_port();
    int set = hot_sets[$urandom_range(HOT_SETS-1)];
    int way = -1;
    int repaired = -1;
    int bit_index = $urandom_range(ENTRY_W - 1);
    bit twice = 1'($urandom_range(1));
    bit refused = $urandom_range(99) < 20;
    int done_before;
    entry_t entry;
    flip_t mask;
    for (int candidate = 0; candidate < WAYS; candidate++) begin
      if (!busy_map[set][candidate] && model_flips(
              set, candidate
          ) == '0 && state_of(
              model_entry(set, candidate)
          ) == `KMR_DIR_ST_VALID) begin
        if (way >= 0 && repaired < 0) repaired = way;
        way = candidate;
      end
    end
    if (way < 0) return;
    if (refused) bit_index = ENTRY_W + $urandom_range(63 - ENTRY_W);
    port_inject_phase = 1;
    entry = model_entry(set, way);
    entry[`KMR_DIR_E_SHARERS] = LINKS'($urandom());
    entry[`KMR_DIR_E_OWNED] = 1'b0;
    busy_map[set][way] = 1'b1;
    @(posedge clk);
    inject_arm <= 1'b1;
    inject_bit <= 6'(bit_index);
    inject_double <= twice;
    done_before = inject_done_count;
    if (repaired >= 0 && $urandom_range(1)) begin
      @(negedge clk);
      flip_half = set >> 11;
      flip_way  = repaired;
      flip_row  = set % 2048;
      flip_mask = flip_t'(1) << $urandom_range(ENTRY_W - 1);
      ->flip_go;
      #1;
      flips[key_of(set, repaired)] = flip_mask;
      injections++;
      walk_set_now(set);
      if (model_flips(set, repaired) != '0) fail("the armed walk did not repair the set");
      if (inject_done_count != done_before) fail("a repair write took the armed error");
      repairs_armed++;
    end
    writes.push_front('{set, way, entry, -1});
    if (refused) begin
      do @(posedge clk); while (writes.size() != 0 && writes[0].txn < 0);
      wait_quiet();
      repeat (20) @(posedge clk);
      if (inject_done_count != done_before) fail("an error on a bit beyond the entry was injected");
      inject_arm <= 1'b0;
      busy_map[set][way] <= 1'b0;
      refused_arms++;
      port_inject_phase = 0;
      return;
    end
    wait (inject_done);
    @(posedge clk);
    inject_arm <= 1'b0;
    busy_map[set][way] <= 1'b0;
    do @(posedge clk); while (!dut_quiet());
    if (inject_done_count != done_before + 1) fail("one arm injected more than once");
    mask = flip_t'(1) << bit_index;
    if (twice) mask |= flip_t'(1) << ((bit_index + 1) % ENTRY_W);
    flips[key_of(set, way)] = mask;
    port_injections++;
    port_inject_phase = 0;
  endtask

  // A walk of the set is offered just after the armed write is accepted, while that write may still
  // be staged, or in the same cycle as the armed write. It must report the error, because a later
  // write of the way would erase it unseen. In the second form the way is then written again and
  // the set walked once more, and the error must have been reported exactly once.
  longint reads_after_inject;

  task automatic inject_then_read(input bit same_cycle);
    int set = hot_sets[$urandom_range(HOT_SETS-1)];
    int way = -1;
    int bit_index = $urandom_range(ENTRY_W - 1);
    longint ce_before;
    entry_t entry;
    for (int candidate = 0; candidate < WAYS; candidate++) begin
      if (!busy_map[set][candidate] && model_flips(
              set, candidate
          ) == '0 && state_of(
              model_entry(set, candidate)
          ) == `KMR_DIR_ST_VALID) begin
        way = candidate;
      end
    end
    if (way < 0) return;
    entry = model_entry(set, way);
    entry[`KMR_DIR_E_SHARERS] = LINKS'($urandom());
    entry[`KMR_DIR_E_OWNED] = 1'b0;
    busy_map[set][way] = 1'b1;
    @(posedge clk);
    inject_arm <= 1'b1;
    inject_bit <= 6'(bit_index);
    inject_double <= 1'b0;
    ce_before = ce_reports;
    writes.push_front('{set, way, entry, -1});
    if (same_cycle) begin
      directed_walk_set = set;
      directed_walk_due = 1;
    end
    do @(posedge clk); while (!(update_valid && update_ready));
    directed_walk_set = set;
    directed_walk_due = !same_cycle;
    busy_map[set][way] <= 1'b0;
    wait (inject_done);
    flips[key_of(set, way)] = flip_t'(1) << bit_index;
    port_injections++;
    @(posedge clk);
    inject_arm <= 1'b0;
    wait (!directed_walk_due);
    @(negedge clk);
    wait_quiet();
    if (ce_reports == ce_before)
      fail($sformatf("the walk after the armed write of set %0d way %0d missed the error", set, way));
    if (same_cycle) begin
      busy_map[set][way] = 1'b1;
      writes.push_front('{set, way, entry, -1});
      do @(posedge clk); while (!(update_valid && update_ready));
      busy_map[set][way] <= 1'b0;
      @(negedge clk);
      wait_quiet();
      walk_set_now(set);
      if (ce_reports != ce_before + 1)
        fail($sformatf("%0d corrected errors reported for the one armed in set %0d way %0d",
                       ce_reports - ce_before, set, way));
    end
    reads_after_inject++;
  endtask

  // The tracker that wrote the armed entry writes its way again at once, with no lookup or walk
  // of the set in between. The error must still be reported, once.
  task automatic inject_then_rewrite();
    int set = hot_sets[$urandom_range(HOT_SETS-1)];
    int way = -1;
    int bit_index = $urandom_range(ENTRY_W - 1);
    bit twice = 1'($urandom_range(1));
    longint ce_before = ce_reports;
    longint ue_before = ue_reports;
    entry_t entry;
    @(negedge clk);
    for (int candidate = 0; candidate < WAYS; candidate++) begin
      if (!busy_map[set][candidate] && model_flips(set, candidate) == '0
          && state_of(model_entry(set, candidate)) == `KMR_DIR_ST_VALID)
        way = candidate;
    end
    if (way < 0) return;
    entry = model_entry(set, way);
    entry[`KMR_DIR_E_SHARERS] = LINKS'($urandom());
    entry[`KMR_DIR_E_OWNED] = 1'b0;
    busy_map[set][way] = 1'b1;
    @(posedge clk);
    inject_arm <= 1'b1;
    inject_bit <= 6'(bit_index);
    inject_double <= twice;
    writes.push_front('{set, way, entry, -1});
    do @(posedge clk); while (!(update_valid && update_ready));
    writes.push_front('{set, way, entry, -1});
    wait (inject_done);
    flips[key_of(set, way)] = (flip_t'(1) << bit_index)
        | (twice ? flip_t'(1) << ((bit_index + 1) % ENTRY_W) : flip_t'(0));
    port_injections++;
    @(posedge clk);
    inject_arm <= 1'b0;
    do @(posedge clk); while (writes.size() != 0 && writes[0].txn < 0);
    busy_map[set][way] <= 1'b0;
    @(negedge clk);
    wait_quiet();
    if (ce_reports + ue_reports != ce_before + ue_before + 1)
      fail($sformatf("%0d errors reported for the one armed in set %0d way %0d, written again at once",
                     ce_reports + ue_reports - ce_before - ue_before, set, way));
    reads_after_inject++;
  endtask

  // Six errors are armed one after another with no read of their sets, more than the directory
  // keeps, so the armed write waits for a read of the first kept error. Each way is then written
  // again, and every error must have been reported exactly once.
  longint unread_rounds;

  task automatic inject_unread_round();
    int sets[6];
    int ways[6];
    entry_t entries[6];
    int count = 0;
    longint reports_before = ce_reports + ue_reports;
    for (int round = 0; round < 6; round++) begin
      int set = hot_sets[$urandom_range(HOT_SETS-1)];
      int way = -1;
      int bit_index = $urandom_range(ENTRY_W - 1);
      bit twice = 1'($urandom_range(1));
      entry_t entry;
      @(negedge clk);
      for (int candidate = 0; candidate < WAYS; candidate++) begin
        if (!busy_map[set][candidate] && model_flips(set, candidate) == '0
            && state_of(model_entry(set, candidate)) == `KMR_DIR_ST_VALID)
          way = candidate;
      end
      if (way < 0) continue;
      entry = model_entry(set, way);
      entry[`KMR_DIR_E_SHARERS] = LINKS'($urandom());
      entry[`KMR_DIR_E_OWNED] = 1'b0;
      busy_map[set][way] = 1'b1;
      @(posedge clk);
      inject_arm <= 1'b1;
      inject_bit <= 6'(bit_index);
      inject_double <= twice;
      writes.push_front('{set, way, entry, -1});
      wait (inject_done);
      flips[key_of(set, way)] = (flip_t'(1) << bit_index)
          | (twice ? flip_t'(1) << ((bit_index + 1) % ENTRY_W) : flip_t'(0));
      port_injections++;
      @(posedge clk);
      inject_arm <= 1'b0;
      do @(posedge clk); while (writes.size() != 0 && writes[0].txn < 0);
      busy_map[set][way] <= 1'b0;
      sets[count] = set;
      ways[count] = way;
      entries[count] = entry;
      count++;
    end
    @(negedge clk);
    for (int index = 0; index < count; index++) begin
      busy_map[sets[index]][ways[index]] = 1'b1;
      writes.push_front('{sets[index], ways[index], entries[index], -1});
    end
    do @(posedge clk); while (writes.size() != 0 && writes[0].txn < 0);
    for (int index = 0; index < count; index++) busy_map[sets[index]][ways[index]] <= 1'b0;
    @(negedge clk);
    wait_quiet();
    if (ce_reports + ue_reports != reports_before + count)
      fail($sformatf("%0d errors reported for %0d armed and written again unread",
                     ce_reports + ue_reports - reports_before, count));
    if (count > 4) unread_rounds++;
  endtask

  task automatic backdoor(input int set, input int way, input flip_t mask);
    @(negedge clk);
    flip_half = set >> 11;
    flip_way  = way;
    flip_row  = set % 2048;
    flip_mask = mask;
    ->flip_go;
    #1;
    flips[key_of(set, way)] = mask;
    injections++;
  endtask

  task automatic walk_set_now(input int set);
    directed_walk_set = set;
    directed_walk_due = 1;
    wait (!directed_walk_due);
    @(negedge clk);
    wait_quiet();
  endtask

  // A single-bit and then a double error in a way that the home tracker holds are each reported by
  // the first of three walks of the set and never again. The corrected way is written back, and the
  // lost one is freed without joining the broadcast way.
  longint busy_rounds;

  task automatic busy_error_round();
    int set = hot_sets[$urandom_range(HOT_SETS-1)];
    int way = -1;
    int first = $urandom_range(ENTRY_W - 1);
    longint ce_before = ce_reports;
    longint ue_before = ue_reports;
    longint conversions_before = conversions;
    @(negedge clk);
    for (int candidate = 0; candidate < WAYS; candidate++) begin
      if (model_flips(set, candidate) != '0) return;
      if (!busy_map[set][candidate] && state_of(model_entry(set, candidate)) == `KMR_DIR_ST_VALID)
        way = candidate;
    end
    if (way < 0) return;
    busy_map[set][way] = 1'b1;
    backdoor(set, way, flip_t'(1) << first);
    repeat (3) walk_set_now(set);
    if (ce_reports != ce_before + 1)
      fail($sformatf("a corrected error in held way %0d of set %0d reported %0d times", way, set,
                     ce_reports - ce_before));
    backdoor(set, way, (flip_t'(1) << first) | (flip_t'(1) << ((first + 1) % ENTRY_W)));
    repeat (3) walk_set_now(set);
    if (ue_reports != ue_before + 1)
      fail($sformatf("an uncorrectable error in held way %0d of set %0d reported %0d times", way,
                     set, ue_reports - ue_before));
    if (conversions != conversions_before || model_entry(set, way) != '0)
      fail($sformatf("the lost held way %0d of set %0d was counted or kept", way, set));
    busy_map[set][way] <= 1'b0;
    busy_rounds++;
  endtask

  // Two ways of one set take errors before any read of it: two single-bit errors, two double
  // errors, or one of each. The first of three reads of the set counts both and repairs both, so
  // the reads together count each error once. One lost way is sometimes held by the home tracker.
  longint pair_rounds;
  longint pair_held;

  task automatic error_pair_round();
    int set = hot_sets[$urandom_range(HOT_SETS-1)];
    int ways[$];
    int picked[2];
    int held = -1;
    int ce_want = mode == "ce_pair" ? 2 : (mode == "ce_ue" ? 1 : 0);
    int ue_want = 2 - ce_want;
    longint ce_before = ce_reports;
    longint ue_before = ue_reports;
    @(negedge clk);
    for (int candidate = 0; candidate < WAYS; candidate++) begin
      if (model_flips(set, candidate) != '0) return;
      if (!busy_map[set][candidate] && state_of(model_entry(set, candidate)) != `KMR_DIR_ST_BCAST)
        ways.push_back(candidate);
    end
    if (ways.size() < 2) return;
    picked[0] = ways[$urandom_range(ways.size() - 1)];
    do picked[1] = ways[$urandom_range(ways.size() - 1)]; while (picked[1] == picked[0]);

    for (int index = 0; index < 2; index++) begin
      int first = $urandom_range(ENTRY_W - 1);
      flip_t mask = flip_t'(1) << first;
      if (index >= ce_want) mask |= flip_t'(1) << ((first + 1) % ENTRY_W);
      backdoor(set, picked[index], mask);
    end
    if (ue_want != 0 && $urandom_range(99) < 30) begin
      held = picked[ce_want];
      busy_map[set][held] = 1'b1;
      pair_held++;
    end

    repeat (3) walk_set_now(set);
    if (held >= 0) busy_map[set][held] <= 1'b0;
    if (ce_reports - ce_before != ce_want || ue_reports - ue_before != ue_want)
      fail($sformatf(
           "ways %0d and %0d of set %0d: %0d corrected and %0d uncorrectable errors counted, expected %0d and %0d",
           picked[0], picked[1], set, ce_reports - ce_before, ue_reports - ue_before, ce_want,
           ue_want));
    pair_rounds++;
  endtask

  // Single-bit errors in sets that no lookup reads are found and written back corrected by one
  // walk over every set, and a second walk finds nothing.
  longint walk_pass_errors;

  task automatic walk_all();
    for (int set = 0; set < SETS; set++) begin
      directed_walk_set = set;
      directed_walk_due = 1;
      wait (!directed_walk_due);
    end
    @(negedge clk);
    wait_quiet();
  endtask

  task automatic walk_pass();
    int placed[$];
    longint ce_before;
    port_inject_phase = 1;
    while (placed.size() < 30) begin
      int set = $urandom_range(SETS - 1);
      int way = $urandom_range(WAYS - 1);
      bit used = 0;
      foreach (hot_sets[index]) if (hot_sets[index] == set) used = 1;
      foreach (placed[index]) if (placed[index] / WAYS == set) used = 1;
      if (used || busy_map[set] != '0) continue;
      backdoor(set, way, flip_t'(1) << $urandom_range(ENTRY_W - 1));
      placed.push_back(key_of(set, way));
    end
    ce_before = ce_reports;
    walk_all();
    foreach (placed[index]) begin
      if (flips.exists(placed[index])) fail("a walk left a single-bit error in place");
    end
    if (ce_reports - ce_before != 30) fail($sformatf("%0d corrected errors reported for 30 placed",
                                                     ce_reports - ce_before));
    walk_pass_errors = ce_reports - ce_before;
    walk_all();
    if (ce_reports - ce_before != 30) fail("the second walk found errors again");
    port_inject_phase = 0;
  endtask

  // A broadcast way whose top state bit takes a double error reads as a free or a valid entry,
  // and the rewrite that finds it must still saturate the count.
  longint bcast_flips;

  task automatic bcast_flip_round();
    int set;
    int way = -1;
    int first;
    int sets[$];
    foreach (model[key]) begin
      if (state_of(model[key]) == `KMR_DIR_ST_VALID) sets.push_back(key / WAYS);
    end
    if (sets.size() == 0) return;
    set = sets[$urandom_range(sets.size() - 1)];
    for (int candidate = 0; candidate < WAYS; candidate++) begin
      if (model_flips(set, candidate) != '0
          || state_of(model_entry(set, candidate)) == `KMR_DIR_ST_BCAST)
        return;
      if (!busy_map[set][candidate] && state_of(model_entry(set, candidate)) == `KMR_DIR_ST_VALID)
        way = candidate;
    end
    if (way < 0) return;
    first = $urandom_range(ENTRY_W - 1);
    backdoor(set, way, (flip_t'(1) << first) | (flip_t'(1) << ((first + 1 + $urandom_range(
             ENTRY_W - 2)) % ENTRY_W)));
    walk_set_now(set);
    if (model_entry(set, way) != bcast_entry(1)) return;
    backdoor(set, way, (flip_t'(1) << (STATE_LSB + 1)) | (flip_t'(1) << ($urandom_range(
             1) ? STATE_LSB : $urandom_range(STATE_LSB - 1))));
    walk_set_now(set);
    if (model_entry(set, way) != bcast_entry(255))
      fail($sformatf("lost broadcast way %0d of set %0d did not saturate its count", way, set));
    bcast_flips++;
  endtask

  // coverage of the three ways a repair reaches younger accesses, and of staged forwarding
  always @(posedge clk) begin
    if (!rst && dut.u_resolve.repair_valid_reg) begin
      if (dut.forward_valid_reg && dut.u_resolve.repair_set_reg == dut.forward_set_reg) begin
        repair_forwards[0]++;
      end
      if (dut.u_resolve.a_valid_reg && dut.u_resolve.a_bypass_same_reg) repair_forwards[1]++;
      if (dut.u_resolve.b_valid_reg && dut.u_resolve.b_patch_same_reg) repair_forwards[2]++;
    end
    if (!rst && dut.forward_valid_reg) begin
      for (int slot = 0; slot < 4; slot++) begin
        if (dut.u_write.valid_reg[slot] && dut.u_write.set_reg[slot] == dut.forward_set_reg)
          staged_forwards++;
      end
    end
  end

  // end of test
  initial begin
    wait (cycle >= cycles_limit);
    finishing = 1;
    wait (!port_inject_phase);
    repeat (200) @(posedge clk);
    if (expected.size() != 0 || accesses.size() != 0) fail("accesses left in flight");
    $display(
        "tb_dir: %0d accesses, %0d results, %0d hits, %0d free and %0d valid victims, %0d without a victim",
        issued, results, hits, free_victims, live_victims, no_victims);
    $display(
        "tb_dir: %0d same-set accesses in consecutive cycles, %0d victims moved by a claim, %0d refused",
        same_set_next, claim_masked, victims_refused);
    $display("tb_dir: %0d updates, %0d releases, %0d walks, %0d resets", updates, releases, walks,
             resets);
    $display("tb_dir: %0d ram and %0d port injections, %0d ce and %0d ue reports, %0d conversions",
             injections, port_injections, ce_reports, ue_reports, conversions);
    $display("tb_dir: %0d sets with two errors, %0d of them with a held lost way", pair_rounds,
             pair_held);
    $display("tb_dir: %0d repairs while armed, %0d arms beyond the entry, %0d broadcast ways lost",
             repairs_armed, refused_arms, bcast_flips);
    $display(
        "tb_dir: repairs seen by younger accesses at forward %0d, classify %0d, repair %0d; %0d staged forwards",
        repair_forwards[0], repair_forwards[1], repair_forwards[2], staged_forwards);
    $display("tb_dir: an access was taken in %0d of %0d cycles that offered one (%.3f)",
             taken_cycles, offered_cycles, real'(taken_cycles) / real'(offered_cycles));
    if (results == 0) fail("no results");
    if (mode == "b2b" && same_set_next < 1000) fail("too few back-to-back accesses on one set");
    if ((mode == "inject" || mode == "inject_b2b")
        && (ce_reports == 0 || ue_reports == 0 || port_injections == 0)) begin
      fail("injection did not reach both error kinds and the inject port");
    end
    if (mode == "inject" && (repairs_armed == 0 || refused_arms == 0)) begin
      fail("no repair while armed or no arm beyond the entry");
    end
    if (mode == "inject_b2b" && (repair_forwards[0] == 0 || repair_forwards[1] == 0
        || repair_forwards[2] == 0)) begin
      fail("a repair did not reach a younger access of its set at every stage");
    end
    if (mode == "reset" && resets == 0) fail("no reset");
    if ((mode == "inject_read" || mode == "inject_same_cycle" || mode == "inject_rewrite")
        && reads_after_inject < 20)
      fail("too few armed writes were read");
    if (mode == "walk_pass" && walk_pass_errors != 30) fail("the walk pass did not run");
    if (mode == "inject_unread" && unread_rounds < 5) fail($sformatf("only %0d rounds armed more than four errors", unread_rounds));
    if ((mode == "ce_pair" || mode == "ue_pair" || mode == "ce_ue") && pair_rounds < 20)
      fail($sformatf("only %0d sets took two errors", pair_rounds));
    if ((mode == "ue_pair" || mode == "ce_ue") && pair_held == 0) fail("no lost way was held");
    if (mode == "busy_once" && busy_rounds < 10) fail($sformatf("only %0d held ways took errors", busy_rounds));
    if (mode == "bcast_flip" && bcast_flips < 5) fail($sformatf("only %0d broadcast ways lost",
                                                               bcast_flips));
    $display("TEST PASSED");
    $finish;
  end

endmodule
