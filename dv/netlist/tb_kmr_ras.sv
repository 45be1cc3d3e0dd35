`timescale 1ns / 1ps

`include "kmr_defs.vh"

module tb_kmr_ras;

  localparam int INFO_W = 29;
  localparam int EVENTS_W = 6;
  localparam int CLASSES = `KMR_ERR_CLASSES;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 32;

  logic clk = 1'b0;
  logic rst = 1'b1;
  int cycle = 0;
  int errors = 0;

  // straps and control inputs are known, payload inputs stay x
  logic [`KMR_SOCKET_W-1:0] socket_id = 2'd1;
  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic s_apb_pwrite;
  logic [`KMR_APB_ADDR_W-1:0] s_apb_paddr;
  logic [`KMR_APB_DATA_W-1:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic [CLASSES*EVENTS_W-1:0] evt_count = '0;
  logic [CLASSES*`KMR_LINE_W-1:0] evt_line;
  logic [CLASSES*INFO_W-1:0] evt_info;
  logic sweep_done = 1'b0;
  logic home_open = 1'b0;
  logic [`KMR_LINKS-1:0] link_up = '0;
  logic [`KMR_LINKS-1:0] link_down = '0;
  logic [`KMR_LINKS-1:0] cleanup_done = '0;
  logic [`KMR_CLUSTERS*`KMR_CORES-1:0] contain_core_set = '0;
  logic [`KMR_LINKS-1:0] contain_link = '0;
  logic [`KMR_LINKS-1:0] contain_link_timeout = '0;
  logic [`KMR_LINKS-1:0] contain_link_init = '0;
  logic [`KMR_SLICES*`KMR_CLUSTERS-1:0] perf_lookup = '0;
  logic inject_done = 1'b0;

  wire s_apb_pready;
  wire [`KMR_APB_DATA_W-1:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire irq;
  wire [`KMR_CLUSTERS*`KMR_CORES-1:0] contain_core_mask;
  wire [23:0] cfg_timeout_core;
  wire [23:0] cfg_timeout_snoop;
  wire [23:0] cfg_timeout_req;
  wire [15:0] cfg_replay_timeout;
  wire [15:0] cfg_retrain_timeout;
  wire [23:0] cfg_scrub_interval;
  wire [15:0] cfg_hold;
  wire [`KMR_LINKS-1:0] cfg_link_enable;
  wire cfg_inject_arm;
  wire cfg_inject_target;
  wire cfg_inject_double;
  wire [`KMR_SLICE_W-1:0] cfg_inject_slice;
  wire [`KMR_CLUSTER_W-1:0] cfg_inject_cluster;
  wire [5:0] cfg_inject_bit;

  kmr_ras u_dut (
      .clk(clk),
      .rst(rst),
      .socket_id(socket_id),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .evt_count(evt_count),
      .evt_line(evt_line),
      .evt_info(evt_info),
      .sweep_done(sweep_done),
      .home_open(home_open),
      .link_up(link_up),
      .link_down(link_down),
      .cleanup_done(cleanup_done),
      .contain_core_set(contain_core_set),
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

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic check(input string name, input logic [63:0] value, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        $display("FAIL cycle %0d: %s[%0d] is %b", cycle, name, i, value[i]);
        errors++;
      end
    end
  endtask

  // every output but the read data, which the requester reads only with s_apb_pready
  task automatic check_control();
    check("s_apb_pready", s_apb_pready, 1);
    check("s_apb_pslverr", s_apb_pslverr, 1);
    check("irq", irq, 1);
    check("contain_core_mask", contain_core_mask, `KMR_CLUSTERS * `KMR_CORES);
    check("cfg_timeout_core", cfg_timeout_core, 24);
    check("cfg_timeout_snoop", cfg_timeout_snoop, 24);
    check("cfg_timeout_req", cfg_timeout_req, 24);
    check("cfg_replay_timeout", cfg_replay_timeout, 16);
    check("cfg_retrain_timeout", cfg_retrain_timeout, 16);
    check("cfg_scrub_interval", cfg_scrub_interval, 24);
    check("cfg_hold", cfg_hold, 16);
    check("cfg_link_enable", cfg_link_enable, `KMR_LINKS);
    check("cfg_inject_arm", cfg_inject_arm, 1);
    check("cfg_inject_target", cfg_inject_target, 1);
    check("cfg_inject_double", cfg_inject_double, 1);
    check("cfg_inject_slice", cfg_inject_slice, `KMR_SLICE_W);
    check("cfg_inject_cluster", cfg_inject_cluster, `KMR_CLUSTER_W);
    check("cfg_inject_bit", cfg_inject_bit, 6);
  endtask

  // check from the last reset cycle on, sampled ahead of each rising edge
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_control();
    rst = 1'b0;

    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_control();
    end

    if ($isunknown(s_apb_prdata)) begin
      $display("note: s_apb_prdata is %b", s_apb_prdata);
    end
    if (errors == 0) begin
      $display("PASS kmr_ras: every control output known from the last reset cycle for %0d cycles",
               RUN_CYCLES);
    end else begin
      $display("FAIL kmr_ras: %0d unknown control output bits", errors);
    end
    $finish;
  end

endmodule
