`include "kmr_defs.vh"

module tb_mem;

  localparam int SLICES = `KMR_SLICES;
  localparam int PORTS = `KMR_AXI_PORTS;
  localparam int TAG_W = `KMR_TAG_W;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int BEAT_W = `KMR_BEAT_W;
  localparam int ID_W = `KMR_AXI_ID_W;
  localparam int ADDR_W = `KMR_AXI_ADDR_W;
  localparam int ENTRIES = `KMR_HT_ENTRIES;
  localparam int INFO_W = 29;
  localparam int EVENTS_W = 6;
  localparam int STALL_LIMIT = 20000;
  localparam int EVENT_LIMIT = 64;
  localparam int DRAIN_LIMIT = 50000;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [2*BEAT_W-1:0] line_data_t;
  typedef logic [BEAT_W-1:0] beat_t;

  typedef struct {
    bit busy;
    bit accepted;
    bit issued;
    line_t line;
    line_data_t data;
    logic [1:0] poison;
    bit known;
    int beats;
    longint start;
  } read_t;

  typedef struct {
    bit busy;
    bit accepted;
    bit address_seen;
    bit data_seen;
    bit response_seen;
    logic [1:0] response;
    line_t line;
    line_data_t data;
    logic [1:0] poison;
    longint start;
  } write_t;

  typedef struct {
    beat_t data;
    logic [1:0] resp;
    bit user;
    bit last;
  } beat_seen_t;

  typedef struct {
    line_t line;
    logic [INFO_W-1:0] info;
    longint born;
  } event_t;

  typedef struct {
    beat_t data[2];
    bit user[2];
  } burst_t;

  logic clk;
  logic rst;

  // slice side
  logic [SLICES-1:0] rd_valid;
  logic [SLICES-1:0] rd_ready;
  logic [SLICES*TAG_W-1:0] rd_tag;
  logic [SLICES*LINE_W-1:0] rd_line;
  logic [SLICES-1:0] wr_valid;
  logic [SLICES-1:0] wr_ready;
  logic [SLICES*TAG_W-1:0] wr_tag;
  logic [SLICES*LINE_W-1:0] wr_line;
  logic [SLICES*2*BEAT_W-1:0] wr_data;
  logic [SLICES*2-1:0] wr_poison;
  logic [SLICES-1:0] rdata_valid;
  logic [SLICES*TAG_W-1:0] rdata_tag;
  logic [SLICES-1:0] rdata_beat;
  logic [SLICES*BEAT_W-1:0] rdata_data;
  logic [SLICES-1:0] rdata_poison;
  logic [SLICES-1:0] wresp_valid;
  logic [SLICES*TAG_W-1:0] wresp_tag;
  logic [SLICES-1:0] wresp_err;

  // AXI
  logic [PORTS-1:0] awvalid;
  logic [PORTS-1:0] awready;
  logic [PORTS*ID_W-1:0] awid;
  logic [PORTS*ADDR_W-1:0] awaddr;
  logic [PORTS*8-1:0] awlen;
  logic [PORTS*3-1:0] awsize;
  logic [PORTS*2-1:0] awburst;
  logic [PORTS-1:0] awuser;
  logic [PORTS-1:0] wvalid;
  logic [PORTS-1:0] wready;
  logic [PORTS*BEAT_W-1:0] wdata;
  logic [PORTS*32-1:0] wstrb;
  logic [PORTS-1:0] wlast;
  logic [PORTS-1:0] wuser;
  logic [PORTS-1:0] bvalid;
  logic [PORTS-1:0] bready;
  logic [PORTS*ID_W-1:0] bid;
  logic [PORTS*2-1:0] bresp;
  logic [PORTS-1:0] arvalid;
  logic [PORTS-1:0] arready;
  logic [PORTS*ID_W-1:0] arid;
  logic [PORTS*ADDR_W-1:0] araddr;
  logic [PORTS*8-1:0] arlen;
  logic [PORTS*3-1:0] arsize;
  logic [PORTS*2-1:0] arburst;
  logic [PORTS-1:0] rvalid;
  logic [PORTS-1:0] rready;
  logic [PORTS*ID_W-1:0] rid;
  logic [PORTS*BEAT_W-1:0] rdata;
  logic [PORTS*2-1:0] rresp;
  logic [PORTS-1:0] rlast;
  logic [PORTS-1:0] ruser;

  // events
  logic [EVENTS_W-1:0] err_mem_count;
  logic [LINE_W-1:0] err_mem_line;
  logic [INFO_W-1:0] err_mem_info;
  logic [EVENTS_W-1:0] err_poison_count;
  logic [LINE_W-1:0] err_poison_line;
  logic [INFO_W-1:0] err_poison_info;

  kmr_mem dut (
      .clk(clk),
      .rst(rst),
      .s2m_rd_valid(rd_valid),
      .s2m_rd_ready(rd_ready),
      .s2m_rd_tag(rd_tag),
      .s2m_rd_line(rd_line),
      .s2m_wr_valid(wr_valid),
      .s2m_wr_ready(wr_ready),
      .s2m_wr_tag(wr_tag),
      .s2m_wr_line(wr_line),
      .s2m_wr_data(wr_data),
      .s2m_wr_poison(wr_poison),
      .m2s_rdata_valid(rdata_valid),
      .m2s_rdata_tag(rdata_tag),
      .m2s_rdata_beat(rdata_beat),
      .m2s_rdata_data(rdata_data),
      .m2s_rdata_poison(rdata_poison),
      .m2s_wresp_valid(wresp_valid),
      .m2s_wresp_tag(wresp_tag),
      .m2s_wresp_err(wresp_err),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awuser(awuser),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wuser(wuser),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_ruser(ruser),
      .err_mem_count(err_mem_count),
      .err_mem_line(err_mem_line),
      .err_mem_info(err_mem_info),
      .err_poison_count(err_poison_count),
      .err_poison_line(err_poison_line),
      .err_poison_info(err_poison_info)
  );

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    tb_mem_slave #(
        .PORT(port)
    ) u_slave (
        .clk(clk),
        .rst(rst),
        .awvalid(awvalid[port]),
        .awready(awready[port]),
        .awid(awid[port*ID_W+:ID_W]),
        .awaddr(awaddr[port*ADDR_W+:ADDR_W]),
        .awlen(awlen[port*8+:8]),
        .awsize(awsize[port*3+:3]),
        .awburst(awburst[port*2+:2]),
        .awuser(awuser[port]),
        .wvalid(wvalid[port]),
        .wready(wready[port]),
        .wdata(wdata[port*BEAT_W+:BEAT_W]),
        .wstrb(wstrb[port*32+:32]),
        .wlast(wlast[port]),
        .wuser(wuser[port]),
        .bvalid(bvalid[port]),
        .bready(bready[port]),
        .bid(bid[port*ID_W+:ID_W]),
        .bresp(bresp[port*2+:2]),
        .arvalid(arvalid[port]),
        .arready(arready[port]),
        .arid(arid[port*ID_W+:ID_W]),
        .araddr(araddr[port*ADDR_W+:ADDR_W]),
        .arlen(arlen[port*8+:8]),
        .arsize(arsize[port*3+:3]),
        .arburst(arburst[port*2+:2]),
        .rvalid(rvalid[port]),
        .rready(rready[port]),
        .rid(rid[port*ID_W+:ID_W]),
        .rdata(rdata[port*BEAT_W+:BEAT_W]),
        .rresp(rresp[port*2+:2]),
        .rlast(rlast[port]),
        .ruser(ruser[port])
    );
  end

  initial clk = 0;
  always #2 clk = ~clk;

  // settings
  int traffic_cycles;
  int read_pct;
  int write_pct;
  int poison_pct;
  int pool_size;
  int reset_gap;
  int measure;

  // line pools and reference memory
  line_t pool[SLICES][$];
  int line_reads[line_t];
  bit line_writing[line_t];
  line_data_t ref_data[line_t];
  logic [1:0] ref_poison[line_t];
  bit ref_known[line_t];

  // outstanding operations by slice and entry
  read_t reads[SLICES][ENTRIES];
  write_t writes[SLICES][ENTRIES];
  beat_seen_t beats_seen[SLICES][ENTRIES][$];
  int write_order[PORTS][$];
  burst_t bursts[PORTS][$];
  burst_t burst_open[PORTS];
  int burst_beats[PORTS];
  event_t mem_expected[$];
  event_t poison_expected[$];

  // statistics
  longint cycle;
  longint reads_done;
  longint writes_done;
  longint poisoned_beats;
  longint error_responses;
  longint mem_events;
  longint poison_events;
  longint resets_done;
  longint first_cycle_requests;
  longint first_cycle_accepted;
  longint r_beats[PORTS];
  longint w_beats[PORTS];
  longint measure_start;
  longint r_beats_start[PORTS];
  longint w_beats_start[PORTS];

  // traffic control
  bit issuing;
  bit reset_pending;
  int reset_left;
  longint next_reset;
  bit first_cycle;

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1);
  endtask

  function automatic line_data_t random_line_data();
    line_data_t value;
    for (int word = 0; word < 2 * BEAT_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic line_t line_of_slice(int slice);
    line_t candidate;
    logic [1:0] hash;
    candidate = {$urandom, $urandom};
    hash = `KMR_SLICE_OF(candidate);
    candidate[1:0] = candidate[1:0] ^ hash ^ slice[1:0];
    return candidate;
  endfunction

  function automatic logic [INFO_W-1:0] info_of(int slice, int detail, int port);
    logic [INFO_W-1:0] info;
    info = '0;
    info[1:0] = slice[1:0];
    info[27:26] = detail[1:0];
    info[28] = port[0];
    return info;
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // forget every outstanding operation, and every line whose write may or may not have landed
  task automatic reset_model();
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (writes[slice][entry].busy) begin
          ref_known[writes[slice][entry].line] = 0;
        end
        reads[slice][entry].busy  = 0;
        writes[slice][entry].busy = 0;
        beats_seen[slice][entry].delete();
      end
    end
    foreach (line_reads[line]) line_reads[line] = 0;
    foreach (line_writing[line]) line_writing[line] = 0;
    for (int port = 0; port < PORTS; port++) begin
      write_order[port].delete();
      bursts[port].delete();
      burst_beats[port] = 0;
    end
    mem_expected.delete();
    poison_expected.delete();
  endtask

  // new requests
  task automatic issue_read(int slice);
    int entry;
    int candidates[$];
    line_t line;
    int pick;
    for (int index = 0; index < ENTRIES; index++) begin
      if (!reads[slice][index].busy) candidates.push_back(index);
    end
    if (candidates.size() == 0) return;
    entry = candidates[$urandom_range(candidates.size()-1)];
    pick  = $urandom_range(pool[slice].size() - 1);
    line  = pool[slice][pick];
    if (line_writing[line]) return;
    reads[slice][entry].busy = 1;
    reads[slice][entry].accepted = 0;
    reads[slice][entry].issued = 0;
    reads[slice][entry].line = line;
    reads[slice][entry].data = ref_data[line];
    reads[slice][entry].poison = ref_poison[line];
    reads[slice][entry].known = ref_known[line];
    reads[slice][entry].beats = 0;
    reads[slice][entry].start = cycle;
    line_reads[line]++;
    rd_valid[slice] <= 1;
    rd_tag[slice*TAG_W+:TAG_W] <= {slice[1:0], entry[5:0]};
    rd_line[slice*LINE_W+:LINE_W] <= line;
  endtask

  task automatic issue_write(int slice);
    int entry;
    int candidates[$];
    line_t line;
    line_data_t data;
    logic [1:0] poison;
    for (int index = 0; index < ENTRIES; index++) begin
      if (!writes[slice][index].busy) candidates.push_back(index);
    end
    if (candidates.size() == 0) return;
    entry = candidates[$urandom_range(candidates.size()-1)];
    line  = pool[slice][$urandom_range(pool[slice].size()-1)];
    if (line_writing[line] || line_reads[line] != 0) return;
    data = random_line_data();
    poison = {chance(poison_pct), chance(poison_pct)};
    writes[slice][entry].busy = 1;
    writes[slice][entry].accepted = 0;
    writes[slice][entry].address_seen = 0;
    writes[slice][entry].data_seen = 0;
    writes[slice][entry].response_seen = 0;
    writes[slice][entry].line = line;
    writes[slice][entry].data = data;
    writes[slice][entry].poison = poison;
    writes[slice][entry].start = cycle;
    line_writing[line] = 1;
    ref_data[line] = data;
    ref_poison[line] = poison;
    ref_known[line] = 1;
    wr_valid[slice] <= 1;
    wr_tag[slice*TAG_W+:TAG_W] <= {slice[1:0], entry[5:0]};
    wr_line[slice*LINE_W+:LINE_W] <= line;
    wr_data[slice*2*BEAT_W+:2*BEAT_W] <= data;
    wr_poison[slice*2+:2] <= poison;
  endtask

  // AXI pins
  task automatic watch_port(int port);
    logic [ID_W-1:0] id;
    int slice;
    int entry;

    if (arvalid[port] && arready[port]) begin
      id = arid[port*ID_W+:ID_W];
      slice = id[7:6];
      entry = id[5:0];
      if (slice % 2 != port) fail($sformatf("AR id %h on port %0d", id, port));
      if (!reads[slice][entry].busy || !reads[slice][entry].accepted || reads[slice][entry].issued)
        fail($sformatf("AR id %h not an accepted read", id));
      if (araddr[port*ADDR_W+:ADDR_W] != {reads[slice][entry].line, 6'b0})
        fail($sformatf("AR id %h address %h", id, araddr[port*ADDR_W+:ADDR_W]));
      if (arlen[port*8+:8] != 1 || arsize[port*3+:3] != 5 || arburst[port*2+:2] != 1)
        fail("AR burst attributes");
      reads[slice][entry].issued = 1;
    end

    if (awvalid[port] && awready[port]) begin
      id = awid[port*ID_W+:ID_W];
      slice = id[7:6];
      entry = id[5:0];
      if (slice % 2 != port) fail($sformatf("AW id %h on port %0d", id, port));
      if (!writes[slice][entry].busy || !writes[slice][entry].accepted
          || writes[slice][entry].address_seen)
        fail($sformatf("AW id %h not an accepted write", id));
      if (awaddr[port*ADDR_W+:ADDR_W] != {writes[slice][entry].line, 6'b0})
        fail($sformatf("AW id %h address %h", id, awaddr[port*ADDR_W+:ADDR_W]));
      if (awlen[port*8+:8] != 1 || awsize[port*3+:3] != 5 || awburst[port*2+:2] != 1)
        fail("AW burst attributes");
      if (awuser[port] != |writes[slice][entry].poison)
        fail($sformatf("AWUSER %b for poison %b", awuser[port], writes[slice][entry].poison));
      writes[slice][entry].address_seen = 1;
      write_order[port].push_back({slice[1:0], entry[5:0]});
    end

    if (wvalid[port] && wready[port]) begin
      if (wstrb[port*32+:32] != '1) fail("WSTRB not all ones");
      if (wlast[port] != (burst_beats[port] == 1)) fail("WLAST not on beat 1");
      burst_open[port].data[burst_beats[port]] = wdata[port*BEAT_W+:BEAT_W];
      burst_open[port].user[burst_beats[port]] = wuser[port];
      w_beats[port]++;
      if (burst_beats[port] == 1) begin
        bursts[port].push_back(burst_open[port]);
        burst_beats[port] = 0;
      end else begin
        burst_beats[port] = 1;
      end
    end

    // W bursts follow AW order
    while (write_order[port].size() != 0 && bursts[port].size() != 0) begin
      burst_t burst;
      id = write_order[port].pop_front();
      burst = bursts[port].pop_front();
      slice = id[7:6];
      entry = id[5:0];
      for (int beat = 0; beat < 2; beat++) begin
        if (burst.data[beat] != writes[slice][entry].data[beat*BEAT_W+:BEAT_W])
          fail($sformatf("write %h beat %0d data", id, beat));
        if (burst.user[beat] != writes[slice][entry].poison[beat])
          fail($sformatf("write %h beat %0d WUSER %b", id, beat, burst.user[beat]));
      end
      writes[slice][entry].data_seen = 1;
    end

    if (rvalid[port] && rready[port]) begin
      beat_seen_t seen;
      id = rid[port*ID_W+:ID_W];
      slice = id[7:6];
      entry = id[5:0];
      if (!reads[slice][entry].busy || !reads[slice][entry].issued)
        fail($sformatf("R id %h with no read", id));
      seen.data = rdata[port*BEAT_W+:BEAT_W];
      seen.resp = rresp[port*2+:2];
      seen.user = ruser[port];
      seen.last = rlast[port];
      beats_seen[slice][entry].push_back(seen);
      r_beats[port]++;
      if (seen.resp[1]) begin
        mem_expected.push_back('{reads[slice][entry].line, info_of(slice, 0, port), cycle});
      end
      if (seen.user) begin
        poison_expected.push_back('{reads[slice][entry].line, info_of(slice, 0, port), cycle});
      end
    end

    if (bvalid[port] && bready[port]) begin
      id = bid[port*ID_W+:ID_W];
      slice = id[7:6];
      entry = id[5:0];
      if (!writes[slice][entry].busy || !writes[slice][entry].address_seen
          || !writes[slice][entry].data_seen || writes[slice][entry].response_seen)
        fail($sformatf("B id %h with no complete write", id));
      writes[slice][entry].response_seen = 1;
      writes[slice][entry].response = bresp[port*2+:2];
      if (bresp[port*2+:2] != 2'b00) begin
        mem_expected.push_back('{writes[slice][entry].line, info_of(slice, 1, port), cycle});
      end
    end
  endtask

  // responses at the slices
  task automatic watch_slice(int slice);
    logic [TAG_W-1:0] tag;
    int entry;

    if (rdata_valid[slice]) begin
      beat_seen_t seen;
      int beat;
      tag   = rdata_tag[slice*TAG_W+:TAG_W];
      entry = tag[5:0];
      if (tag[7:6] != slice) fail($sformatf("read data tag %h at slice %0d", tag, slice));
      if (!reads[slice][entry].busy || beats_seen[slice][entry].size() == 0)
        fail($sformatf("read data tag %h with no beat from memory", tag));
      seen = beats_seen[slice][entry].pop_front();
      beat = reads[slice][entry].beats;
      if (rdata_beat[slice] != beat[0])
        fail($sformatf("tag %h beat %b, expected %0d", tag, rdata_beat[slice], beat));
      if (seen.last != (beat == 1)) fail($sformatf("RLAST %b on beat %0d", seen.last, beat));
      if (rdata_data[slice*BEAT_W+:BEAT_W] != seen.data)
        fail($sformatf("tag %h data changed", tag));
      if (rdata_poison[slice] != (seen.resp[1] | seen.user))
        fail(
            $sformatf(
            "tag %h poison %b for RRESP %b RUSER %b", tag, rdata_poison[slice], seen.resp, seen.user
            ));
      if (reads[slice][entry].known && !seen.resp[1]) begin
        if (seen.data != reads[slice][entry].data[beat*BEAT_W+:BEAT_W])
          fail($sformatf(
               "tag %h line %h beat %0d data differs from memory",
               tag,
               reads[slice][entry].line,
               beat
               ));
        if (reads[slice][entry].poison[beat] && !seen.user)
          fail($sformatf("tag %h stored poison lost", tag));
      end
      if (rdata_poison[slice]) poisoned_beats++;
      reads[slice][entry].beats++;
      if (reads[slice][entry].beats == 2) begin
        reads[slice][entry].busy = 0;
        line_reads[reads[slice][entry].line]--;
        reads_done++;
      end
    end

    if (wresp_valid[slice]) begin
      tag   = wresp_tag[slice*TAG_W+:TAG_W];
      entry = tag[5:0];
      if (tag[7:6] != slice) fail($sformatf("write response tag %h at slice %0d", tag, slice));
      if (!writes[slice][entry].busy || !writes[slice][entry].response_seen)
        fail($sformatf("write response tag %h with no B", tag));
      if (wresp_err[slice] != (writes[slice][entry].response != 2'b00))
        fail($sformatf(
             "tag %h err %b for BRESP %b", tag, wresp_err[slice], writes[slice][entry].response));
      if (wresp_err[slice]) error_responses++;
      writes[slice][entry].busy = 0;
      line_writing[writes[slice][entry].line] = 0;
      writes_done++;
    end
  endtask

  // the named event and count - 1 others of those waiting, oldest first
  task automatic match_events(ref event_t expected[$], input int count, input line_t line,
                              input logic [INFO_W-1:0] info, input string name);
    int found[$];
    found = expected.find_first_index with (item.line == line && item.info == info);
    if (found.size() == 0)
      fail($sformatf("%s event line %h info %h not expected", name, line, info));
    expected.delete(found[0]);
    if (expected.size() < count - 1)
      fail($sformatf("%s count %0d with %0d events waiting", name, count, expected.size() + 1));
    repeat (count - 1) void'(expected.pop_front());
  endtask

  task automatic check_progress();
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (reads[slice][entry].busy && cycle - reads[slice][entry].start > STALL_LIMIT)
          fail($sformatf("read slice %0d entry %0d stalled", slice, entry));
        if (writes[slice][entry].busy && cycle - writes[slice][entry].start > STALL_LIMIT)
          fail($sformatf("write slice %0d entry %0d stalled", slice, entry));
      end
    end
  endtask

  function automatic int outstanding();
    int count = 0;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        count += reads[slice][entry].busy + writes[slice][entry].busy;
      end
    end
    return count;
  endfunction

  // one cycle of the testbench
  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (rst) begin
      reset_model();
      rd_valid <= '0;
      wr_valid <= '0;
      if (reset_left > 1) begin
        reset_left--;
      end else if (reset_pending) begin
        // leave reset, with a request on every slice in the first cycle
        reset_pending = 0;
        rst <= 0;
        first_cycle = 1;
        for (int slice = 0; slice < SLICES; slice++) begin
          if (slice % 2 == 0) issue_read(slice);
          else issue_write(slice);
        end
      end
    end else begin
      // handshakes at the slices
      for (int slice = 0; slice < SLICES; slice++) begin
        if (rd_valid[slice] && rd_ready[slice]) begin
          reads[slice][rd_tag[slice*TAG_W+:6]].accepted = 1;
          if (first_cycle) first_cycle_accepted++;
        end
        if (wr_valid[slice] && wr_ready[slice]) begin
          writes[slice][wr_tag[slice*TAG_W+:6]].accepted = 1;
          if (first_cycle) first_cycle_accepted++;
        end
        if (first_cycle) first_cycle_requests += rd_valid[slice] + wr_valid[slice];
      end
      first_cycle = 0;

      for (int port = 0; port < PORTS; port++) watch_port(port);
      for (int slice = 0; slice < SLICES; slice++) watch_slice(slice);

      if (err_mem_count != 0) begin
        match_events(mem_expected, err_mem_count, err_mem_line, err_mem_info, "MEM");
        mem_events += err_mem_count;
      end
      if (err_poison_count != 0) begin
        match_events(poison_expected, err_poison_count, err_poison_line, err_poison_info, "POISON");
        poison_events += err_poison_count;
      end
      // no event is dropped or late, however many meet in a cycle
      if (mem_expected.size() != 0 && cycle - mem_expected[0].born > EVENT_LIMIT)
        fail($sformatf("MEM event for line %h missing", mem_expected[0].line));
      if (poison_expected.size() != 0 && cycle - poison_expected[0].born > EVENT_LIMIT)
        fail($sformatf("POISON event for line %h missing", poison_expected[0].line));

      // drivers hold a request until it is taken
      for (int slice = 0; slice < SLICES; slice++) begin
        bit read_free;
        bit write_free;
        read_free  = !rd_valid[slice] || rd_ready[slice];
        write_free = !wr_valid[slice] || wr_ready[slice];
        if (read_free) rd_valid[slice] <= 0;
        if (write_free) wr_valid[slice] <= 0;
        if (issuing && read_free && chance(read_pct)) issue_read(slice);
        if (issuing && write_free && chance(write_pct)) issue_write(slice);
      end

      // reset in mid-traffic
      if (reset_gap != 0 && issuing && cycle >= next_reset) begin
        rst <= 1;
        reset_left = 1 + $urandom_range(4);
        reset_pending = 1;
        resets_done++;
        next_reset = cycle + reset_gap / 2 + $urandom_range(reset_gap);
      end

      if (cycle % 256 == 0) check_progress();
    end
  end

  initial begin
    int seed;
    traffic_cycles = 50000;
    read_pct = 60;
    write_pct = 40;
    poison_pct = 0;
    pool_size = 32;
    reset_gap = 0;
    measure = 0;
    void'($value$plusargs("cycles=%d", traffic_cycles));
    void'($value$plusargs("read_pct=%d", read_pct));
    void'($value$plusargs("write_pct=%d", write_pct));
    void'($value$plusargs("poison_pct=%d", poison_pct));
    void'($value$plusargs("pool=%d", pool_size));
    void'($value$plusargs("reset_gap=%d", reset_gap));
    void'($value$plusargs("measure=%d", measure));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    cycle = 0;
    issuing = 0;
    reset_pending = 0;
    reset_left = 0;
    first_cycle = 0;
    rd_valid = '0;
    wr_valid = '0;
    rd_tag = '0;
    wr_tag = '0;
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int index = 0; index < pool_size; index++) begin
        line_t line;
        line = line_of_slice(slice);
        pool[slice].push_back(line);
        line_reads[line] = 0;
        line_writing[line] = 0;
        ref_known[line] = 0;
        ref_data[line] = '0;
        ref_poison[line] = '0;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        reads[slice][entry].busy  = 0;
        writes[slice][entry].busy = 0;
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      burst_beats[port] = 0;
      r_beats[port] = 0;
      w_beats[port] = 0;
    end

    // reset, then traffic from the first cycle after it
    rst = 1;
    reset_left = 4;
    reset_pending = 1;
    next_reset = reset_gap;
    wait (!rst);
    issuing = 1;

    if (measure != 0) begin
      repeat (traffic_cycles / 5) @(posedge clk);
      measure_start = cycle;
      for (int port = 0; port < PORTS; port++) begin
        r_beats_start[port] = r_beats[port];
        w_beats_start[port] = w_beats[port];
      end
      repeat (traffic_cycles - traffic_cycles / 5) @(posedge clk);
      for (int port = 0; port < PORTS; port++) begin
        real window;
        real read_rate;
        real write_rate;
        window = real'(cycle - measure_start);
        read_rate = real'(r_beats[port] - r_beats_start[port]) / 2.0 / window;
        write_rate = real'(w_beats[port] - w_beats_start[port]) / 2.0 / window;
        $display("MEASURED mem_port%0d_read_lines_per_cycle %0.3f", port, read_rate);
        $display("MEASURED mem_port%0d_write_lines_per_cycle %0.3f", port, write_rate);
        $display("MEASURED mem_port%0d_lines_per_cycle %0.3f", port, read_rate + write_rate);
      end
    end else begin
      repeat (traffic_cycles) @(posedge clk);
    end

    // drain
    issuing = 0;
    wait (!rst);
    for (
        int wait_cycles = 0;
        outstanding() != 0 || mem_expected.size() != 0 || poison_expected.size() != 0;
        wait_cycles++
    ) begin
      if (wait_cycles > DRAIN_LIMIT)
        fail($sformatf("%0d operations never completed", outstanding()));
      @(posedge clk);
    end
    repeat (EVENT_LIMIT) @(posedge clk);

    $display("reads %0d writes %0d poisoned beats %0d error responses %0d", reads_done,
             writes_done, poisoned_beats, error_responses);
    $display("MEM events %0d POISON events %0d resets %0d first-cycle requests %0d accepted %0d",
             mem_events, poison_events, resets_done, first_cycle_requests, first_cycle_accepted);
    if (reads_done < traffic_cycles / 20 || writes_done < traffic_cycles / 40)
      fail("too little traffic completed");
    if (reset_gap != 0 && resets_done == 0) fail("no reset in traffic");
    if (resets_done != 0 && first_cycle_requests == 0)
      fail("no request in a first cycle after reset");
    $display("TEST PASSED");
    $finish;
  end

  // cycle watchdog
  initial begin
    int limit;
    limit = 0;
    void'($value$plusargs("cycles=%d", limit));
    if (limit == 0) limit = 50000;
    repeat (limit + DRAIN_LIMIT + 20000) @(posedge clk);
    fail("watchdog");
  end

endmodule
