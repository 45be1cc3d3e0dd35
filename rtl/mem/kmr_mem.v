`include "kmr_defs.vh"

module kmr_mem #(
    parameter INFO_W   = 29,
    parameter EVENTS_W = 6
) (
    input clk,
    input rst,

    // slice requests, slice s at [s*W +: W]
    input [`KMR_SLICES-1:0] s2m_rd_valid,
    output [`KMR_SLICES-1:0] s2m_rd_ready,
    input [`KMR_SLICES*`KMR_TAG_W-1:0] s2m_rd_tag,
    input [`KMR_SLICES*`KMR_LINE_W-1:0] s2m_rd_line,
    input [`KMR_SLICES-1:0] s2m_wr_valid,
    output [`KMR_SLICES-1:0] s2m_wr_ready,
    input [`KMR_SLICES*`KMR_TAG_W-1:0] s2m_wr_tag,
    input [`KMR_SLICES*`KMR_LINE_W-1:0] s2m_wr_line,
    input [`KMR_SLICES*2*`KMR_BEAT_W-1:0] s2m_wr_data,
    input [`KMR_SLICES*2-1:0] s2m_wr_poison,

    // responses to the slices, no ready
    output [`KMR_SLICES-1:0] m2s_rdata_valid,
    output [`KMR_SLICES*`KMR_TAG_W-1:0] m2s_rdata_tag,
    output [`KMR_SLICES-1:0] m2s_rdata_beat,
    output [`KMR_SLICES*`KMR_BEAT_W-1:0] m2s_rdata_data,
    output [`KMR_SLICES-1:0] m2s_rdata_poison,
    output [`KMR_SLICES-1:0] m2s_wresp_valid,
    output [`KMR_SLICES*`KMR_TAG_W-1:0] m2s_wresp_tag,
    output [`KMR_SLICES-1:0] m2s_wresp_err,

    // AXI4 masters, port p at [p*W +: W]
    output [`KMR_AXI_PORTS-1:0] m_axi_awvalid,
    input [`KMR_AXI_PORTS-1:0] m_axi_awready,
    output [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_awid,
    output [`KMR_AXI_PORTS*`KMR_AXI_ADDR_W-1:0] m_axi_awaddr,
    output [`KMR_AXI_PORTS*8-1:0] m_axi_awlen,
    output [`KMR_AXI_PORTS*3-1:0] m_axi_awsize,
    output [`KMR_AXI_PORTS*2-1:0] m_axi_awburst,
    output [`KMR_AXI_PORTS*`KMR_AXI_USER_W-1:0] m_axi_awuser,
    output [`KMR_AXI_PORTS-1:0] m_axi_wvalid,
    input [`KMR_AXI_PORTS-1:0] m_axi_wready,
    output [`KMR_AXI_PORTS*`KMR_AXI_DATA_W-1:0] m_axi_wdata,
    output [`KMR_AXI_PORTS*`KMR_AXI_DATA_W/8-1:0] m_axi_wstrb,
    output [`KMR_AXI_PORTS-1:0] m_axi_wlast,
    output [`KMR_AXI_PORTS*`KMR_AXI_USER_W-1:0] m_axi_wuser,
    input [`KMR_AXI_PORTS-1:0] m_axi_bvalid,
    output [`KMR_AXI_PORTS-1:0] m_axi_bready,
    input [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_bid,
    input [`KMR_AXI_PORTS*2-1:0] m_axi_bresp,
    output [`KMR_AXI_PORTS-1:0] m_axi_arvalid,
    input [`KMR_AXI_PORTS-1:0] m_axi_arready,
    output [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_arid,
    output [`KMR_AXI_PORTS*`KMR_AXI_ADDR_W-1:0] m_axi_araddr,
    output [`KMR_AXI_PORTS*8-1:0] m_axi_arlen,
    output [`KMR_AXI_PORTS*3-1:0] m_axi_arsize,
    output [`KMR_AXI_PORTS*2-1:0] m_axi_arburst,
    input [`KMR_AXI_PORTS-1:0] m_axi_rvalid,
    output [`KMR_AXI_PORTS-1:0] m_axi_rready,
    input [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_rid,
    input [`KMR_AXI_PORTS*`KMR_AXI_DATA_W-1:0] m_axi_rdata,
    input [`KMR_AXI_PORTS*2-1:0] m_axi_rresp,
    input [`KMR_AXI_PORTS-1:0] m_axi_rlast,
    input [`KMR_AXI_PORTS*`KMR_AXI_USER_W-1:0] m_axi_ruser,

    // RAS events of the MEM and POISON classes, counted per cycle
    output [EVENTS_W-1:0] err_mem_count,
    output [`KMR_LINE_W-1:0] err_mem_line,
    output [INFO_W-1:0] err_mem_info,
    output [EVENTS_W-1:0] err_poison_count,
    output [`KMR_LINE_W-1:0] err_poison_line,
    output [INFO_W-1:0] err_poison_info
);

  localparam SLICE_W = `KMR_SLICE_W;
  localparam PORTS = `KMR_AXI_PORTS;
  localparam TAG_W = `KMR_TAG_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam BEAT_W = `KMR_BEAT_W;
  localparam LINE_DATA_W = 2 * BEAT_W;
  localparam ID_W = `KMR_AXI_ID_W;
  localparam ADDR_W = `KMR_AXI_ADDR_W;
  localparam DATA_W = `KMR_AXI_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam USER_W = `KMR_AXI_USER_W;

  // LOG_INFO fields
  localparam INFO_SLICE_LSB = 0;
  localparam INFO_DETAIL_LSB = 26;
  localparam INFO_PORT_BIT = 28;
  localparam [1:0] DETAIL_READ = 2'd0;
  localparam [1:0] DETAIL_WRITE = 2'd1;
  localparam [1:0] DETAIL_MEMORY = 2'd0;

  // event record: line, slice, write, port
  localparam EVENT_W = LINE_W + SLICE_W + 2;

  wire [PORTS-1:0] read_error;
  wire [PORTS-1:0] read_poison;
  wire [PORTS*SLICE_W-1:0] read_slice;
  wire [PORTS*LINE_W-1:0] read_line;
  wire [PORTS-1:0] write_error;
  wire [PORTS*SLICE_W-1:0] write_slice;
  wire [PORTS*LINE_W-1:0] write_line;
  wire [2*PORTS-1:0] mem_event_valid;
  wire [2*PORTS*EVENT_W-1:0] mem_event_data;
  wire [PORTS-1:0] poison_event_valid;
  wire [PORTS*EVENT_W-1:0] poison_event_data;
  wire [EVENT_W-1:0] mem_out;
  wire [EVENT_W-1:0] poison_out;
  wire unused_poison_write;

  // one adapter per port, serving slices p and p + 2
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      localparam LOW = port;
      localparam HIGH = port + 2;
      localparam [0:0] PORT_BIT = port;

      wire [1:0] rdata_valid;
      wire [TAG_W-1:0] rdata_tag;
      wire rdata_beat;
      wire [BEAT_W-1:0] rdata_data;
      wire rdata_poison;
      wire [1:0] wresp_valid;
      wire [TAG_W-1:0] wresp_tag;
      wire wresp_err;
      wire [1:0] rd_ready;
      wire [1:0] wr_ready;

      kmr_mem_port u_port (
          .clk(clk),
          .rst(rst),
          .s_rd_valid({s2m_rd_valid[HIGH], s2m_rd_valid[LOW]}),
          .s_rd_ready(rd_ready),
          .s_rd_tag({s2m_rd_tag[HIGH*TAG_W+:TAG_W], s2m_rd_tag[LOW*TAG_W+:TAG_W]}),
          .s_rd_line({s2m_rd_line[HIGH*LINE_W+:LINE_W], s2m_rd_line[LOW*LINE_W+:LINE_W]}),
          .s_wr_valid({s2m_wr_valid[HIGH], s2m_wr_valid[LOW]}),
          .s_wr_ready(wr_ready),
          .s_wr_tag({s2m_wr_tag[HIGH*TAG_W+:TAG_W], s2m_wr_tag[LOW*TAG_W+:TAG_W]}),
          .s_wr_line({s2m_wr_line[HIGH*LINE_W+:LINE_W], s2m_wr_line[LOW*LINE_W+:LINE_W]}),
          .s_wr_data({
            s2m_wr_data[HIGH*LINE_DATA_W+:LINE_DATA_W], s2m_wr_data[LOW*LINE_DATA_W+:LINE_DATA_W]
          }),
          .s_wr_poison({s2m_wr_poison[HIGH*2+:2], s2m_wr_poison[LOW*2+:2]}),
          .m_rdata_valid(rdata_valid),
          .m_rdata_tag(rdata_tag),
          .m_rdata_beat(rdata_beat),
          .m_rdata_data(rdata_data),
          .m_rdata_poison(rdata_poison),
          .m_wresp_valid(wresp_valid),
          .m_wresp_tag(wresp_tag),
          .m_wresp_err(wresp_err),
          .m_axi_awvalid(m_axi_awvalid[port]),
          .m_axi_awready(m_axi_awready[port]),
          .m_axi_awid(m_axi_awid[port*ID_W+:ID_W]),
          .m_axi_awaddr(m_axi_awaddr[port*ADDR_W+:ADDR_W]),
          .m_axi_awlen(m_axi_awlen[port*8+:8]),
          .m_axi_awsize(m_axi_awsize[port*3+:3]),
          .m_axi_awburst(m_axi_awburst[port*2+:2]),
          .m_axi_awuser(m_axi_awuser[port*USER_W+:USER_W]),
          .m_axi_wvalid(m_axi_wvalid[port]),
          .m_axi_wready(m_axi_wready[port]),
          .m_axi_wdata(m_axi_wdata[port*DATA_W+:DATA_W]),
          .m_axi_wstrb(m_axi_wstrb[port*STRB_W+:STRB_W]),
          .m_axi_wlast(m_axi_wlast[port]),
          .m_axi_wuser(m_axi_wuser[port*USER_W+:USER_W]),
          .m_axi_bvalid(m_axi_bvalid[port]),
          .m_axi_bready(m_axi_bready[port]),
          .m_axi_bid(m_axi_bid[port*ID_W+:ID_W]),
          .m_axi_bresp(m_axi_bresp[port*2+:2]),
          .m_axi_arvalid(m_axi_arvalid[port]),
          .m_axi_arready(m_axi_arready[port]),
          .m_axi_arid(m_axi_arid[port*ID_W+:ID_W]),
          .m_axi_araddr(m_axi_araddr[port*ADDR_W+:ADDR_W]),
          .m_axi_arlen(m_axi_arlen[port*8+:8]),
          .m_axi_arsize(m_axi_arsize[port*3+:3]),
          .m_axi_arburst(m_axi_arburst[port*2+:2]),
          .m_axi_rvalid(m_axi_rvalid[port]),
          .m_axi_rready(m_axi_rready[port]),
          .m_axi_rid(m_axi_rid[port*ID_W+:ID_W]),
          .m_axi_rdata(m_axi_rdata[port*DATA_W+:DATA_W]),
          .m_axi_rresp(m_axi_rresp[port*2+:2]),
          .m_axi_rlast(m_axi_rlast[port]),
          .m_axi_ruser(m_axi_ruser[port*USER_W+:USER_W]),
          .m_read_error(read_error[port]),
          .m_read_poison(read_poison[port]),
          .m_read_slice(read_slice[port*SLICE_W+:SLICE_W]),
          .m_read_line(read_line[port*LINE_W+:LINE_W]),
          .m_write_error(write_error[port]),
          .m_write_slice(write_slice[port*SLICE_W+:SLICE_W]),
          .m_write_line(write_line[port*LINE_W+:LINE_W])
      );

      // back to the flat slice vectors
      assign s2m_rd_ready[LOW] = rd_ready[0];
      assign s2m_rd_ready[HIGH] = rd_ready[1];
      assign s2m_wr_ready[LOW] = wr_ready[0];
      assign s2m_wr_ready[HIGH] = wr_ready[1];

      assign m2s_rdata_valid[LOW] = rdata_valid[0];
      assign m2s_rdata_valid[HIGH] = rdata_valid[1];
      assign m2s_rdata_tag[LOW*TAG_W+:TAG_W] = rdata_tag;
      assign m2s_rdata_tag[HIGH*TAG_W+:TAG_W] = rdata_tag;
      assign m2s_rdata_beat[LOW] = rdata_beat;
      assign m2s_rdata_beat[HIGH] = rdata_beat;
      assign m2s_rdata_data[LOW*BEAT_W+:BEAT_W] = rdata_data;
      assign m2s_rdata_data[HIGH*BEAT_W+:BEAT_W] = rdata_data;
      assign m2s_rdata_poison[LOW] = rdata_poison;
      assign m2s_rdata_poison[HIGH] = rdata_poison;

      assign m2s_wresp_valid[LOW] = wresp_valid[0];
      assign m2s_wresp_valid[HIGH] = wresp_valid[1];
      assign m2s_wresp_tag[LOW*TAG_W+:TAG_W] = wresp_tag;
      assign m2s_wresp_tag[HIGH*TAG_W+:TAG_W] = wresp_tag;
      assign m2s_wresp_err[LOW] = wresp_err;
      assign m2s_wresp_err[HIGH] = wresp_err;

      // event sources
      assign mem_event_valid[2*port] = read_error[port];
      assign mem_event_data[2*port*EVENT_W+:EVENT_W] = {
        read_line[port*LINE_W+:LINE_W], read_slice[port*SLICE_W+:SLICE_W], 1'b0, PORT_BIT
      };
      assign mem_event_valid[2*port+1] = write_error[port];
      assign mem_event_data[(2*port+1)*EVENT_W+:EVENT_W] = {
        write_line[port*LINE_W+:LINE_W], write_slice[port*SLICE_W+:SLICE_W], 1'b1, PORT_BIT
      };
      assign poison_event_valid[port] = read_poison[port];
      assign poison_event_data[port*EVENT_W+:EVENT_W] = {
        read_line[port*LINE_W+:LINE_W], read_slice[port*SLICE_W+:SLICE_W], 1'b0, PORT_BIT
      };
    end
  endgenerate

  // events of one class counted together
  kmr_mem_events #(
      .SOURCES(2 * PORTS),
      .WIDTH  (EVENT_W),
      .COUNT_W(EVENTS_W)
  ) u_mem_events (
      .clk(clk),
      .rst(rst),
      .s_valid(mem_event_valid),
      .s_data(mem_event_data),
      .m_count(err_mem_count),
      .m_data(mem_out)
  );

  kmr_mem_events #(
      .SOURCES(PORTS),
      .WIDTH  (EVENT_W),
      .COUNT_W(EVENTS_W)
  ) u_poison_events (
      .clk(clk),
      .rst(rst),
      .s_valid(poison_event_valid),
      .s_data(poison_event_data),
      .m_count(err_poison_count),
      .m_data(poison_out)
  );

  function [INFO_W-1:0] event_info;
    input [SLICE_W-1:0] slice;
    input [1:0] detail;
    input port_bit;
    begin
      event_info = {INFO_W{1'b0}};
      event_info[INFO_SLICE_LSB+:SLICE_W] = slice;
      event_info[INFO_DETAIL_LSB+:2] = detail;
      event_info[INFO_PORT_BIT] = port_bit;
    end
  endfunction

  assign err_mem_line = mem_out[EVENT_W-1-:LINE_W];
  assign err_mem_info = event_info(
      mem_out[2+:SLICE_W], mem_out[1] ? DETAIL_WRITE : DETAIL_READ, mem_out[0]
  );
  assign err_poison_line = poison_out[EVENT_W-1-:LINE_W];
  assign err_poison_info = event_info(poison_out[2+:SLICE_W], DETAIL_MEMORY, poison_out[0]);
  assign unused_poison_write = poison_out[1];

endmodule
