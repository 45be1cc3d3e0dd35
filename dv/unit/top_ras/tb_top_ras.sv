`include "kmr_defs.vh"

module tb_top_ras;

  localparam int SLICES = `KMR_SLICES;
  localparam int CLUSTERS = `KMR_CLUSTERS;
  localparam int LINKS = `KMR_LINKS;
  localparam int CLASSES = `KMR_ERR_CLASSES;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int SET_W = `KMR_SF_SET_W;
  localparam int INFO_W = 29;
  localparam int EVENTS_W = 9;
  localparam int INIT_LIMIT = `KMR_LINK_INIT_TIMEOUT;
  localparam int PORT_ERR_W = `KMR_PORT_ERR_W;
  localparam int SF_ERR_W = `KMR_SF_ERR_W;
  localparam int DIR_ERR_W = `KMR_DIR_ERR_W;
  localparam int SLICE_ERR_W = `KMR_SLICE_ERR_W;
  localparam int SLICE_SOURCES = `KMR_SLICE_ERR_SOURCES;

  // LOG_INFO fields as the register table gives them
  localparam int INFO_SLICE = 0;
  localparam int INFO_CLUSTER = 2;
  localparam int INFO_CORE = 4;
  localparam int INFO_LINK = 7;
  localparam int INFO_SET = 14;
  localparam int INFO_DETAIL = 26;

  logic   clk = 1'b0;
  logic   rst;
  longint cycle;
  string  mode;

  always #2 clk = ~clk;

  // event sources
  logic [SLICES*CLUSTERS*SF_ERR_W-1:0] sf_ce;
  logic [SLICES*CLUSTERS*SF_ERR_W-1:0] sf_ue;
  logic [SLICES*CLUSTERS*SET_W-1:0] sf_set;
  logic [SLICES*DIR_ERR_W-1:0] dir_ce;
  logic [SLICES*DIR_ERR_W-1:0] dir_ue;
  logic [SLICES*LINE_W-1:0] dir_ce_line;
  logic [SLICES*LINE_W-1:0] dir_ue_line;
  logic [SLICES*SLICE_ERR_W-1:0] slice_protocol;
  logic [SLICES-1:0] timeout;
  logic [SLICES*2-1:0] timeout_level;
  logic [SLICES*2-1:0] timeout_cluster;
  logic [SLICES*3-1:0] timeout_core;
  logic [SLICES*2-1:0] timeout_link;
  logic [SLICES*LINE_W-1:0] timeout_line;
  logic [SLICES-1:0] poison_lost;
  logic [SLICES*LINE_W-1:0] poison_lost_line;
  logic [CLUSTERS*PORT_ERR_W-1:0] port_protocol;
  logic [SLICES-1:0] slice_poison_cluster;
  logic [SLICES*2-1:0] slice_poison_cluster_id;
  logic [SLICES*LINE_W-1:0] slice_poison_cluster_line;
  logic [SLICES*2-1:0] slice_poison_link;
  logic [SLICES*2-1:0] slice_poison_link_id;
  logic [SLICES*LINE_W-1:0] slice_poison_link_line;
  logic [CLUSTERS*8-1:0] contain_core_mask;
  logic [CLUSTERS*8-1:0] events_core_mask;
  logic [LINKS-1:0] link_crc;
  logic [LINKS-1:0] link_replay;
  logic [LINKS-1:0] link_retrain;
  logic [LINKS-1:0] link_down_event;
  logic [LINKS-1:0] link_contain_event;
  logic [EVENTS_W-1:0] mem_count;
  logic [LINE_W-1:0] mem_line;
  logic [INFO_W-1:0] mem_info;
  logic [EVENTS_W-1:0] poison_count;
  logic [LINE_W-1:0] poison_line;
  logic [INFO_W-1:0] poison_info;
  logic [CLASSES*EVENTS_W-1:0] evt_count;
  logic [CLASSES*LINE_W-1:0] evt_line;
  logic [CLASSES*INFO_W-1:0] evt_info;

  kmr_top_events #(
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W)
  ) u_events (
      .clk(clk),
      .rst(rst),
      .s_sf_ce(sf_ce),
      .s_sf_ue(sf_ue),
      .s_sf_set(sf_set),
      .s_dir_ce(dir_ce),
      .s_dir_ue(dir_ue),
      .s_dir_ce_line(dir_ce_line),
      .s_dir_ue_line(dir_ue_line),
      .s_slice_protocol(slice_protocol),
      .s_timeout(timeout),
      .s_timeout_level(timeout_level),
      .s_timeout_cluster(timeout_cluster),
      .s_timeout_core(timeout_core),
      .s_timeout_link(timeout_link),
      .s_timeout_line(timeout_line),
      .s_poison_lost(poison_lost),
      .s_poison_lost_line(poison_lost_line),
      .s_port_protocol(port_protocol),
      .s_slice_poison_cluster(slice_poison_cluster),
      .s_slice_poison_cluster_id(slice_poison_cluster_id),
      .s_slice_poison_cluster_line(slice_poison_cluster_line),
      .s_slice_poison_link(slice_poison_link),
      .s_slice_poison_link_id(slice_poison_link_id),
      .s_slice_poison_link_line(slice_poison_link_line),
      .s_link_crc(link_crc),
      .s_link_replay(link_replay),
      .s_link_retrain(link_retrain),
      .s_link_down(link_down_event),
      .s_link_contain(link_contain_event),
      .s_contain_core_mask(events_core_mask),
      .s_mem_count(mem_count),
      .s_mem_line(mem_line),
      .s_mem_info(mem_info),
      .s_poison_count(poison_count),
      .s_poison_line(poison_line),
      .s_poison_info(poison_info),
      .m_evt_count(evt_count),
      .m_evt_line(evt_line),
      .m_evt_info(evt_info)
  );

  // containment
  logic sweep_done;
  logic [LINKS-1:0] link_enable;
  logic [LINKS-1:0] layer_up;
  logic [LINKS-1:0] layer_down;
  logic [LINKS-1:0] contain;
  logic [LINKS-1:0] slice_link_up;
  logic [LINKS-1:0] contained;
  logic [LINKS-1:0] by_init;
  logic [LINKS-1:0] by_timeout;
  logic [LINKS-1:0] link_timeout;
  logic [LINKS-1:0] evt_down;
  logic [LINKS-1:0] evt_contain;

  kmr_top_contain u_contain (
      .clk(clk),
      .rst(rst),
      .sweep_done(sweep_done),
      .cfg_link_enable(link_enable),
      .s_timeout(link_timeout),
      .s_layer_up(layer_up),
      .s_layer_down(layer_down),
      .m_contain(contain),
      .m_slice_link_up(slice_link_up),
      .m_contained(contained),
      .m_by_init(by_init),
      .m_by_timeout(by_timeout),
      .m_evt_down(evt_down),
      .m_evt_contain(evt_contain)
  );

  // registers, with the contained-core mask fed back to the event merge in core mode
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic [CLUSTERS*8-1:0] core_request;
  logic [CLUSTERS*8-1:0] ras_core_mask;
  logic [23:0] cfg_timeout_core;
  logic [23:0] cfg_timeout_snoop;
  logic [23:0] cfg_timeout_req;
  logic [15:0] cfg_replay_timeout;
  logic [15:0] cfg_retrain_timeout;
  logic [23:0] cfg_scrub_interval;
  logic [15:0] cfg_hold;
  logic [LINKS-1:0] cfg_link_enable;
  logic cfg_inject_arm;
  logic cfg_inject_target;
  logic cfg_inject_double;
  logic [1:0] cfg_inject_slice;
  logic [1:0] cfg_inject_cluster;
  logic [5:0] cfg_inject_bit;
  bit core_mode;

  assign events_core_mask = core_mode ? ras_core_mask : contain_core_mask;

  kmr_ras #(
      .INFO_W  (INFO_W),
      .EVENTS_W(EVENTS_W)
  ) u_ras (
      .clk(clk),
      .rst(rst),
      .socket_id(2'd1),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_pready(pready),
      .s_apb_prdata(prdata),
      .s_apb_pslverr(pslverr),
      .irq(irq),
      .evt_count(evt_count),
      .evt_line(evt_line),
      .evt_info(evt_info),
      .sweep_done(sweep_done),
      .home_open(1'b0),
      .link_up(layer_up),
      .link_down(layer_down),
      .cleanup_done('0),
      .contain_core_set(core_request),
      .contain_core_mask(ras_core_mask),
      .contain_link(contained),
      .contain_link_timeout(by_timeout),
      .contain_link_init(by_init),
      .perf_lookup('0),
      .inject_done(1'b0),
      .cfg_timeout_core(cfg_timeout_core),
      .cfg_timeout_snoop(cfg_timeout_snoop),
      .cfg_timeout_req(cfg_timeout_req),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_retrain_timeout(cfg_retrain_timeout),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_hold(cfg_hold),
      .cfg_link_enable(cfg_link_enable),
      .cfg_inject_arm(cfg_inject_arm),
      .cfg_inject_target(cfg_inject_target),
      .cfg_inject_double(cfg_inject_double),
      .cfg_inject_slice(cfg_inject_slice),
      .cfg_inject_cluster(cfg_inject_cluster),
      .cfg_inject_bit(cfg_inject_bit)
  );

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1);
  endtask

  // expected information word of each source, by class
  function automatic logic [INFO_W-1:0] info_of(input int class_number, input int source,
                                                input logic [SET_W-1:0] set,
                                                input logic [LINE_W-1:0] line);
    logic [INFO_W-1:0] info = '0;
    logic [11:0] dir_set;
    case (4'(class_number))
      `KMR_ERR_SF_CE, `KMR_ERR_SF_UE: begin
        info[INFO_SLICE+:2] = 2'(source / CLUSTERS);
        info[INFO_CLUSTER+:2] = 2'(source % CLUSTERS);
        info[INFO_SET+:12] = 12'(set);
      end
      `KMR_ERR_DIR_CE, `KMR_ERR_DIR_UE: begin
        dir_set = line[13:2] ^ line[25:14] ^ line[37:26];
        info[INFO_SLICE+:2] = 2'(source);
        info[INFO_SET+:12] = dir_set;
      end
      `KMR_ERR_LINK_REPLAY: begin
        info[INFO_LINK+:2]   = 2'(source / 2);
        info[INFO_DETAIL+:2] = 2'(source % 2);
      end
      `KMR_ERR_LINK_RETRAIN, `KMR_ERR_LINK_DOWN: info[INFO_LINK+:2] = 2'(source);
      `KMR_ERR_CONTAIN: begin
        if (source < LINKS) begin
          info[INFO_LINK+:2]   = 2'(source);
          info[INFO_DETAIL+:2] = 2'd1;
        end else begin
          info[INFO_CLUSTER+:2] = 2'((source - LINKS) / 8);
          info[INFO_CORE+:3] = 3'((source - LINKS) % 8);
        end
      end
      `KMR_ERR_TIMEOUT: begin
        info[INFO_SLICE+:2] = 2'(source);
        info[INFO_CLUSTER+:2] = timeout_cluster[source*2+:2];
        info[INFO_CORE+:3] = timeout_core[source*3+:3];
        info[INFO_LINK+:2] = timeout_link[source*2+:2];
        info[INFO_DETAIL+:2] = timeout_level[source*2+:2];
      end
      // memory, DAT up taken by each slice, link beats taken by the remote side and the home of
      // each slice, lost data by slice
      `KMR_ERR_POISON: begin
        if (source == 0) begin
          info = poison_info;
        end else if (source <= SLICES) begin
          info[INFO_CLUSTER+:2] = slice_poison_cluster_id[(source-1)*2+:2];
          info[INFO_DETAIL+:2]  = 2'd1;
        end else if (source <= 3 * SLICES) begin
          info[INFO_LINK+:2]   = slice_poison_link_id[(source-1-SLICES)/2*2+:2];
          info[INFO_DETAIL+:2] = 2'd2;
        end else begin
          info[INFO_SLICE+:2]  = 2'(source - 1 - 3 * SLICES);
          info[INFO_DETAIL+:2] = 2'd3;
        end
      end
      `KMR_ERR_PROTOCOL: begin
        if (source < CLUSTERS) info[INFO_CLUSTER+:2] = 2'(source);
        else info[INFO_SLICE+:2] = 2'((source - CLUSTERS) / SLICE_SOURCES);
      end
      default: info = '0;
    endcase
    return info;
  endfunction

  // sources per class
  function automatic int sources_of(input int class_number);
    case (4'(class_number))
      `KMR_ERR_SF_CE, `KMR_ERR_SF_UE: return SLICES * CLUSTERS;
      `KMR_ERR_DIR_CE, `KMR_ERR_DIR_UE: return SLICES;
      `KMR_ERR_LINK_REPLAY: return 2 * LINKS;
      `KMR_ERR_LINK_RETRAIN, `KMR_ERR_LINK_DOWN: return LINKS;
      `KMR_ERR_CONTAIN: return LINKS + CLUSTERS * 8;
      `KMR_ERR_PROTOCOL: return CLUSTERS + SLICE_SOURCES * SLICES;
      `KMR_ERR_TIMEOUT: return SLICES;
      `KMR_ERR_POISON: return 1 + 4 * SLICES;
      `KMR_ERR_MEM: return 1;
      default: return 0;
    endcase
  endfunction

  // scoreboard: every event of a class is counted exactly once, each record passed on is one of the
  // events given, and the first one logged is one of the events of the first cycle with any
  typedef struct {
    logic [INFO_W-1:0] info;
    logic [LINE_W-1:0] line;
    longint born;
  } record_t;

  longint injected[CLASSES];
  longint emitted[CLASSES];
  longint first_cycle[CLASSES];
  record_t first_expected[CLASSES][$];
  bit first_known[CLASSES];
  bit first_seen[CLASSES];
  record_t waiting[CLASSES][$];

  // contained cores accumulate until reset
  logic [CLUSTERS*8-1:0] core_mask_next;

  task automatic inject(input int class_number, input int source, input logic [INFO_W-1:0] info,
                        input logic [LINE_W-1:0] line);
    injected[class_number]++;
    if (!first_known[class_number]) begin
      first_known[class_number] = 1;
      first_cycle[class_number] = cycle;
    end
    if (first_cycle[class_number] == cycle)
      first_expected[class_number].push_back('{info, line, cycle});
    waiting[class_number].push_back('{info, line, cycle});
  endtask

  task automatic observe();
    for (int class_number = 0; class_number < CLASSES; class_number++) begin
      logic [INFO_W-1:0] info;
      logic [LINE_W-1:0] line;
      int count;
      int found[$];
      count = int'(evt_count[class_number*EVENTS_W+:EVENTS_W]);
      if (count == 0) continue;
      info = evt_info[class_number*INFO_W+:INFO_W];
      line = evt_line[class_number*LINE_W+:LINE_W];
      emitted[class_number] += count;
      if (emitted[class_number] > injected[class_number])
        fail($sformatf("class %0d: %0d events counted, %0d given", class_number,
                       emitted[class_number], injected[class_number]));
      if (!first_seen[class_number]) begin
        first_seen[class_number] = 1;
        found = first_expected[class_number].find_first_index with (
            item.info === info && item.line === line);
        if (found.size() == 0)
          fail($sformatf("class %0d: first event info %h line %h is none of the first cycle's",
                         class_number, info, line));
      end
      // the events of one cycle are counted together, so the count takes exactly one cycle's events
      if (waiting[class_number][count-1].born != waiting[class_number][0].born ||
          (waiting[class_number].size() > count &&
           waiting[class_number][count].born == waiting[class_number][0].born))
        fail($sformatf("class %0d: count %0d for the events of one cycle", class_number, count));
      found = waiting[class_number].find_first_index with (item.info === info && item.line === line);
      if (found.size() == 0 || found[0] >= count)
        fail($sformatf("class %0d: unexpected event info %h line %h", class_number, info, line));
      repeat (count) void'(waiting[class_number].pop_front());
    end
  endtask

  // entries in error that one set read of a source reports, several in one in five random reads
  function automatic int entries_of(input int ways, input int only_class);
    if (only_class >= 0 || $urandom_range(4) != 0) return 1;
    return $urandom_range(ways, 2);
  endfunction

  // one cycle of random events, rate in percent per source
  // With only_class set, exactly several events of that class are given, from different sources.
  task automatic drive_events(input int rate, input int only_class = -1, input int several = 0);
    int order[$];
    bit chosen[int];
    int entries;
    sf_ce = '0;
    sf_ue = '0;
    dir_ce = '0;
    dir_ue = '0;
    slice_protocol = '0;
    port_protocol = '0;
    link_crc = '0;
    link_replay = '0;
    link_retrain = '0;
    link_down_event = '0;
    link_contain_event = '0;
    mem_count = 0;
    poison_count = 0;
    timeout = '0;
    poison_lost = '0;
    slice_poison_cluster = '0;
    slice_poison_link = '0;
    core_mask_next = contain_core_mask;
    for (int slice = 0; slice < SLICES; slice++) begin
      timeout_level[slice*2+:2] = 2'($urandom_range(2));
      timeout_cluster[slice*2+:2] = 2'($urandom());
      timeout_core[slice*3+:3] = 3'($urandom());
      timeout_link[slice*2+:2] = 2'($urandom_range(2));
      timeout_line[slice*LINE_W+:LINE_W] = {8'($urandom()), 32'($urandom())};
      poison_lost_line[slice*LINE_W+:LINE_W] = {8'($urandom()), 32'($urandom())};
      slice_poison_cluster_id[slice*2+:2] = 2'($urandom());
      slice_poison_cluster_line[slice*LINE_W+:LINE_W] = {8'($urandom()), 32'($urandom())};
      slice_poison_link_id[slice*2+:2] = 2'($urandom_range(2));
      slice_poison_link_line[slice*LINE_W+:LINE_W] = {8'($urandom()), 32'($urandom())};
    end
    for (int source = 0; source < SLICES * CLUSTERS; source++) begin
      sf_set[source*SET_W+:SET_W] = SET_W'($urandom());
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      dir_ce_line[slice*LINE_W+:LINE_W] = {8'($urandom()), 32'($urandom())};
      dir_ue_line[slice*LINE_W+:LINE_W] = {8'($urandom()), 32'($urandom())};
    end
    mem_line = {8'($urandom()), 32'($urandom())};
    mem_info = INFO_W'($urandom());
    poison_line = {8'($urandom()), 32'($urandom())};
    poison_info = INFO_W'($urandom_range(1)) << 28;

    if (only_class >= 0) begin
      for (int source = 0; source < sources_of(only_class); source++) order.push_back(source);
      order.shuffle();
      for (int index = 0; index < several && index < order.size(); index++) chosen[order[index]] = 1;
    end

    for (int class_number = 0; class_number < CLASSES; class_number++) begin
      for (int source = 0; source < sources_of(class_number); source++) begin
        logic [ SET_W-1:0] set;
        logic [LINE_W-1:0] line;
        if (only_class >= 0) begin
          if (class_number != only_class || !chosen.exists(source)) continue;
        end else if ($urandom_range(99) >= rate) begin
          continue;
        end
        set  = '0;
        line = '0;
        entries = 1;
        case (4'(class_number))
          `KMR_ERR_SF_CE: begin
            entries = entries_of(`KMR_SF_WAYS, only_class);
            sf_ce[source*SF_ERR_W+:SF_ERR_W] = SF_ERR_W'(entries);
            set = sf_set[source*SET_W+:SET_W];
          end
          `KMR_ERR_SF_UE: begin
            entries = entries_of(`KMR_SF_WAYS, only_class);
            sf_ue[source*SF_ERR_W+:SF_ERR_W] = SF_ERR_W'(entries);
            set = sf_set[source*SET_W+:SET_W];
          end
          `KMR_ERR_DIR_CE: begin
            entries = entries_of(`KMR_DIR_WAYS, only_class);
            dir_ce[source*DIR_ERR_W+:DIR_ERR_W] = DIR_ERR_W'(entries);
            line = dir_ce_line[source*LINE_W+:LINE_W];
          end
          `KMR_ERR_DIR_UE: begin
            entries = entries_of(`KMR_DIR_WAYS, only_class);
            dir_ue[source*DIR_ERR_W+:DIR_ERR_W] = DIR_ERR_W'(entries);
            line = dir_ue_line[source*LINE_W+:LINE_W];
          end
          `KMR_ERR_LINK_REPLAY:
          if (source % 2 == 0) link_crc[source/2] = 1;
          else link_replay[source/2] = 1;
          `KMR_ERR_LINK_RETRAIN: link_retrain[source] = 1;
          `KMR_ERR_LINK_DOWN: link_down_event[source] = 1;
          `KMR_ERR_CONTAIN: begin
            if (source < LINKS) begin
              link_contain_event[source] = 1;
            end else if (core_mask_next[source-LINKS]) begin
              continue;
            end else begin
              core_mask_next[source-LINKS] = 1;
            end
          end
          `KMR_ERR_TIMEOUT: begin
            timeout[source] = 1;
            line = timeout_line[source*LINE_W+:LINE_W];
          end
          `KMR_ERR_PROTOCOL:
          if (source < CLUSTERS) port_protocol[source*PORT_ERR_W+:PORT_ERR_W] = 1;
          else
            slice_protocol[(source-CLUSTERS)/SLICE_SOURCES*SLICE_ERR_W+:SLICE_ERR_W] += 1'b1;
          `KMR_ERR_MEM: begin
            // the memory adapter counts its own sources
            mem_count = only_class == `KMR_ERR_MEM ? EVENTS_W'(several) : EVENTS_W'(1);
            line = mem_line;
            for (int extra = 1; extra < int'(mem_count); extra++)
            inject(class_number, source, mem_info, line);
          end
          default: begin
            if (source == 0) begin
              poison_count = 1;
              line = poison_line;
            end else if (source <= SLICES) begin
              slice_poison_cluster[source-1] = 1;
              line = slice_poison_cluster_line[(source-1)*LINE_W+:LINE_W];
            end else if (source <= 3 * SLICES) begin
              slice_poison_link[(source-1-SLICES)/2*2+:2] += 2'd1;
              line = slice_poison_link_line[(source-1-SLICES)/2*LINE_W+:LINE_W];
            end else begin
              poison_lost[source-1-3*SLICES] = 1;
              line = poison_lost_line[(source-1-3*SLICES)*LINE_W+:LINE_W];
            end
          end
        endcase
        if (class_number == `KMR_ERR_MEM) inject(class_number, source, mem_info, line);
        else
          repeat (entries) inject(class_number, source, info_of(class_number, source, set, line), line);
      end
    end
    contain_core_mask = core_mask_next;
  endtask

  task automatic events_test(input int cycles);
    for (int step = 0; step < cycles; step++) begin
      // bursts in which most sources fire in the same cycles, then quiet stretches
      int rate = (step / 500) % 3 == 0 ? 60 : 2;
      @(negedge clk);
      observe();
      drive_events(rate);
      cycle++;
    end
    @(negedge clk);
    observe();
    drive_events(0);
    for (int step = 0; step < 200000; step++) begin
      bit busy = 0;
      for (int class_number = 0; class_number < CLASSES; class_number++)
      busy |= emitted[class_number] != injected[class_number];
      if (!busy) break;
      @(negedge clk);
      observe();
      cycle++;
    end
    for (int class_number = 0; class_number < CLASSES; class_number++) begin
      $display("class %0d: %0d injected, %0d emitted", class_number, injected[class_number],
               emitted[class_number]);
      if (emitted[class_number] != injected[class_number]) fail("events lost or repeated");
      if (injected[class_number] == 0) fail("a class had no event");
      check_log(class_number, injected[class_number], first_expected[class_number]);
    end
  endtask

  // several events of each class in one cycle, from different sources, then more while VALID is set
  task automatic several_test();
    longint given[CLASSES];
    for (int class_number = 0; class_number < CLASSES; class_number++) begin
      for (int round = 0; round < 2; round++) begin
        int several = sources_of(class_number) == 1 ? $urandom_range(2, 2 * `KMR_AXI_PORTS)
            : $urandom_range(2, sources_of(class_number));
        @(negedge clk);
        observe();
        // a core contained in the first round is not contained again
        drive_events(0, class_number, several);
        given[class_number] = injected[class_number];
        if (round == 0 && given[class_number] != several)
          fail($sformatf("class %0d: %0d events given for %0d", class_number,
                         given[class_number], several));
        cycle++;
        repeat (4) begin
          @(negedge clk);
          observe();
          drive_events(0);
          cycle++;
        end
        if (emitted[class_number] != given[class_number])
          fail($sformatf("class %0d: %0d events counted, %0d given", class_number,
                         emitted[class_number], given[class_number]));
        check_log(class_number, given[class_number], first_expected[class_number]);
      end
      $display("class %0d: %0d events in two cycles counted", class_number, given[class_number]);
    end
  endtask

  // Each source of the snoop filter and directory classes reports several entries in error from
  // one set read, and each slice several protocol errors of its units, in one cycle. The last round
  // gives every way of every snoop filter set in error at once, the most that one cycle can carry.
  task automatic ways_test();
    int classes[5] = '{`KMR_ERR_SF_CE, `KMR_ERR_SF_UE, `KMR_ERR_DIR_CE, `KMR_ERR_DIR_UE,
                       `KMR_ERR_PROTOCOL};
    for (int round = 0; round < 40; round++) begin
      @(negedge clk);
      observe();
      drive_events(0);
      for (int source = 0; source < SLICES * CLUSTERS; source++) begin
        int entries = round == 39 ? `KMR_SF_WAYS : $urandom_range(`KMR_SF_WAYS, 0);
        sf_ce[source*SF_ERR_W+:SF_ERR_W] = SF_ERR_W'(entries);
        repeat (entries)
        inject(`KMR_ERR_SF_CE, source, info_of(`KMR_ERR_SF_CE, source, sf_set[source*SET_W+:SET_W],
                                               '0), '0);
        entries = round == 39 ? `KMR_SF_WAYS : $urandom_range(`KMR_SF_WAYS, 0);
        sf_ue[source*SF_ERR_W+:SF_ERR_W] = SF_ERR_W'(entries);
        repeat (entries)
        inject(`KMR_ERR_SF_UE, source, info_of(`KMR_ERR_SF_UE, source, sf_set[source*SET_W+:SET_W],
                                               '0), '0);
      end
      for (int slice = 0; slice < SLICES; slice++) begin
        logic [LINE_W-1:0] line;
        int entries = $urandom_range(`KMR_DIR_WAYS, 0);
        line = dir_ce_line[slice*LINE_W+:LINE_W];
        dir_ce[slice*DIR_ERR_W+:DIR_ERR_W] = DIR_ERR_W'(entries);
        repeat (entries) inject(`KMR_ERR_DIR_CE, slice, info_of(`KMR_ERR_DIR_CE, slice, '0, line), line);
        entries = $urandom_range(`KMR_DIR_WAYS, 0);
        line = dir_ue_line[slice*LINE_W+:LINE_W];
        dir_ue[slice*DIR_ERR_W+:DIR_ERR_W] = DIR_ERR_W'(entries);
        repeat (entries) inject(`KMR_ERR_DIR_UE, slice, info_of(`KMR_ERR_DIR_UE, slice, '0, line), line);
        entries = $urandom_range(SLICE_SOURCES, 0);
        slice_protocol[slice*SLICE_ERR_W+:SLICE_ERR_W] = SLICE_ERR_W'(entries);
        repeat (entries)
        inject(`KMR_ERR_PROTOCOL, CLUSTERS + slice * SLICE_SOURCES,
               info_of(`KMR_ERR_PROTOCOL, CLUSTERS + slice * SLICE_SOURCES, '0, '0), '0);
      end
      cycle++;
      repeat (4) begin
        @(negedge clk);
        observe();
        drive_events(0);
        cycle++;
      end
    end
    foreach (classes[index]) begin
      int class_number = classes[index];
      $display("class %0d: %0d injected, %0d counted", class_number, injected[class_number],
               emitted[class_number]);
      if (emitted[class_number] != injected[class_number]) fail("events lost or repeated");
      check_log(class_number, injected[class_number], first_expected[class_number]);
    end
  endtask

  // Every cluster port reports several protocol errors in each cycle of a burst. Each is counted,
  // and COUNT stops at 65,535.
  task automatic protocol_cycle(input int per_port);
    @(negedge clk);
    observe();
    drive_events(0);
    for (int port = 0; port < CLUSTERS; port++) begin
      port_protocol[port*PORT_ERR_W+:PORT_ERR_W] = PORT_ERR_W'(per_port);
      repeat (per_port)
      inject(`KMR_ERR_PROTOCOL, port, info_of(`KMR_ERR_PROTOCOL, port, '0, '0), '0);
    end
    cycle++;
  endtask

  task automatic protocol_drain();
    for (int step = 0; step < 1000 && emitted[`KMR_ERR_PROTOCOL] != injected[`KMR_ERR_PROTOCOL];
         step++)
    protocol_cycle(0);
    repeat (4) protocol_cycle(0);
    if (emitted[`KMR_ERR_PROTOCOL] != injected[`KMR_ERR_PROTOCOL])
      fail($sformatf("%0d protocol errors counted, %0d given", emitted[`KMR_ERR_PROTOCOL],
                     injected[`KMR_ERR_PROTOCOL]));
  endtask

  task automatic protocol_test();
    repeat (38) protocol_cycle(3);
    protocol_drain();
    check_log(`KMR_ERR_PROTOCOL, injected[`KMR_ERR_PROTOCOL], first_expected[`KMR_ERR_PROTOCOL]);
    $display("%0d protocol errors in 38 cycles counted", injected[`KMR_ERR_PROTOCOL]);
    for (int step = 0; step < 5500; step++) protocol_cycle(step % 2 == 0 ? 7 : 3);
    protocol_drain();
    check_log(`KMR_ERR_PROTOCOL, injected[`KMR_ERR_PROTOCOL], first_expected[`KMR_ERR_PROTOCOL]);
    $display("%0d protocol errors given, COUNT saturated", injected[`KMR_ERR_PROTOCOL]);
  endtask

  // containment: link 0 comes up and later fails, link 1 never comes up, link 2 is disabled first
  // link events as the merge samples them
  int downs[LINKS];
  int contains[LINKS];

  always @(posedge clk) begin
    if (!rst) begin
      for (int link = 0; link < LINKS; link++) begin
        downs[link] += int'(evt_down[link]);
        contains[link] += int'(evt_contain[link]);
      end
    end
  end

  task automatic contain_test();
    longint sweep_cycle;
    sweep_cycle = -1;
    for (longint step = 0; step < INIT_LIMIT + 6000; step++) begin
      @(negedge clk);
      if (by_init != '0 && sweep_cycle >= 0 && step - sweep_cycle < INIT_LIMIT)
        fail("a link was contained before the initialization limit");
      if (step == 300) begin
        sweep_done  = 1;
        sweep_cycle = step;
      end
      if (step == 200) link_enable[2] = 0;
      if (step == 1000) layer_up[0] = 1;
      link_timeout = '0;
      if (step == INIT_LIMIT + 1500) link_timeout = 3'b101;
      if (step == INIT_LIMIT + 1502 && (by_timeout !== 3'b001 || contain[0] !== 1'b1))
        fail($sformatf("BY_TIMEOUT %b after a timeout on links 0 and 2, expected 001", by_timeout));
      if (step == INIT_LIMIT + 3000) begin
        layer_up[0]   = 0;
        layer_down[0] = 1;
      end
      // a contained link layer goes down one cycle later
      for (int link = 0; link < LINKS; link++) begin
        if (contain[link]) begin
          layer_down[link] = 1;
          layer_up[link]   = 0;
        end
      end
      if (step == sweep_cycle + INIT_LIMIT + 3) begin
        if (by_init !== 3'b010) fail($sformatf("BY_INIT %b at the limit, expected 010", by_init));
        if (contain !== 3'b110)
          fail($sformatf("containment %b at the limit, expected 110", contain));
      end
      if (step > 250 && slice_link_up[2] !== 1'b1)
        fail("a link disabled first is not shown up to the slices");
      cycle++;
    end
    $display("link downs logged %p, containments logged %p, contained %b, by init %b", downs,
             contains, contained, by_init);
    if (downs != '{1, 1, 0} || contains != '{1, 1, 0}) fail("wrong link events");
    if (contained !== 3'b111) fail("every link should be contained");
    if (slice_link_up !== 3'b100) fail("slices see the wrong links up");
  endtask


  // register accesses
  localparam logic [11:0] ADDR_TO_CORE = 12'h010;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h034;
  localparam logic [11:0] ADDR_CONTAIN_CORE = 12'h040;
  localparam logic [11:0] ADDR_LOG = 12'h100;

  kmr_apb_driver u_apb (
      .clk(clk),
      .rst(rst),
      .m_apb_psel(psel),
      .m_apb_penable(penable),
      .m_apb_pwrite(pwrite),
      .m_apb_paddr(paddr),
      .m_apb_pwdata(pwdata),
      .m_apb_pstrb(pstrb),
      .m_apb_pprot(pprot),
      .m_apb_pready(pready),
      .m_apb_prdata(prdata),
      .m_apb_pslverr(pslverr)
  );

  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     output logic [31:0] read_data, output bit error);
    bit [31:0] received;
    u_apb.transfer(write, address, data, 4'hF, received, error);
    read_data = received;
  endtask

  task automatic read_register(input logic [11:0] address, output logic [31:0] data);
    bit error;
    apb(0, address, 0, data, error);
    if (error) fail($sformatf("read of %h refused", address));
  endtask

  // the log of a class against the events given since it was cleared, the first being one of those
  // of the first cycle with any
  task automatic check_log(input int class_number, input longint count, input record_t first[$]);
    logic [11:0] base = ADDR_LOG + 12'(16 * class_number);
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] line_low;
    logic [31:0] line_high;
    int found[$];
    read_register(base, status);
    if (status[0] !== 1'b1 || status[1] !== (count > 1)
        || status[31:16] !== (count > 65535 ? 16'hFFFF : 16'(count)))
      fail($sformatf("class %0d: LOG_STATUS %h after %0d events", class_number, status, count));
    read_register(base + 12'hC, info);
    read_register(base + 12'h4, line_low);
    read_register(base + 12'h8, line_high);
    found = first.find_first_index with (32'(item.info) === info
        && item.line[31:0] === line_low && {24'd0, item.line[39:32]} === line_high);
    if (found.size() == 0)
      fail($sformatf("class %0d: LOG_INFO %h, LOG_ADDR %h_%h is none of the first cycle's",
                     class_number, info, line_high, line_low));
  endtask

  // Poisoned data from a cluster or a link, one source at a time after a clear, logs the line of
  // the transaction that receives it
  task automatic poison_test();
    logic [31:0] data;
    bit error;
    for (int round = 0; round < 40; round++) begin
      int source = 1 + $urandom_range(3 * SLICES - 1);
      @(negedge clk);
      observe();
      drive_events(0, `KMR_ERR_POISON, 0);
      first_known[`KMR_ERR_POISON] = 0;
      first_expected[`KMR_ERR_POISON].delete();
      if (source <= SLICES) slice_poison_cluster[source-1] = 1;
      else slice_poison_link[(source-1-SLICES)/2*2+:2] = 2'd1;
      inject(`KMR_ERR_POISON, source, info_of(`KMR_ERR_POISON, source, '0, '0),
             source <= SLICES ? slice_poison_cluster_line[(source-1)*LINE_W+:LINE_W]
             : slice_poison_link_line[(source-1-SLICES)/2*LINE_W+:LINE_W]);
      cycle++;
      repeat (4) begin
        @(negedge clk);
        observe();
        drive_events(0);
        cycle++;
      end
      check_log(`KMR_ERR_POISON, 1, first_expected[`KMR_ERR_POISON]);
      apb(1, ADDR_LOG + 12'(16 * `KMR_ERR_POISON), 32'd1, data, error);
      if (error) fail("clear of the POISON log refused");
    end
    $display("40 poisoned beats from clusters and links logged with their lines");
  endtask

  // Core containment and core timeouts as the slices report them. Each slice asks for cores to be
  // contained with one-cycle requests, which are ORed as at the top, and times out on cores with
  // level 0. The mask must rise in the cycle after a request and hold until reset, each core must be
  // logged once in CONTAIN, and every timeout in TIMEOUT with its core.
  logic [CLUSTERS*8-1:0] expected_core_mask;
  logic [CLUSTERS*8-1:0] previous_core_mask;
  int phase_contains;
  int phase_timeouts;
  record_t phase_contain_first[$];
  record_t phase_timeout_first[$];

  task automatic core_cycle(input int rate, input bit timeouts_on, input bit reset = 0,
                            input int forced_core = -1);
    logic [CLUSTERS*8-1:0] rising;
    logic [CLUSTERS*8-1:0] slice_request[SLICES];
    @(negedge clk);
    observe();
    if (ras_core_mask !== expected_core_mask)
      fail($sformatf("contained-core mask %h, expected %h", ras_core_mask, expected_core_mask));
    rising = ras_core_mask & ~previous_core_mask;
    previous_core_mask = ras_core_mask;
    if (rising != 0 && phase_contains == 0) phase_contain_first.delete();
    for (int core = 0; core < CLUSTERS * 8; core++) begin
      if (!rising[core]) continue;
      if (phase_contains == 0 || phase_contain_first.size() != 0 &&
          phase_contain_first[0].born == cycle)
        phase_contain_first.push_back(
            '{info_of(`KMR_ERR_CONTAIN, LINKS + core, '0, '0), '0, cycle});
      phase_contains++;
      inject(`KMR_ERR_CONTAIN, LINKS + core, info_of(`KMR_ERR_CONTAIN, LINKS + core, '0, '0), '0);
    end

    // requests, often for a core that is already contained or that another slice names too
    core_request = '0;
    timeout = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      slice_request[slice] = '0;
      if ($urandom_range(99) < rate) slice_request[slice][$urandom_range(CLUSTERS*8-1)] = 1'b1;
      if ($urandom_range(99) < rate / 4) slice_request[slice] |= slice_request[(slice+1)%SLICES];
      if ($urandom_range(99) < rate / 4) slice_request[slice][$urandom_range(CLUSTERS*8-1)] = 1'b1;
      core_request |= slice_request[slice];
    end
    if (forced_core >= 0) core_request[forced_core] = 1'b1;

    // core timeouts, lowest slice first
    for (int slice = 0; slice < SLICES; slice++) begin
      timeout_level[slice*2+:2] = 2'd0;
      timeout_cluster[slice*2+:2] = 2'($urandom());
      timeout_core[slice*3+:3] = 3'($urandom());
      timeout_link[slice*2+:2] = 2'd0;
      timeout_line[slice*LINE_W+:LINE_W] = {8'($urandom()), 32'($urandom())};
      if (!timeouts_on || $urandom_range(99) >= rate) continue;
      timeout[slice] = 1;
      if (phase_timeouts == 0) phase_timeout_first.delete();
      if (phase_timeouts == 0 || phase_timeout_first[0].born == cycle)
        phase_timeout_first.push_back(
            '{info_of(`KMR_ERR_TIMEOUT, slice, '0, '0), timeout_line[slice*LINE_W+:LINE_W], cycle});
      phase_timeouts++;
      inject(`KMR_ERR_TIMEOUT, slice, info_of(`KMR_ERR_TIMEOUT, slice, '0, '0),
             timeout_line[slice*LINE_W+:LINE_W]);
    end
    rst = reset;
    expected_core_mask = rst ? '0 : expected_core_mask | core_request;

    // a reset drops the events still in the merge, as it clears the logs
    if (rst) begin
      for (int class_number = 0; class_number < CLASSES; class_number++) begin
        waiting[class_number].delete();
        injected[class_number] = emitted[class_number];
      end
    end
    cycle++;
  endtask

  task automatic core_drain();
    for (int step = 0; step < 2000; step++) begin
      bit busy = 0;
      for (int class_number = 0; class_number < CLASSES; class_number++)
      busy |= emitted[class_number] != injected[class_number];
      if (!busy) break;
      core_cycle(0, 0);
    end
    repeat (4) core_cycle(0, 0);
  endtask

  task automatic core_registers();
    logic [31:0] data;
    read_register(ADDR_CONTAIN_CORE, data);
    if (data !== expected_core_mask)
      fail($sformatf("CONTAIN_CORE %h, expected %h", data, expected_core_mask));
    check_log(`KMR_ERR_CONTAIN, phase_contains, phase_contain_first);
    check_log(`KMR_ERR_TIMEOUT, phase_timeouts, phase_timeout_first);
    read_register(ADDR_IRQ_STATUS, data);
    if (data !== (32'd1 << `KMR_ERR_CONTAIN | 32'd1 << `KMR_ERR_TIMEOUT))
      fail($sformatf("IRQ_STATUS %h", data));
    $display("contained cores %h, %0d CONTAIN and %0d TIMEOUT events logged", expected_core_mask,
             phase_contains, phase_timeouts);
  endtask

  task automatic core_phase(input int cycles);
    for (int step = 0; step < cycles; step++) begin
      // bursts, then quiet stretches in which few cores are left to contain
      core_cycle((step / 300) % 3 == 0 ? 25 : 2, 1);
    end
    core_drain();
    core_registers();
  endtask

  task automatic core_test();
    logic [31:0] data;
    bit error;
    core_mode = 1;
    phase_contains = 0;
    phase_timeouts = 0;
    expected_core_mask = '0;
    previous_core_mask = '0;

    // TO_CORE reaches the slices, and a limit too close to TO_SNOOP is refused
    @(negedge clk);
    if (cfg_timeout_core !== 24'd16384)
      fail($sformatf("TO_CORE %0d after reset", cfg_timeout_core));
    apb(1, ADDR_TO_CORE, 32'd5000, data, error);
    if (error) fail("TO_CORE of 5,000 refused");
    @(negedge clk);
    if (cfg_timeout_core !== 24'd5000)
      fail($sformatf("TO_CORE %0d, expected 5,000", cfg_timeout_core));
    apb(1, ADDR_TO_CORE, 32'd21000, data, error);
    if (!error) fail("TO_CORE of 21,000 taken with TO_SNOOP at 24,576");
    @(negedge clk);
    if (cfg_timeout_core !== 24'd5000) fail("a refused TO_CORE write changed the limit");

    core_phase(3000);

    // reset under requests, then a request in the first cycle after it
    phase_contains = 0;
    phase_timeouts = 0;
    for (int step = 0; step < 4; step++) core_cycle(50, 0, step < 3);
    if (ras_core_mask !== '0) fail("contained cores survive reset");
    previous_core_mask = '0;
    core_cycle(0, 0, 0, 13);
    core_phase(3000);
  endtask

  initial begin
    cycle = 0;
    downs = '{0, 0, 0};
    contains = '{0, 0, 0};
    rst = 1;
    sweep_done = 0;
    link_enable = '1;
    layer_up = '0;
    layer_down = '0;
    link_timeout = '0;
    contain_core_mask = '0;
    core_mode = 0;
    core_request = '0;
    for (int class_number = 0; class_number < CLASSES; class_number++) begin
      injected[class_number] = 0;
      emitted[class_number] = 0;
      first_known[class_number] = 0;
      first_seen[class_number] = 0;
    end
    drive_events(0);
    if (!$value$plusargs("mode=%s", mode)) mode = "events";
    repeat (4) @(negedge clk);
    rst = 0;
    case (mode)
      "events":  events_test(20000);
      "contain": contain_test();
      "several": several_test();
      "core":    core_test();
      "protocol": protocol_test();
      "poison": poison_test();
      "ways":   ways_test();
      default:   fail($sformatf("unknown mode %s", mode));
    endcase
    $display("TEST PASSED");
    $finish;
  end

endmodule
