`include "kmr_defs.vh"

module tb_ras;

  localparam int CLASSES = `KMR_ERR_CLASSES;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int INFO_W = 29;
  localparam int EVENTS_W = 6;
  localparam int EVENTS_MAX = (1 << EVENTS_W) - 1;
  localparam int LINKS = `KMR_LINKS;
  localparam int PORTS = `KMR_CLUSTERS;
  localparam int SLICES = `KMR_SLICES;
  localparam longint WATCHDOG_CYCLES = 3000000;

  logic clk;
  logic rst;
  logic [1:0] socket_id;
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
  logic [CLASSES*EVENTS_W-1:0] evt_count;
  logic [CLASSES*LINE_W-1:0] evt_line;
  logic [CLASSES*INFO_W-1:0] evt_info;
  logic sweep_done;
  logic home_open;
  logic [LINKS-1:0] link_up;
  logic [LINKS-1:0] link_down;
  logic [LINKS-1:0] cleanup_done;
  logic [31:0] contain_core;
  logic [31:0] contain_core_mask;
  logic [LINKS-1:0] contain_link;
  logic [LINKS-1:0] contain_link_timeout;
  logic [LINKS-1:0] contain_link_init;
  logic [SLICES*PORTS-1:0] perf_lookup;
  logic inject_done;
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

  kmr_ras #(
      .EVENTS_W(EVENTS_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .socket_id(socket_id),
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
      .home_open(home_open),
      .link_up(link_up),
      .link_down(link_down),
      .cleanup_done(cleanup_done),
      .contain_core_set(contain_core),
      .contain_core_mask(contain_core_mask),
      .contain_link(contain_link),
      .contain_link_timeout(contain_link_timeout),
      .contain_link_init(contain_link_init),
      .perf_lookup(perf_lookup),
      .inject_done(inject_done),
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

  initial clk = 0;
  always #2 clk = ~clk;

  tb_ras_model model;

  // stimulus settings, in percent per cycle
  int event_pct;
  int several_pct;
  int status_pct;
  int lookup_pct;
  int inject_pct;
  int reset_gap;
  bit random_resets;

  // statistics
  longint cycle;
  longint accesses;
  longint reads_checked;
  longint errors_seen;
  longint writes_refused;
  longint events_applied;
  longint resets_seen;
  longint irq_cycles;
  longint first_cycle_accesses;

  // inputs of the previous cycle, as the unit registers them
  bit previous_in_reset;
  bit [CLASSES*EVENTS_W-1:0] previous_events;
  bit [CLASSES*LINE_W-1:0] previous_lines;
  bit [CLASSES*INFO_W-1:0] previous_infos;
  bit [SLICES*PORTS-1:0] previous_lookups;
  bit previous_rst;
  bit previous_inject_done;
  bit reset_seen;

  task automatic fail(input string reason);
    $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    $fatal(1);
  endtask

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // model and checks, one cycle at a time
  always @(posedge clk) begin
    bit perf_clear;
    bit run_now;
    bit inject_written;
    bit expected_irq;

    cycle <= cycle + 1;

    // outputs of this cycle against the model state of this cycle, once the first reset has acted
    expected_irq = !rst && model.irq();
    if (!reset_seen) begin
      // nothing to check before the first reset edge
    end else if (irq !== expected_irq) fail($sformatf("irq %b, expected %b", irq, expected_irq));
    if (irq) irq_cycles++;
    if (reset_seen && (cfg_timeout_core !== 24'(model.to_core)
        || cfg_timeout_snoop !== 24'(model.to_snoop) || cfg_timeout_req !== 24'(model.to_req)))
      fail("timeout configuration outputs");
    if (reset_seen && (cfg_replay_timeout !== model.replay || cfg_retrain_timeout !== model.retrain
        || cfg_scrub_interval !== model.scrub || cfg_hold !== model.hold
        || cfg_link_enable !== model.link_enable))
      fail("link, scrub or hold configuration outputs");
    if (reset_seen && contain_core_mask !== model.contain_core)
      fail($sformatf("contained-core mask %h, expected %h", contain_core_mask, model.contain_core));
    if (reset_seen && (cfg_inject_arm !== (model.inject_arm && !previous_inject_done)
        || cfg_inject_target !== model.inject_target
        || cfg_inject_double !== model.inject_double || cfg_inject_slice !== model.inject_slice
        || cfg_inject_cluster !== model.inject_cluster || cfg_inject_bit !== model.inject_bit))
      fail("inject configuration outputs");

    perf_clear = 0;
    inject_written = 0;
    run_now = model.perf_run;

    if (psel && penable) begin
      if (rst) begin
        if (pready !== 0) fail("PREADY high in reset");
        if (pslverr !== 0 || prdata !== 0) fail("PSLVERR or PRDATA driven in reset");
      end else begin
        bit expected_error;
        if (pready !== 1) fail("wait state out of reset");
        accesses++;
        if (previous_rst) first_cycle_accesses++;
        if (pwrite) begin
          expected_error = model.write(paddr, pwdata, pstrb, perf_clear);
          if (!expected_error && paddr == 12'h050) inject_written = 1;
          if (expected_error && model.mapped(paddr) && pstrb == 4'hF) writes_refused++;
        end else begin
          logic [31:0] expected;
          expected_error = !model.mapped(paddr);
          expected = model.read(paddr);
          if (!expected_error && prdata !== expected)
            fail($sformatf("read %h returned %h, expected %h", paddr, prdata, expected));
          reads_checked++;
        end
        if (pslverr !== expected_error)
          fail($sformatf(
               "%s %h data %h strobe %h: PSLVERR %b, expected %b",
               pwrite ? "write" : "read",
               paddr,
               pwdata,
               pstrb,
               pslverr,
               expected_error
               ));
        if (pslverr) errors_seen++;
      end
    end

    // next state
    if (rst) begin
      model.reset();
      model.socket = socket_id;
      reset_seen   = 1;
      resets_seen += !previous_rst;
    end else begin
      if (!previous_rst) begin
        for (int n = 0; n < CLASSES; n++) begin
          if (previous_events[n*EVENTS_W+:EVENTS_W] != 0) begin
            model.log_event(n, previous_events[n*EVENTS_W+:EVENTS_W],
                            previous_lines[n*LINE_W+:LINE_W], previous_infos[n*INFO_W+:INFO_W]);
            events_applied += previous_events[n*EVENTS_W+:EVENTS_W];
          end
        end
      end
      if (perf_clear) begin
        model.perf_cycles = 0;
        for (int port = 0; port < PORTS; port++) model.perf_lookup[port] = 0;
      end else if (run_now) begin
        model.perf_cycles++;
        if (!previous_rst) begin
          for (int port = 0; port < PORTS; port++) begin
            for (int slice = 0; slice < SLICES; slice++) begin
              model.perf_lookup[port] += previous_lookups[slice*PORTS+port];
            end
          end
        end
      end
      if (inject_done && !inject_written) model.inject_arm = 0;
      model.socket = socket_id;
      model.sweep_done = sweep_done;
      model.home_open = home_open;
      model.link_up = link_up;
      model.link_down = link_down;
      model.cleanup_done = cleanup_done;
      model.contain_core |= contain_core;
      model.contain_link = contain_link;
      model.contain_timeout = contain_link_timeout;
      model.contain_init = contain_link_init;
    end

    previous_rst = rst;
    previous_inject_done = !rst && inject_done;
    previous_events = evt_count;
    previous_lines = evt_line;
    previous_infos = evt_info;
    previous_lookups = perf_lookup;
  end

  // hardware inputs, left to the test while inputs_by_test is set
  int event_class_only;
  bit inputs_by_test;
  always @(posedge clk) begin
    if (inputs_by_test) begin
      // driven by the test
    end else begin
      for (int n = 0; n < CLASSES; n++) begin
        // one event, or several from different sources in the cycle
        if ((event_class_only < 0 || event_class_only == n) && chance(event_pct))
          evt_count[n*EVENTS_W+:EVENTS_W] <= chance(several_pct) ? EVENTS_W'($urandom_range(
              2, EVENTS_MAX)) : EVENTS_W'(1);
        else evt_count[n*EVENTS_W+:EVENTS_W] <= '0;
        evt_line[n*LINE_W+:LINE_W] <= {$urandom, $urandom};
        evt_info[n*INFO_W+:INFO_W] <= $urandom;
      end
      if (chance(status_pct)) begin
        sweep_done <= $urandom;
        home_open <= $urandom;
        link_up <= $urandom;
        link_down <= $urandom;
        cleanup_done <= $urandom;
        contain_link <= $urandom;
        contain_link_timeout <= $urandom;
        contain_link_init <= $urandom;
      end
      for (int bit_index = 0; bit_index < SLICES * PORTS; bit_index++) begin
        perf_lookup[bit_index] <= chance(lookup_pct);
      end
      inject_done  <= chance(inject_pct);
      contain_core <= chance(status_pct) ? 32'd1 << $urandom_range(31) : 32'd0;
    end
  end

  // random resets of a few cycles
  always @(posedge clk) begin
    if (random_resets && !rst && $urandom_range(reset_gap - 1) == 0) begin
      rst <= 1;
    end else if (random_resets && rst && chance(40)) begin
      rst <= 0;
    end
  end

  // APB transfers, back to back until idle() closes the bus
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    pstrb <= write ? strobe : 4'h0;
    pprot <= 3'($urandom);
    @(posedge clk);
    penable <= 1;
    @(posedge clk);
    while (pready !== 1) @(posedge clk);
    read_data = prdata;
    error = pslverr;
    penable <= 0;
  endtask

  task automatic write_register(input logic [11:0] address, input logic [31:0] data,
                                output bit error);
    logic [31:0] unused;
    apb(1, address, data, 4'hF, unused, error);
  endtask

  task automatic read_register(input logic [11:0] address, output logic [31:0] data);
    bit error;
    apb(0, address, 0, 4'h0, data, error);
    if (error) fail($sformatf("read of %h refused", address));
  endtask

  task automatic idle(int cycles);
    psel <= 0;
    penable <= 0;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic expect_write(input logic [11:0] address, input logic [31:0] data,
                              input bit refused);
    bit error;
    write_register(address, data, error);
    if (error != refused)
      fail($sformatf(
           "write %h to %h: PSLVERR %b, the specification gives %b", data, address, error, refused
           ));
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] value);
    logic [31:0] data;
    read_register(address, data);
    if (data !== value)
      fail($sformatf("read %h: %h, the specification gives %h", address, data, value));
  endtask

  // every register of the map, and holes around it
  logic [11:0] mapped_addresses  [$];
  logic [11:0] unmapped_addresses[$];

  function automatic logic [11:0] random_address();
    int pick = $urandom_range(99);
    if (pick < 70) return mapped_addresses[$urandom_range(mapped_addresses.size()-1)];
    if (pick < 85) return unmapped_addresses[$urandom_range(unmapped_addresses.size()-1)];
    if (pick < 92)
      return mapped_addresses[$urandom_range(
          mapped_addresses.size()-1
      )] | 12'($urandom_range(
          1, 3
      ));
    return 12'($urandom);
  endfunction

  // data near the limits of the checked fields
  function automatic logic [31:0] random_data(logic [11:0] address);
    logic [31:0] data = $urandom;
    case (address)
      12'h010, 12'h014, 12'h018: begin
        int base;
        case ($urandom_range(
            3
        ))
          0: base = model.to_core;
          1: base = model.to_snoop;
          2: base = model.to_req;
          default: base = 0;
        endcase
        case ($urandom_range(
            5
        ))
          0: data = base + 4000;
          1: data = base + 3999;
          2: data = base - 4000;
          3: data = base - 3999;
          4: data = 4000 + $urandom_range(3);
          default: data = {$urandom_range(255), 12'($urandom)} | (32'($urandom) << 20);
        endcase
      end
      12'h024: data = chance(30) ? 0 : $urandom_range(1, 400) | ($urandom << 16);
      12'h01C:
      data = chance(30) ? 0 : {16'($urandom_range(0, 9000)), 16'($urandom_range(0, 40000))};
      12'h028: data = $urandom_range(7);
      12'h050: data = {18'($urandom), 6'($urandom_range(30, 50)), 8'($urandom)};
      12'h060: data = $urandom_range(3);
      default: begin
        if (address >= 12'h100 && chance(50)) data = $urandom_range(3);
      end
    endcase
    return data;
  endfunction

  task automatic random_traffic(int transfers);
    for (int count = 0; count < transfers; count++) begin
      logic [11:0] address;
      logic [31:0] data;
      logic [31:0] read_data;
      bit error;
      bit write;
      address = random_address();
      write = chance(50);
      data = random_data(address);
      apb(write, address, data, chance(90) ? 4'hF : 4'($urandom), read_data, error);
      if (chance(40)) idle($urandom_range(1, 4));
    end
  endtask

  // tests
  task automatic test_reset_values();
    // every register read back against the reset values of the map
    foreach (mapped_addresses[index]) begin
      logic [31:0] data;
      read_register(mapped_addresses[index], data);
    end
    expect_read(12'h000, 32'h4B4D_0100);
    expect_read(12'h004, 32'h0008_4430 + socket_id);
    expect_read(12'h010, 16384);
    expect_read(12'h014, 24576);
    expect_read(12'h018, 32768);
    expect_read(12'h01C, 0);
    expect_read(12'h020, 1024);
    expect_read(12'h024, 128);
    expect_read(12'h028, 7);
    expect_read(12'h030, 0);
    expect_read(12'h050, 0);
    expect_read(12'h060, 0);
    foreach (unmapped_addresses[index]) begin
      logic [31:0] data;
      bit error;
      apb(0, unmapped_addresses[index], 0, 0, data, error);
      if (!error) fail($sformatf("read of unmapped %h not refused", unmapped_addresses[index]));
    end
  endtask

  task automatic read_all();
    foreach (mapped_addresses[index]) begin
      logic [31:0] data;
      read_register(mapped_addresses[index], data);
    end
  endtask

  task automatic test_access();
    logic [31:0] data;
    bit error;

    status_pct = 0;
    inject_pct = 0;
    contain_link <= 0;
    contain_link_timeout <= 0;
    contain_link_init <= 0;
    idle(2);

    // read and write, reserved bits read as zero
    expect_write(12'h020, 32'hFFFF_FFFF, 0);
    expect_read(12'h020, 32'h00FF_FFFF);
    expect_write(12'h020, 0, 0);
    expect_read(12'h020, 0);
    expect_write(12'h030, 32'hFFFF_FFFF, 0);
    expect_read(12'h030, 32'h0000_0FFF);
    expect_write(12'h030, 0, 0);
    expect_write(12'h050, 32'hFFFF_2BFD, 0);
    expect_read(12'h050, 32'h0000_2BF5);
    expect_write(12'h050, 0, 0);
    expect_write(12'h060, 32'hFFFF_FFFF, 0);
    expect_read(12'h060, 1);
    expect_write(12'h060, 0, 0);

    // strobes other than all ones change nothing
    apb(1, 12'h020, 32'h1234, 4'h7, data, error);
    if (!error) fail("partial strobe accepted");
    expect_read(12'h020, 0);
    apb(1, 12'h020, 32'h1234, 4'h0, data, error);
    if (!error) fail("empty strobe accepted");

    // read-only and unmapped registers refuse writes
    foreach (mapped_addresses[index]) begin
      logic [11:0] address = mapped_addresses[index];
      if (address inside {12'h000, 12'h004, 12'h008, 12'h040, 12'h044, 12'h064, 12'h070, 12'h074, 12'h078,
                          12'h07C} || (address >= 12'h100 && address[3:2] != 0)) begin
        expect_write(address, $urandom, 1);
      end
    end
    foreach (unmapped_addresses[index]) expect_write(unmapped_addresses[index], $urandom, 1);
    expect_write(12'h021, 5, 1);
    expect_write(12'h022, 5, 1);
    expect_read(12'h020, 0);

    // LINK_ENABLE bits can only be cleared
    expect_write(12'h028, 3'b101, 0);
    expect_read(12'h044, 32'h0000_2002);
    expect_write(12'h028, 3'b111, 1);
    expect_write(12'h028, 3'b001, 0);
    expect_read(12'h028, 1);
    expect_read(12'h044, 32'h0000_6006);
    expect_write(12'h028, 3'b011, 1);

    // INJECT BIT below the entry width of the target
    expect_write(12'h050, {18'd0, 6'd43, 8'h01}, 0);
    expect_write(12'h050, {18'd0, 6'd44, 8'h01}, 1);
    expect_read(12'h050, {18'd0, 6'd43, 8'h01});
    expect_write(12'h050, {18'd0, 6'd36, 8'h03}, 0);
    expect_write(12'h050, {18'd0, 6'd37, 8'h03}, 1);
    expect_write(12'h050, {18'd0, 6'd63, 8'h02}, 1);
    expect_read(12'h050, {18'd0, 6'd36, 8'h03});
  endtask

  task automatic test_timeouts();
    // lowest settings that keep the nesting
    expect_write(12'h010, 3999, 1);
    expect_write(12'h010, 4000, 0);
    expect_write(12'h014, 7999, 1);
    expect_write(12'h014, 8000, 0);
    expect_write(12'h018, 11999, 1);
    expect_write(12'h018, 12000, 0);
    expect_read(12'h010, 4000);
    expect_read(12'h014, 8000);
    expect_read(12'h018, 12000);

    // raised outermost first
    expect_write(12'h010, 4001, 1);
    expect_write(12'h014, 8001, 1);
    expect_write(12'h018, 100000, 0);
    expect_write(12'h014, 96000, 0);
    expect_write(12'h014, 96001, 1);
    expect_write(12'h010, 92000, 0);
    expect_write(12'h010, 92001, 1);
    expect_read(12'h010, 92000);
    expect_read(12'h014, 96000);
    expect_read(12'h018, 100000);

    // lowered innermost first, and wrong orders refused
    expect_write(12'h018, 99999, 1);
    expect_write(12'h014, 20000, 1);
    expect_write(12'h010, 10000, 0);
    expect_write(12'h018, 20000, 1);
    expect_write(12'h014, 20000, 0);
    expect_write(12'h018, 24000, 0);
    expect_write(12'h018, 23999, 1);

    // field width, bits above 19 ignored
    expect_write(12'h018, 32'hFFFF_FFFF, 0);
    expect_read(12'h018, 32'h000F_FFFF);
    expect_write(12'h014, 32'h000F_FFFF - 4000, 0);
    expect_write(12'h010, 32'h000F_FFFF - 8000, 0);
    expect_write(12'h010, 32'h000F_FFFF - 7999, 1);
    expect_read(12'h010, 32'h000F_FFFF - 8000);

    // HOLD against LINK_TIMEOUT: 18 x 1,024 + 2 x 4,096 + 4,096 = 30,720 cycles by default
    expect_write(12'h024, 0, 1);
    expect_write(12'h024, 7, 1);
    expect_write(12'h024, 8, 0);
    expect_write(12'h024, 32'hFFFF_0008, 0);
    expect_read(12'h024, 8);
    // 18 x 1,000 + 2 x 4,096 + 4,096 = 30,288 fits 8 x 4,096 = 32,768, while 1,200 does not
    expect_write(12'h01C, 32'h0000_03E8, 0);
    expect_write(12'h01C, 32'h0000_04B0, 1);
    expect_write(12'h01C, 32'h2000_03E8, 1);
    expect_read(12'h01C, 32'h0000_03E8);
    expect_write(12'h024, 7, 1);
    expect_write(12'h024, 65535, 0);
    expect_write(12'h01C, 32'hFFFF_FFFF, 0);
    // 18 x 65,535 + 2 x 65,535 + 4,096 = 1,314,796 needs 321 units of 4,096 cycles
    expect_write(12'h024, 321, 0);
    expect_write(12'h024, 320, 1);
    expect_read(12'h024, 321);
  endtask

  task automatic test_events();
    logic [31:0] data;
    int count;

    // one class at a time, then overflow and clears
    event_pct = 0;
    idle(4);
    for (int n = 0; n < CLASSES; n++) begin
      event_class_only = n;
      event_pct = 30;
      idle($urandom_range(1, 20));
      event_pct = 0;
      idle(3);
      for (int word = 0; word < 4; word++) read_register(12'h100 + 16 * n + 4 * word, data);
      read_register(12'h034, data);
    end
    event_class_only = -1;

    // clear the overflow alone, then the whole log
    for (int n = 0; n < CLASSES; n++) begin
      expect_write(12'h100 + 16 * n, 2, 0);
      read_register(12'h100 + 16 * n, data);
      expect_write(12'h100 + 16 * n, 1, 0);
      expect_read(12'h100 + 16 * n, 0);
      expect_read(12'h104 + 16 * n, 0);
      expect_read(12'h108 + 16 * n, 0);
      expect_read(12'h10C + 16 * n, 0);
    end
    expect_write(12'h034, 32'hFFFF_FFFF, 0);
    expect_read(12'h034, 0);

    // several errors of a class in one cycle
    inputs_by_test = 1;
    for (int n = 0; n < CLASSES; n++) begin
      int several = $urandom_range(2, EVENTS_MAX);
      logic [LINE_W-1:0] line = {$urandom, $urandom};
      evt_count <= (CLASSES * EVENTS_W)'(several) << (n * EVENTS_W);
      evt_line[n*LINE_W+:LINE_W] <= line;
      idle(1);
      evt_count <= '0;
      idle(2);
      expect_read(12'h100 + 16 * n, {16'(several), 14'd0, 2'b11});
      expect_read(12'h104 + 16 * n, line[31:0]);
      expect_write(12'h100 + 16 * n, 1, 0);
    end

    // COUNT stops at 65,535 under the most errors a cycle can bring
    evt_count <= (CLASSES * EVENTS_W)'(EVENTS_MAX) << (9 * EVENTS_W);
    idle(65535 / EVENTS_MAX + 2);
    evt_count <= '0;
    idle(3);
    expect_read(12'h190, 32'hFFFF_0003);
    expect_write(12'h190, 1, 0);
    inputs_by_test = 0;

    // COUNT stops at 65,535
    event_class_only = 9;
    event_pct = 100;
    idle(66000);
    event_pct = 0;
    idle(3);
    read_register(12'h190, data);
    if (data[31:16] != 16'hFFFF || data[1:0] != 2'b11)
      fail($sformatf("saturated log status %h", data));
    event_class_only = -1;

    // clears racing a steady stream of events
    event_pct = 20;
    for (count = 0; count < 400; count++) begin
      int n = $urandom_range(CLASSES - 1);
      expect_write(12'h100 + 16 * n, 1, 0);
      read_register(12'h100 + 16 * n, data);
      expect_write(12'h034, $urandom, 0);
    end
    event_pct = 0;
  endtask

  task automatic test_irq();
    logic [31:0] data;
    event_pct = 0;
    idle(3);
    expect_write(12'h034, 32'hFFF, 0);
    idle(2);
    if (irq) fail("irq with no status");
    expect_write(12'h030, 32'h0000_0200, 0);
    event_class_only = 3;
    event_pct = 100;
    idle(2);
    event_pct = 0;
    idle(4);
    if (irq) fail("irq for a disabled class");
    event_class_only = 9;
    event_pct = 100;
    idle(2);
    event_pct = 0;
    idle(4);
    if (!irq) fail("no irq for an enabled class");
    expect_write(12'h034, 32'h0000_0008, 0);
    if (!irq) fail("irq dropped by clearing another class");
    expect_write(12'h034, 32'h0000_0200, 0);
    idle(2);
    if (irq) fail("irq held after its status was cleared");
    expect_write(12'h030, 32'h0000_0FFF, 0);
    event_class_only = -1;
    event_pct = 5;
    for (int count = 0; count < 500; count++) begin
      idle($urandom_range(0, 10));
      expect_write(12'h034, $urandom, 0);
      if (chance(20)) expect_write(12'h030, $urandom, 0);
    end
    event_pct = 0;
  endtask

  task automatic test_perf();
    logic [31:0] data;
    int run_cycles;
    lookup_pct = 30;
    expect_write(12'h060, 2, 0);
    expect_write(12'h060, 1, 0);
    run_cycles = $urandom_range(100, 3000);
    idle(run_cycles);
    expect_write(12'h060, 0, 0);
    read_register(12'h064, data);
    if (data < run_cycles || data > run_cycles + 8)
      fail($sformatf("PERF_CYCLES %0d for %0d cycles", data, run_cycles));
    for (int port = 0; port < PORTS; port++) read_register(12'h070 + 4 * port, data);
    expect_write(12'h060, 3, 0);
    idle(50);
    expect_write(12'h060, 2, 0);
    expect_read(12'h060, 0);
    expect_read(12'h064, 0);
    for (int count = 0; count < 300; count++) begin
      expect_write(12'h060, $urandom_range(3), 0);
      idle($urandom_range(0, 30));
      read_register(chance(20) ? 12'h064 : 12'h070 + 12'(4 * $urandom_range(0, PORTS - 1)), data);
    end
  endtask

  task automatic test_inject();
    logic [31:0] data;
    inject_pct = 0;
    idle(2);
    expect_write(12'h050, {18'd0, 6'd5, 8'b01_10_0_1_0_1}, 0);
    idle(1);
    if (!cfg_inject_arm) fail("ARM not set");
    idle(20);
    expect_read(12'h050, {18'd0, 6'd5, 8'b01_10_0_1_0_1});
    inject_pct = 100;
    idle(2);
    inject_pct = 0;
    idle(2);
    expect_read(12'h050, {18'd0, 6'd5, 8'b01_10_0_1_0_0});
    inject_pct = 10;
    for (int count = 0; count < 300; count++) begin
      expect_write(12'h050, {18'($urandom), 6'($urandom_range(0, 36)), 8'($urandom)}, 0);
      idle($urandom_range(0, 20));
      read_register(12'h050, data);
    end
    inject_pct = 0;

    // a done in the cycle of a write that arms again: ARM reads set, and the arm output falls for one
    // cycle so that the arrays see a new rising ARM
    idle(2);
    inputs_by_test = 1;
    inject_done <= 0;
    for (int round = 0; round < 4; round++) begin
      expect_write(12'h050, {18'd0, 6'(round), 8'b00_00_0_0_0_1}, 0);
      idle(3);
      fork
        expect_write(12'h050, {18'd0, 6'(round + 8), 8'b00_00_0_0_0_1}, 0);
        begin
          @(posedge clk);
          inject_done <= 1;
          @(posedge clk);
          inject_done <= 0;
        end
      join
      psel <= 0;
      penable <= 0;
      #1;
      if (cfg_inject_arm !== 0) fail("ARM held high across a done and a new arm");
      @(posedge clk);
      #1;
      if (cfg_inject_arm !== 1 || cfg_inject_bit != 6'(round + 8))
        fail("ARM of the write in the cycle of a done is lost");
      expect_read(12'h050, {18'd0, 6'(round + 8), 8'b00_00_0_0_0_1});
    end
    inputs_by_test = 0;
  endtask

  // an access in the first cycle after reset, one held through reset, and one that starts after it
  task automatic reset_with_access(int kind);
    logic [11:0] address;
    logic [31:0] data;
    bit write;
    address = random_address();
    write = chance(50);
    data = random_data(address);
    case (kind)
      0: begin
        rst <= 1;
        idle($urandom_range(1, 4));
        psel <= 1;
        penable <= 0;
        pwrite <= write;
        paddr <= address;
        pwdata <= data;
        pstrb <= write ? 4'hF : 4'h0;
        @(posedge clk);
        rst <= 0;
        penable <= 1;
        @(posedge clk);
        if (pready !== 1) fail("access in the first cycle after reset waited");
        penable <= 0;
      end
      1: begin
        psel <= 1;
        penable <= 0;
        pwrite <= write;
        paddr <= address;
        pwdata <= data;
        pstrb <= write ? 4'hF : 4'h0;
        @(posedge clk);
        penable <= 1;
        rst <= 1;
        repeat ($urandom_range(1, 4)) @(posedge clk);
        rst <= 0;
        @(posedge clk);
        while (pready !== 1) @(posedge clk);
        penable <= 0;
      end
      default: begin
        logic [31:0] read_data;
        bit error;
        rst <= 1;
        idle($urandom_range(1, 4));
        rst <= 0;
        apb(write, address, data, 4'hF, read_data, error);
      end
    endcase
  endtask

  task automatic test_reset();
    for (int count = 0; count < 300; count++) begin
      random_traffic($urandom_range(1, 30));
      reset_with_access(count % 3);
      random_traffic($urandom_range(1, 5));
    end
    random_resets = 1;
    random_traffic(5000);
    random_resets = 0;
    wait (!rst);
  endtask

  // register header, read through DPI from the C file that includes it
  import "DPI-C" function int unsigned tb_header_value(
    input string name,
    output bit found
  );
  import "DPI-C" function int unsigned tb_header_perf_lookup(input int port);
  import "DPI-C" function int unsigned tb_header_log_status(input int error_class);
  import "DPI-C" function int unsigned tb_header_log_addr_lo(input int error_class);
  import "DPI-C" function int unsigned tb_header_log_addr_hi(input int error_class);
  import "DPI-C" function int unsigned tb_header_log_info(input int error_class);
  import "DPI-C" function int unsigned tb_header_contain_core_bit(
    input int cluster,
    input int core
  );

  int header_checks;
  string header_resets[$] = '{
      "KMR_REG_STATUS",
      "KMR_REG_TO_CORE",
      "KMR_REG_TO_SNOOP",
      "KMR_REG_TO_REQ",
      "KMR_REG_LINK_TIMEOUT",
      "KMR_REG_SCRUB",
      "KMR_REG_HOLD",
      "KMR_REG_LINK_ENABLE",
      "KMR_REG_IRQ_ENABLE",
      "KMR_REG_IRQ_STATUS",
      "KMR_REG_CONTAIN_CORE",
      "KMR_REG_CONTAIN_LINK",
      "KMR_REG_INJECT",
      "KMR_REG_PERF_CTRL",
      "KMR_REG_PERF_CYCLES"
  };

  function automatic int unsigned header(string name);
    bit found;
    int unsigned value = tb_header_value(name, found);
    if (!found) begin
      $display("TEST FAILED: cycle %0d: %s is not in the register header", cycle, name);
      $fatal(1);
    end
    return value;
  endfunction

  function automatic int unsigned field_value(int unsigned word, string field);
    return (word & header({field, "_MASK"})) >> header({field, "_SHIFT"});
  endfunction

  function automatic int unsigned field_word(string field, int unsigned value);
    return (value << header({field, "_SHIFT"})) & header({field, "_MASK"});
  endfunction

  task automatic header_expect(string what, longint unsigned seen, longint unsigned specified);
    header_checks++;
    if (seen != specified)
      fail($sformatf(
           "%s is %0h in the header or through it, the specification gives %0h",
           what,
           seen,
           specified
           ));
  endtask

  // a field as Kenmare-SCB Interface, Registers, places it
  task automatic header_field(string field, int lsb, int width);
    header_expect({field, "_SHIFT"}, header({field, "_SHIFT"}), lsb);
    header_expect({field, "_MASK"}, header({field, "_MASK"}), ((64'd1 << width) - 1) << lsb);
  endtask

  task automatic header_read(int unsigned address, output logic [31:0] data);
    read_register(12'(address), data);
  endtask

  task automatic header_write(int unsigned address, int unsigned data, bit refused);
    expect_write(12'(address), data, refused);
  endtask

  task automatic test_header();
    logic [31:0] data;
    int unsigned info;
    int unsigned value[8];
    logic [LINE_W-1:0] line;
    int unsigned core_mask;

    // the map
    header_expect("KMR_REG_ID", header("KMR_REG_ID"), 'h000);
    header_expect("KMR_REG_PARAM", header("KMR_REG_PARAM"), 'h004);
    header_expect("KMR_REG_STATUS", header("KMR_REG_STATUS"), 'h008);
    header_expect("KMR_REG_TO_CORE", header("KMR_REG_TO_CORE"), 'h010);
    header_expect("KMR_REG_TO_SNOOP", header("KMR_REG_TO_SNOOP"), 'h014);
    header_expect("KMR_REG_TO_REQ", header("KMR_REG_TO_REQ"), 'h018);
    header_expect("KMR_REG_LINK_TIMEOUT", header("KMR_REG_LINK_TIMEOUT"), 'h01C);
    header_expect("KMR_REG_SCRUB", header("KMR_REG_SCRUB"), 'h020);
    header_expect("KMR_REG_HOLD", header("KMR_REG_HOLD"), 'h024);
    header_expect("KMR_REG_LINK_ENABLE", header("KMR_REG_LINK_ENABLE"), 'h028);
    header_expect("KMR_REG_IRQ_ENABLE", header("KMR_REG_IRQ_ENABLE"), 'h030);
    header_expect("KMR_REG_IRQ_STATUS", header("KMR_REG_IRQ_STATUS"), 'h034);
    header_expect("KMR_REG_CONTAIN_CORE", header("KMR_REG_CONTAIN_CORE"), 'h040);
    header_expect("KMR_REG_CONTAIN_LINK", header("KMR_REG_CONTAIN_LINK"), 'h044);
    header_expect("KMR_REG_INJECT", header("KMR_REG_INJECT"), 'h050);
    header_expect("KMR_REG_PERF_CTRL", header("KMR_REG_PERF_CTRL"), 'h060);
    header_expect("KMR_REG_PERF_CYCLES", header("KMR_REG_PERF_CYCLES"), 'h064);
    header_expect("KMR_PERF_PORTS", header("KMR_PERF_PORTS"), PORTS);
    for (int port = 0; port < PORTS; port++)
      header_expect($sformatf("KMR_REG_PERF_LOOKUP(%0d)", port), tb_header_perf_lookup(port),
                    'h070 + 4 * port);
    header_expect("KMR_ERR_CLASSES", header("KMR_ERR_CLASSES"), CLASSES);
    for (int n = 0; n < CLASSES; n++) begin
      header_expect($sformatf("KMR_REG_LOG_STATUS(%0d)", n), tb_header_log_status(n),
                    'h100 + 16 * n);
      header_expect($sformatf("KMR_REG_LOG_ADDR_LO(%0d)", n), tb_header_log_addr_lo(n),
                    'h104 + 16 * n);
      header_expect($sformatf("KMR_REG_LOG_ADDR_HI(%0d)", n), tb_header_log_addr_hi(n),
                    'h108 + 16 * n);
      header_expect($sformatf("KMR_REG_LOG_INFO(%0d)", n), tb_header_log_info(n), 'h10C + 16 * n);
    end

    // reset values
    header_expect("KMR_REG_ID_RESET", header("KMR_REG_ID_RESET"), 'h4B4D_0100);
    header_expect("KMR_REG_PARAM_RESET", header("KMR_REG_PARAM_RESET"), 'h0008_4430);
    header_expect("KMR_REG_STATUS_RESET", header("KMR_REG_STATUS_RESET"), 0);
    header_expect("KMR_REG_TO_CORE_RESET", header("KMR_REG_TO_CORE_RESET"), 16384);
    header_expect("KMR_REG_TO_SNOOP_RESET", header("KMR_REG_TO_SNOOP_RESET"), 24576);
    header_expect("KMR_REG_TO_REQ_RESET", header("KMR_REG_TO_REQ_RESET"), 32768);
    header_expect("KMR_REG_LINK_TIMEOUT_RESET", header("KMR_REG_LINK_TIMEOUT_RESET"), 0);
    header_expect("KMR_REG_SCRUB_RESET", header("KMR_REG_SCRUB_RESET"), 1024);
    header_expect("KMR_REG_HOLD_RESET", header("KMR_REG_HOLD_RESET"), 128);
    header_expect("KMR_REG_LINK_ENABLE_RESET", header("KMR_REG_LINK_ENABLE_RESET"), 7);
    header_expect("KMR_REG_IRQ_ENABLE_RESET", header("KMR_REG_IRQ_ENABLE_RESET"), 0);
    header_expect("KMR_REG_IRQ_STATUS_RESET", header("KMR_REG_IRQ_STATUS_RESET"), 0);
    header_expect("KMR_REG_CONTAIN_CORE_RESET", header("KMR_REG_CONTAIN_CORE_RESET"), 0);
    header_expect("KMR_REG_CONTAIN_LINK_RESET", header("KMR_REG_CONTAIN_LINK_RESET"), 0);
    header_expect("KMR_REG_INJECT_RESET", header("KMR_REG_INJECT_RESET"), 0);
    header_expect("KMR_REG_PERF_CTRL_RESET", header("KMR_REG_PERF_CTRL_RESET"), 0);
    header_expect("KMR_REG_PERF_CYCLES_RESET", header("KMR_REG_PERF_CYCLES_RESET"), 0);
    header_expect("KMR_REG_PERF_LOOKUP_RESET", header("KMR_REG_PERF_LOOKUP_RESET"), 0);
    header_expect("KMR_REG_LOG_RESET", header("KMR_REG_LOG_RESET"), 0);

    // fields
    header_field("KMR_ID_MINOR", 0, 8);
    header_field("KMR_ID_MAJOR", 8, 8);
    header_field("KMR_ID_MAGIC", 16, 16);
    header_expect("KMR_ID_MAGIC", header("KMR_ID_MAGIC"), 'h4B4D);
    header_field("KMR_PARAM_SOCKET", 0, 2);
    header_field("KMR_PARAM_LINKS", 4, 4);
    header_field("KMR_PARAM_CLUSTERS", 8, 4);
    header_field("KMR_PARAM_SLICES", 12, 4);
    header_field("KMR_PARAM_CORES", 16, 4);
    header_field("KMR_STATUS_SWEEP_DONE", 0, 1);
    header_field("KMR_STATUS_HOME_OPEN", 1, 1);
    header_field("KMR_STATUS_LINK_UP", 4, 3);
    header_field("KMR_STATUS_LINK_DOWN", 8, 3);
    header_field("KMR_STATUS_CLEANUP_DONE", 16, 3);
    header_field("KMR_TO_VALUE", 0, 20);
    header_expect("KMR_TO_MIN", header("KMR_TO_MIN"), 4000);
    header_expect("KMR_TO_GAP", header("KMR_TO_GAP"), 4000);
    header_field("KMR_LINK_TIMEOUT_REPLAY", 0, 16);
    header_field("KMR_LINK_TIMEOUT_RETRAIN", 16, 16);
    header_expect("KMR_LINK_TIMEOUT_REPLAY_ZERO", header("KMR_LINK_TIMEOUT_REPLAY_ZERO"), 1024);
    header_expect("KMR_LINK_TIMEOUT_RETRAIN_ZERO", header("KMR_LINK_TIMEOUT_RETRAIN_ZERO"), 4096);
    header_field("KMR_SCRUB_INTERVAL", 0, 24);
    header_field("KMR_HOLD_VALUE", 0, 16);
    header_expect("KMR_HOLD_UNIT_CYCLES", header("KMR_HOLD_UNIT_CYCLES"), 4096);
    header_field("KMR_LINK_ENABLE", 0, LINKS);
    header_field("KMR_IRQ_CLASSES", 0, CLASSES);
    header_field("KMR_CONTAIN_LINK_CONTAINED", 0, LINKS);
    header_field("KMR_CONTAIN_LINK_BY_TIMEOUT", 4, LINKS);
    header_field("KMR_CONTAIN_LINK_BY_INIT", 8, LINKS);
    header_field("KMR_CONTAIN_LINK_BY_SOFTWARE", 12, LINKS);
    for (int cluster = 0; cluster < 4; cluster++) begin
      for (int core = 0; core < 8; core++)
      header_expect($sformatf("KMR_CONTAIN_CORE_BIT(%0d, %0d)", cluster, core),
                    tb_header_contain_core_bit(cluster, core), 64'd1 << (8 * cluster + core));
    end
    header_field("KMR_INJECT_ARM", 0, 1);
    header_field("KMR_INJECT_TARGET", 1, 1);
    header_expect("KMR_INJECT_TARGET_SF", header("KMR_INJECT_TARGET_SF"), 0);
    header_expect("KMR_INJECT_TARGET_DIR", header("KMR_INJECT_TARGET_DIR"), 1);
    header_field("KMR_INJECT_DOUBLE", 2, 1);
    header_field("KMR_INJECT_SLICE", 4, 2);
    header_field("KMR_INJECT_CLUSTER", 6, 2);
    header_field("KMR_INJECT_BIT", 8, 6);
    header_expect("KMR_INJECT_SF_ENTRY_BITS", header("KMR_INJECT_SF_ENTRY_BITS"), 44);
    header_expect("KMR_INJECT_DIR_ENTRY_BITS", header("KMR_INJECT_DIR_ENTRY_BITS"), 37);
    header_field("KMR_PERF_CTRL_RUN", 0, 1);
    header_field("KMR_PERF_CTRL_CLEAR", 1, 1);
    header_field("KMR_LOG_STATUS_VALID", 0, 1);
    header_field("KMR_LOG_STATUS_OVERFLOW", 1, 1);
    header_field("KMR_LOG_STATUS_COUNT", 16, 16);
    header_field("KMR_LOG_ADDR_HI", 0, 8);
    header_field("KMR_LOG_INFO_SLICE", 0, 2);
    header_field("KMR_LOG_INFO_CLUSTER", 2, 2);
    header_field("KMR_LOG_INFO_CORE", 4, 3);
    header_field("KMR_LOG_INFO_LINK", 7, 2);
    header_field("KMR_LOG_INFO_WAY", 9, 5);
    header_field("KMR_LOG_INFO_SET", 14, 12);
    header_field("KMR_LOG_INFO_DETAIL", 26, 2);
    header_field("KMR_LOG_INFO_PORT", 28, 1);

    // classes and DETAIL codes
    header_expect("KMR_ERR_SF_CE", header("KMR_ERR_SF_CE"), 0);
    header_expect("KMR_ERR_SF_UE", header("KMR_ERR_SF_UE"), 1);
    header_expect("KMR_ERR_DIR_CE", header("KMR_ERR_DIR_CE"), 2);
    header_expect("KMR_ERR_DIR_UE", header("KMR_ERR_DIR_UE"), 3);
    header_expect("KMR_ERR_LINK_REPLAY", header("KMR_ERR_LINK_REPLAY"), 4);
    header_expect("KMR_ERR_LINK_RETRAIN", header("KMR_ERR_LINK_RETRAIN"), 5);
    header_expect("KMR_ERR_LINK_DOWN", header("KMR_ERR_LINK_DOWN"), 6);
    header_expect("KMR_ERR_PROTOCOL", header("KMR_ERR_PROTOCOL"), 7);
    header_expect("KMR_ERR_TIMEOUT", header("KMR_ERR_TIMEOUT"), 8);
    header_expect("KMR_ERR_MEM", header("KMR_ERR_MEM"), 9);
    header_expect("KMR_ERR_POISON", header("KMR_ERR_POISON"), 10);
    header_expect("KMR_ERR_CONTAIN", header("KMR_ERR_CONTAIN"), 11);
    header_expect("KMR_DETAIL_TIMEOUT_CORE", header("KMR_DETAIL_TIMEOUT_CORE"), 0);
    header_expect("KMR_DETAIL_TIMEOUT_SOCKET", header("KMR_DETAIL_TIMEOUT_SOCKET"), 1);
    header_expect("KMR_DETAIL_TIMEOUT_REQUEST", header("KMR_DETAIL_TIMEOUT_REQUEST"), 2);
    header_expect("KMR_DETAIL_REPLAY_DROP", header("KMR_DETAIL_REPLAY_DROP"), 0);
    header_expect("KMR_DETAIL_REPLAY_START", header("KMR_DETAIL_REPLAY_START"), 1);
    header_expect("KMR_DETAIL_MEM_READ", header("KMR_DETAIL_MEM_READ"), 0);
    header_expect("KMR_DETAIL_MEM_WRITE", header("KMR_DETAIL_MEM_WRITE"), 1);
    header_expect("KMR_DETAIL_CONTAIN_CORE", header("KMR_DETAIL_CONTAIN_CORE"), 0);
    header_expect("KMR_DETAIL_CONTAIN_LINK", header("KMR_DETAIL_CONTAIN_LINK"), 1);
    header_expect("KMR_DETAIL_POISON_MEMORY", header("KMR_DETAIL_POISON_MEMORY"), 0);
    header_expect("KMR_DETAIL_POISON_CLUSTER", header("KMR_DETAIL_POISON_CLUSTER"), 1);
    header_expect("KMR_DETAIL_POISON_LINK", header("KMR_DETAIL_POISON_LINK"), 2);
    header_expect("KMR_DETAIL_POISON_LOST", header("KMR_DETAIL_POISON_LOST"), 3);

    // every register after reset, read through the header's offsets
    inputs_by_test = 1;
    evt_count <= '0;
    perf_lookup <= '0;
    inject_done <= 0;
    sweep_done <= 0;
    home_open <= 0;
    link_up <= 0;
    link_down <= 0;
    cleanup_done <= 0;
    contain_core <= 0;
    contain_link <= 0;
    contain_link_timeout <= 0;
    contain_link_init <= 0;
    rst <= 1;
    idle(3);
    rst <= 0;
    header_read(header("KMR_REG_ID"), data);
    header_expect("ID", data, header("KMR_REG_ID_RESET"));
    header_read(header("KMR_REG_PARAM"), data);
    header_expect("PARAM", data, header("KMR_REG_PARAM_RESET") + socket_id);
    foreach (header_resets[index]) begin
      header_read(header(header_resets[index]), data);
      header_expect(header_resets[index], data, header({header_resets[index], "_RESET"}));
    end
    for (int port = 0; port < PORTS; port++) begin
      header_read(tb_header_perf_lookup(port), data);
      header_expect($sformatf("PERF_LOOKUP %0d", port), data, header("KMR_REG_PERF_LOOKUP_RESET"));
    end
    for (int n = 0; n < CLASSES; n++) begin
      header_read(tb_header_log_status(n), data);
      header_expect($sformatf("LOG_STATUS %0d", n), data, header("KMR_REG_LOG_RESET"));
      header_read(tb_header_log_addr_lo(n), data);
      header_expect($sformatf("LOG_ADDR_LO %0d", n), data, header("KMR_REG_LOG_RESET"));
      header_read(tb_header_log_addr_hi(n), data);
      header_expect($sformatf("LOG_ADDR_HI %0d", n), data, header("KMR_REG_LOG_RESET"));
      header_read(tb_header_log_info(n), data);
      header_expect($sformatf("LOG_INFO %0d", n), data, header("KMR_REG_LOG_RESET"));
    end

    // read-only fields against the inputs behind them
    header_read(header("KMR_REG_ID"), data);
    header_expect("ID MAGIC", field_value(data, "KMR_ID_MAGIC"), header("KMR_ID_MAGIC"));
    header_expect("ID MAJOR", field_value(data, "KMR_ID_MAJOR"), 1);
    header_expect("ID MINOR", field_value(data, "KMR_ID_MINOR"), 0);
    header_read(header("KMR_REG_PARAM"), data);
    header_expect("PARAM SOCKET", field_value(data, "KMR_PARAM_SOCKET"), socket_id);
    header_expect("PARAM LINKS", field_value(data, "KMR_PARAM_LINKS"), LINKS);
    header_expect("PARAM CLUSTERS", field_value(data, "KMR_PARAM_CLUSTERS"), PORTS);
    header_expect("PARAM SLICES", field_value(data, "KMR_PARAM_SLICES"), SLICES);
    header_expect("PARAM CORES", field_value(data, "KMR_PARAM_CORES"), 8);
    for (int round = 0; round < 8; round++) begin
      for (int index = 0; index < 8; index++) value[index] = $urandom;
      sweep_done <= value[0][0];
      home_open <= value[1][0];
      link_up <= value[2][2:0];
      link_down <= value[3][2:0];
      cleanup_done <= value[4][2:0];
      contain_link <= value[5][2:0];
      contain_link_timeout <= value[6][2:0];
      contain_link_init <= value[7][2:0];
      idle(2);
      header_read(header("KMR_REG_STATUS"), data);
      header_expect("STATUS SWEEP_DONE", field_value(data, "KMR_STATUS_SWEEP_DONE"), value[0][0]);
      header_expect("STATUS HOME_OPEN", field_value(data, "KMR_STATUS_HOME_OPEN"), value[1][0]);
      header_expect("STATUS LINK_UP", field_value(data, "KMR_STATUS_LINK_UP"), value[2][2:0]);
      header_expect("STATUS LINK_DOWN", field_value(data, "KMR_STATUS_LINK_DOWN"), value[3][2:0]);
      header_expect("STATUS CLEANUP_DONE", field_value(data, "KMR_STATUS_CLEANUP_DONE"),
                    value[4][2:0]);
      header_read(header("KMR_REG_CONTAIN_LINK"), data);
      header_expect("CONTAIN_LINK CONTAINED", field_value(data, "KMR_CONTAIN_LINK_CONTAINED"),
                    value[5][2:0]);
      header_expect("CONTAIN_LINK BY_TIMEOUT", field_value(data, "KMR_CONTAIN_LINK_BY_TIMEOUT"),
                    value[6][2:0]);
      header_expect("CONTAIN_LINK BY_INIT", field_value(data, "KMR_CONTAIN_LINK_BY_INIT"),
                    value[7][2:0]);
      header_expect("CONTAIN_LINK BY_SOFTWARE", field_value(data, "KMR_CONTAIN_LINK_BY_SOFTWARE"),
                    0);
    end
    core_mask = 0;
    for (int round = 0; round < 6; round++) begin
      int cluster = $urandom_range(3);
      int core = $urandom_range(7);
      contain_core <= 32'd1 << (8 * cluster + core);
      idle(1);
      contain_core <= 0;
      idle(2);
      core_mask |= 32'd1 << (8 * cluster + core);
      header_read(header("KMR_REG_CONTAIN_CORE"), data);
      header_expect($sformatf("CONTAIN_CORE bit of core %0d.%0d", cluster, core),
                    data & tb_header_contain_core_bit(cluster, core), tb_header_contain_core_bit(
                    cluster, core));
      header_expect("CONTAIN_CORE", data, core_mask);
    end

    // read-write fields, written and read back through the field macros
    header_write(header("KMR_REG_TO_REQ"), field_word("KMR_TO_VALUE", 'hE_1234), 0);
    header_write(header("KMR_REG_TO_SNOOP"), field_word("KMR_TO_VALUE", 'hD_4321), 0);
    header_write(header("KMR_REG_TO_CORE"), field_word("KMR_TO_VALUE", header("KMR_TO_MIN")), 0);
    header_write(header("KMR_REG_TO_CORE"), field_word("KMR_TO_VALUE", header("KMR_TO_MIN") - 1),
                 1);
    header_write(header("KMR_REG_TO_SNOOP"), field_word(
                 "KMR_TO_VALUE", header("KMR_TO_MIN") + header("KMR_TO_GAP") - 1), 1);
    header_read(header("KMR_REG_TO_REQ"), data);
    header_expect("TO_REQ", field_value(data, "KMR_TO_VALUE"), 'hE_1234);
    header_read(header("KMR_REG_TO_SNOOP"), data);
    header_expect("TO_SNOOP", field_value(data, "KMR_TO_VALUE"), 'hD_4321);
    header_read(header("KMR_REG_TO_CORE"), data);
    header_expect("TO_CORE", field_value(data, "KMR_TO_VALUE"), 4000);
    header_expect("TO_CORE output", cfg_timeout_core, 4000);
    header_expect("TO_SNOOP output", cfg_timeout_snoop, 'hD_4321);
    header_expect("TO_REQ output", cfg_timeout_req, 'hE_1234);

    header_write(header("KMR_REG_LINK_TIMEOUT"), field_word("KMR_LINK_TIMEOUT_REPLAY", 2000
                 ) | field_word("KMR_LINK_TIMEOUT_RETRAIN", 5000), 0);
    header_read(header("KMR_REG_LINK_TIMEOUT"), data);
    header_expect("LINK_TIMEOUT REPLAY", field_value(data, "KMR_LINK_TIMEOUT_REPLAY"), 2000);
    header_expect("LINK_TIMEOUT RETRAIN", field_value(data, "KMR_LINK_TIMEOUT_RETRAIN"), 5000);
    header_expect("link timeout outputs", {cfg_replay_timeout, cfg_retrain_timeout}, {
                  16'd2000, 16'd5000});
    header_write(header("KMR_REG_SCRUB"), field_word("KMR_SCRUB_INTERVAL", 'hAB_CDEF), 0);
    header_read(header("KMR_REG_SCRUB"), data);
    header_expect("SCRUB", field_value(data, "KMR_SCRUB_INTERVAL"), 'hAB_CDEF);
    header_expect("scrub output", cfg_scrub_interval, 'hAB_CDEF);

    // 13 units of 4,096 cycles cover 18 x 2,000 + 2 x 5,000 + 4,096 cycles, 12 do not
    header_write(header("KMR_REG_HOLD"), field_word("KMR_HOLD_VALUE", 13), 0);
    header_write(header("KMR_REG_HOLD"), field_word("KMR_HOLD_VALUE", 12), 1);
    header_read(header("KMR_REG_HOLD"), data);
    header_expect("HOLD", field_value(data, "KMR_HOLD_VALUE"), 13);
    header_expect("hold output", cfg_hold, 13);
    header_write(header("KMR_REG_HOLD"), field_word("KMR_HOLD_VALUE", 'hFFFF), 0);

    header_write(header("KMR_REG_LINK_ENABLE"), field_word("KMR_LINK_ENABLE", 'b101), 0);
    header_write(header("KMR_REG_LINK_ENABLE"), field_word("KMR_LINK_ENABLE", 'b111), 1);
    header_read(header("KMR_REG_LINK_ENABLE"), data);
    header_expect("LINK_ENABLE", field_value(data, "KMR_LINK_ENABLE"), 'b101);
    header_expect("link enable output", cfg_link_enable, 'b101);
    contain_link <= 0;
    idle(2);
    header_read(header("KMR_REG_CONTAIN_LINK"), data);
    header_expect("CONTAIN_LINK BY_SOFTWARE", field_value(data, "KMR_CONTAIN_LINK_BY_SOFTWARE"),
                  'b010);
    header_expect("CONTAIN_LINK CONTAINED", field_value(data, "KMR_CONTAIN_LINK_CONTAINED"), 'b010);

    header_write(header("KMR_REG_INJECT"), field_word("KMR_INJECT_ARM", 1) | field_word(
                 "KMR_INJECT_TARGET", header("KMR_INJECT_TARGET_DIR")) | field_word(
                 "KMR_INJECT_DOUBLE", 1) | field_word("KMR_INJECT_SLICE", 2) | field_word(
                 "KMR_INJECT_CLUSTER", 3) | field_word(
                 "KMR_INJECT_BIT", header("KMR_INJECT_DIR_ENTRY_BITS") - 1), 0);
    idle(1);
    header_expect("inject outputs", {
                  cfg_inject_arm,
                  cfg_inject_target,
                  cfg_inject_double,
                  cfg_inject_slice,
                  cfg_inject_cluster,
                  cfg_inject_bit
                  }, {1'b1, 1'b1, 1'b1, 2'd2, 2'd3, 6'd36});
    header_read(header("KMR_REG_INJECT"), data);
    header_expect("INJECT BIT", field_value(data, "KMR_INJECT_BIT"), 36);
    header_expect("INJECT CLUSTER", field_value(data, "KMR_INJECT_CLUSTER"), 3);
    header_expect("INJECT SLICE", field_value(data, "KMR_INJECT_SLICE"), 2);
    header_write(header("KMR_REG_INJECT"), field_word(
                 "KMR_INJECT_TARGET", header("KMR_INJECT_TARGET_DIR")) | field_word(
                 "KMR_INJECT_BIT", header("KMR_INJECT_DIR_ENTRY_BITS")), 1);
    header_write(header("KMR_REG_INJECT"), field_word(
                 "KMR_INJECT_TARGET", header("KMR_INJECT_TARGET_SF")) | field_word(
                 "KMR_INJECT_BIT", header("KMR_INJECT_SF_ENTRY_BITS")), 1);
    header_write(header("KMR_REG_INJECT"), field_word(
                 "KMR_INJECT_TARGET", header("KMR_INJECT_TARGET_SF")) | field_word(
                 "KMR_INJECT_BIT", header("KMR_INJECT_SF_ENTRY_BITS") - 1), 0);
    idle(1);
    header_expect("inject bit output", cfg_inject_bit, 43);
    header_expect("inject target output", cfg_inject_target, 0);

    header_write(header("KMR_REG_PERF_CTRL"), field_word("KMR_PERF_CTRL_RUN", 1), 0);
    for (int count = 0; count < 40; count++) begin
      perf_lookup <= (SLICES * PORTS)'($urandom);
      idle(1);
    end
    perf_lookup <= '0;
    header_write(header("KMR_REG_PERF_CTRL"), field_word("KMR_PERF_CTRL_RUN", 0), 0);
    header_read(header("KMR_REG_PERF_CYCLES"), data);
    if (data < 40) fail($sformatf("PERF_CYCLES %0d after 40 cycles of RUN", data));
    for (int port = 0; port < PORTS; port++) header_read(tb_header_perf_lookup(port), data);
    header_write(header("KMR_REG_PERF_CTRL"), field_word("KMR_PERF_CTRL_CLEAR", 1), 0);
    header_read(header("KMR_REG_PERF_CTRL"), data);
    header_expect("PERF_CTRL CLEAR", field_value(data, "KMR_PERF_CTRL_CLEAR"), 0);
    header_read(header("KMR_REG_PERF_CYCLES"), data);
    header_expect("PERF_CYCLES after CLEAR", data, 0);

    // logs, with LOG_INFO fields placed as the specification gives them
    header_write(header("KMR_REG_IRQ_ENABLE"), field_word("KMR_IRQ_CLASSES", 'hFFF), 0);
    for (int n = 0; n < CLASSES; n++) begin
      for (int index = 0; index < 8; index++) value[index] = $urandom;
      info = value[0][1:0] | (value[1][1:0] << 2) | (value[2][2:0] << 4) | (value[3][1:0] << 7)
          | (value[4][4:0] << 9) | (value[5][11:0] << 14) | (value[6][1:0] << 26)
          | (value[7][0] << 28);
      line = {$urandom, $urandom};
      for (int count = 0; count < 2; count++) begin
        evt_count <= (CLASSES * EVENTS_W)'(1) << (n * EVENTS_W);
        evt_line[n*LINE_W+:LINE_W] <= count == 0 ? line : ~line;
        evt_info[n*INFO_W+:INFO_W] <= count == 0 ? INFO_W'(info) : ~INFO_W'(info);
        idle(1);
        evt_count <= '0;
        idle(2);
        header_read(tb_header_log_status(n), data);
        header_expect($sformatf("LOG_STATUS %0d VALID", n), field_value(data, "KMR_LOG_STATUS_VALID"
                      ), 1);
        header_expect($sformatf("LOG_STATUS %0d OVERFLOW", n), field_value(
                      data, "KMR_LOG_STATUS_OVERFLOW"), count);
        header_expect($sformatf("LOG_STATUS %0d COUNT", n), field_value(data, "KMR_LOG_STATUS_COUNT"
                      ), count + 1);
      end
      header_read(tb_header_log_addr_lo(n), data);
      header_expect($sformatf("LOG_ADDR_LO %0d", n), data, line[31:0]);
      header_read(tb_header_log_addr_hi(n), data);
      header_expect($sformatf("LOG_ADDR_HI %0d", n), field_value(data, "KMR_LOG_ADDR_HI"),
                    line[LINE_W-1:32]);
      header_read(tb_header_log_info(n), data);
      header_expect($sformatf("LOG_INFO %0d SLICE", n), field_value(data, "KMR_LOG_INFO_SLICE"),
                    value[0][1:0]);
      header_expect($sformatf("LOG_INFO %0d CLUSTER", n), field_value(data, "KMR_LOG_INFO_CLUSTER"),
                    value[1][1:0]);
      header_expect($sformatf("LOG_INFO %0d CORE", n), field_value(data, "KMR_LOG_INFO_CORE"),
                    value[2][2:0]);
      header_expect($sformatf("LOG_INFO %0d LINK", n), field_value(data, "KMR_LOG_INFO_LINK"),
                    value[3][1:0]);
      header_expect($sformatf("LOG_INFO %0d WAY", n), field_value(data, "KMR_LOG_INFO_WAY"),
                    value[4][4:0]);
      header_expect($sformatf("LOG_INFO %0d SET", n), field_value(data, "KMR_LOG_INFO_SET"),
                    value[5][11:0]);
      header_expect($sformatf("LOG_INFO %0d DETAIL", n), field_value(data, "KMR_LOG_INFO_DETAIL"),
                    value[6][1:0]);
      header_expect($sformatf("LOG_INFO %0d PORT", n), field_value(data, "KMR_LOG_INFO_PORT"),
                    value[7][0]);
      header_read(header("KMR_REG_IRQ_STATUS"), data);
      header_expect($sformatf("IRQ_STATUS bit of class %0d", n), field_value(data, "KMR_IRQ_CLASSES"
                    ) >> n & 1, 1);
      if (!irq) fail($sformatf("no irq for enabled class %0d", n));
      header_write(tb_header_log_status(n), field_word("KMR_LOG_STATUS_VALID", 1), 0);
      header_read(tb_header_log_status(n), data);
      header_expect($sformatf("LOG_STATUS %0d after clear", n), data, 0);
      header_write(header("KMR_REG_IRQ_STATUS"), field_word("KMR_IRQ_CLASSES", 1 << n), 0);
      header_read(header("KMR_REG_IRQ_STATUS"), data);
      header_expect("IRQ_STATUS after clear", data, 0);
    end
    inputs_by_test = 0;
    $display("header: %0d values of sw/kmr_regs.h checked", header_checks);
  endtask

  initial begin
    string test;
    int seed;
    int transfers;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    transfers = 20000;
    void'($value$plusargs("transfers=%d", transfers));

    model = new();
    event_pct = 2;
    status_pct = 2;
    lookup_pct = 20;
    inject_pct = 1;
    reset_gap = 2000;
    random_resets = 0;
    event_class_only = -1;
    inputs_by_test = 0;
    header_checks = 0;
    cycle = 0;
    previous_rst = 1;
    previous_inject_done = 0;
    reset_seen = 0;
    socket_id = 2'($urandom);
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    evt_count = 0;
    several_pct = 20;
    perf_lookup = 0;
    inject_done = 0;
    sweep_done = 0;
    home_open = 0;
    link_up = 0;
    link_down = 0;
    cleanup_done = 0;
    contain_core = 0;
    contain_link = 0;
    contain_link_timeout = 0;
    contain_link_init = 0;

    for (int address = 0; address < 4096; address += 4) begin
      if (model.mapped(12'(address))) mapped_addresses.push_back(12'(address));
    end
    unmapped_addresses = '{
        12'h00C,
        12'h02C,
        12'h038,
        12'h03C,
        12'h048,
        12'h054,
        12'h05C,
        12'h068,
        12'h06C,
        12'h080,
        12'h0FC,
        12'h1C0,
        12'h1FC,
        12'h200,
        12'h800,
        12'hFFC
    };
    if (mapped_addresses.size() != 21 + 4 * CLASSES) fail("register list");

    rst = 1;
    idle(5);
    rst <= 0;

    // an access in the first cycle after the first reset
    test_reset_values();
    case (test)
      "reset_values": ;
      "access": test_access();
      "timeouts": test_timeouts();
      "events": test_events();
      "irq": test_irq();
      "perf": test_perf();
      "inject": test_inject();
      "reset": test_reset();
      "header": test_header();
      "random": begin
        event_pct  = 3;
        status_pct = 5;
        inject_pct = 2;
        random_traffic(transfers);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    read_all();
    idle(5);

    $display("accesses %0d reads checked %0d PSLVERR %0d refused writes %0d events %0d resets %0d",
             accesses, reads_checked, errors_seen, writes_refused, events_applied, resets_seen);
    $display("irq cycles %0d first-cycle accesses %0d", irq_cycles, first_cycle_accesses);
    if (test == "reset" && first_cycle_accesses == 0)
      fail("no access in a first cycle after reset");
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog");
  end

endmodule
