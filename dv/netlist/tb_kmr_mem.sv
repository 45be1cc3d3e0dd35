`timescale 1ns / 1ps

`include "kmr_defs.vh"

module tb_kmr_mem;

  localparam int INFO_W = 29;
  localparam int EVENTS_W = 6;
  localparam int SLICES = `KMR_SLICES;
  localparam int PORTS = `KMR_AXI_PORTS;
  localparam int TAG_W = `KMR_TAG_W;
  localparam int LINE_W = `KMR_LINE_W;
  localparam int BEAT_W = `KMR_BEAT_W;
  localparam int ID_W = `KMR_AXI_ID_W;
  localparam int ADDR_W = `KMR_AXI_ADDR_W;
  localparam int DATA_W = `KMR_AXI_DATA_W;
  localparam int USER_W = `KMR_AXI_USER_W;
  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 32;

  logic clk = 1'b0;
  logic rst = 1'b1;
  int cycle = 0;
  int errors = 0;

  // valid and ready inputs are held low, payload inputs stay x
  logic [SLICES-1:0] s2m_rd_valid = '0;
  logic [SLICES*TAG_W-1:0] s2m_rd_tag;
  logic [SLICES*LINE_W-1:0] s2m_rd_line;
  logic [SLICES-1:0] s2m_wr_valid = '0;
  logic [SLICES*TAG_W-1:0] s2m_wr_tag;
  logic [SLICES*LINE_W-1:0] s2m_wr_line;
  logic [SLICES*2*BEAT_W-1:0] s2m_wr_data;
  logic [SLICES*2-1:0] s2m_wr_poison;
  logic [PORTS-1:0] m_axi_awready = '0;
  logic [PORTS-1:0] m_axi_wready = '0;
  logic [PORTS-1:0] m_axi_bvalid = '0;
  logic [PORTS*ID_W-1:0] m_axi_bid;
  logic [PORTS*2-1:0] m_axi_bresp;
  logic [PORTS-1:0] m_axi_arready = '0;
  logic [PORTS-1:0] m_axi_rvalid = '0;
  logic [PORTS*ID_W-1:0] m_axi_rid;
  logic [PORTS*DATA_W-1:0] m_axi_rdata;
  logic [PORTS*2-1:0] m_axi_rresp;
  logic [PORTS-1:0] m_axi_rlast;
  logic [PORTS*USER_W-1:0] m_axi_ruser;

  wire [SLICES-1:0] s2m_rd_ready;
  wire [SLICES-1:0] s2m_wr_ready;
  wire [SLICES-1:0] m2s_rdata_valid;
  wire [SLICES*TAG_W-1:0] m2s_rdata_tag;
  wire [SLICES-1:0] m2s_rdata_beat;
  wire [SLICES*BEAT_W-1:0] m2s_rdata_data;
  wire [SLICES-1:0] m2s_rdata_poison;
  wire [SLICES-1:0] m2s_wresp_valid;
  wire [SLICES*TAG_W-1:0] m2s_wresp_tag;
  wire [SLICES-1:0] m2s_wresp_err;
  wire [PORTS-1:0] m_axi_awvalid;
  wire [PORTS*ID_W-1:0] m_axi_awid;
  wire [PORTS*ADDR_W-1:0] m_axi_awaddr;
  wire [PORTS*8-1:0] m_axi_awlen;
  wire [PORTS*3-1:0] m_axi_awsize;
  wire [PORTS*2-1:0] m_axi_awburst;
  wire [PORTS*USER_W-1:0] m_axi_awuser;
  wire [PORTS-1:0] m_axi_wvalid;
  wire [PORTS*DATA_W-1:0] m_axi_wdata;
  wire [PORTS*DATA_W/8-1:0] m_axi_wstrb;
  wire [PORTS-1:0] m_axi_wlast;
  wire [PORTS*USER_W-1:0] m_axi_wuser;
  wire [PORTS-1:0] m_axi_bready;
  wire [PORTS-1:0] m_axi_arvalid;
  wire [PORTS*ID_W-1:0] m_axi_arid;
  wire [PORTS*ADDR_W-1:0] m_axi_araddr;
  wire [PORTS*8-1:0] m_axi_arlen;
  wire [PORTS*3-1:0] m_axi_arsize;
  wire [PORTS*2-1:0] m_axi_arburst;
  wire [PORTS-1:0] m_axi_rready;
  wire [EVENTS_W-1:0] err_mem_count;
  wire [LINE_W-1:0] err_mem_line;
  wire [INFO_W-1:0] err_mem_info;
  wire [EVENTS_W-1:0] err_poison_count;
  wire [LINE_W-1:0] err_poison_line;
  wire [INFO_W-1:0] err_poison_info;

  kmr_mem u_dut (
      .clk(clk),
      .rst(rst),
      .s2m_rd_valid(s2m_rd_valid),
      .s2m_rd_ready(s2m_rd_ready),
      .s2m_rd_tag(s2m_rd_tag),
      .s2m_rd_line(s2m_rd_line),
      .s2m_wr_valid(s2m_wr_valid),
      .s2m_wr_ready(s2m_wr_ready),
      .s2m_wr_tag(s2m_wr_tag),
      .s2m_wr_line(s2m_wr_line),
      .s2m_wr_data(s2m_wr_data),
      .s2m_wr_poison(s2m_wr_poison),
      .m2s_rdata_valid(m2s_rdata_valid),
      .m2s_rdata_tag(m2s_rdata_tag),
      .m2s_rdata_beat(m2s_rdata_beat),
      .m2s_rdata_data(m2s_rdata_data),
      .m2s_rdata_poison(m2s_rdata_poison),
      .m2s_wresp_valid(m2s_wresp_valid),
      .m2s_wresp_tag(m2s_wresp_tag),
      .m2s_wresp_err(m2s_wresp_err),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awuser(m_axi_awuser),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wuser(m_axi_wuser),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_ruser(m_axi_ruser),
      .err_mem_count(err_mem_count),
      .err_mem_line(err_mem_line),
      .err_mem_info(err_mem_info),
      .err_poison_count(err_poison_count),
      .err_poison_line(err_poison_line),
      .err_poison_info(err_poison_info)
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

  // valids, readies and event counts; tags, lines, data, AXI fields and event details are payload
  task automatic check_control();
    check("s2m_rd_ready", s2m_rd_ready, SLICES);
    check("s2m_wr_ready", s2m_wr_ready, SLICES);
    check("m2s_rdata_valid", m2s_rdata_valid, SLICES);
    check("m2s_wresp_valid", m2s_wresp_valid, SLICES);
    check("m_axi_awvalid", m_axi_awvalid, PORTS);
    check("m_axi_wvalid", m_axi_wvalid, PORTS);
    check("m_axi_bready", m_axi_bready, PORTS);
    check("m_axi_arvalid", m_axi_arvalid, PORTS);
    check("m_axi_rready", m_axi_rready, PORTS);
    check("err_mem_count", err_mem_count, EVENTS_W);
    check("err_poison_count", err_poison_count, EVENTS_W);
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

    if (errors == 0) begin
      $display("PASS kmr_mem: every control output known from the last reset cycle for %0d cycles",
               RUN_CYCLES);
    end else begin
      $display("FAIL kmr_mem: %0d unknown control output bits", errors);
    end
    $finish;
  end

endmodule
