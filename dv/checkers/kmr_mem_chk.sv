`include "kmr_defs.vh"

module kmr_mem_chk #(
    parameter int INFO_W = 29,
    parameter int EVENTS_W = 6
) (
    input logic clk,
    input logic rst,
    input logic [`KMR_SLICES-1:0] s2m_rd_valid,
    input logic [`KMR_SLICES-1:0] s2m_rd_ready,
    input logic [`KMR_SLICES-1:0] s2m_wr_valid,
    input logic [`KMR_SLICES-1:0] s2m_wr_ready,
    input logic [`KMR_SLICES-1:0] m2s_rdata_valid,
    input logic [`KMR_SLICES*`KMR_TAG_W-1:0] m2s_rdata_tag,
    input logic [`KMR_SLICES-1:0] m2s_wresp_valid,
    input logic [`KMR_SLICES*`KMR_TAG_W-1:0] m2s_wresp_tag,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_awvalid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_awready,
    input logic [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_awid,
    input logic [`KMR_AXI_PORTS*`KMR_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [`KMR_AXI_PORTS*8-1:0] m_axi_awlen,
    input logic [`KMR_AXI_PORTS*3-1:0] m_axi_awsize,
    input logic [`KMR_AXI_PORTS*2-1:0] m_axi_awburst,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_awuser,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_wvalid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_wready,
    input logic [`KMR_AXI_PORTS*`KMR_AXI_DATA_W-1:0] m_axi_wdata,
    input logic [`KMR_AXI_PORTS*`KMR_AXI_DATA_W/8-1:0] m_axi_wstrb,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_wlast,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_wuser,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_bvalid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_bready,
    input logic [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_bid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_arvalid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_arready,
    input logic [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_arid,
    input logic [`KMR_AXI_PORTS*`KMR_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [`KMR_AXI_PORTS*8-1:0] m_axi_arlen,
    input logic [`KMR_AXI_PORTS*3-1:0] m_axi_arsize,
    input logic [`KMR_AXI_PORTS*2-1:0] m_axi_arburst,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_rvalid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_rready,
    input logic [`KMR_AXI_PORTS*`KMR_AXI_ID_W-1:0] m_axi_rid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_rlast,
    input logic [EVENTS_W-1:0] err_mem_count,
    input logic [EVENTS_W-1:0] err_poison_count
);

  localparam int SLICES = `KMR_SLICES;
  localparam int PORTS = `KMR_AXI_PORTS;
  localparam int TAG_W = `KMR_TAG_W;
  localparam int ID_W = `KMR_AXI_ID_W;
  localparam int ADDR_W = `KMR_AXI_ADDR_W;
  localparam int DATA_W = `KMR_AXI_DATA_W;
  localparam int STRB_W = DATA_W / 8;
  localparam int IDS = 1 << ID_W;

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> s2m_rd_ready == 0 && s2m_wr_ready == 0
      && m2s_rdata_valid == 0 && m2s_wresp_valid == 0 && m_axi_awvalid == 0 && m_axi_wvalid == 0
      && m_axi_arvalid == 0 && m_axi_rready == 0 && m_axi_bready == 0 && err_mem_count == 0
      && err_poison_count == 0);

  // responses always sink out of reset, from its first cycle on
  a_responses_sink :
  assert property (@(posedge clk) !rst |-> m_axi_rready == '1 && m_axi_bready == '1);

  // slice side
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_rdata_to_own_slice :
    assert property (@(posedge clk) disable iff (rst)
        m2s_rdata_valid[slice] |-> m2s_rdata_tag[slice*TAG_W+TAG_W-1-:2] == slice);
    a_wresp_to_own_slice :
    assert property (@(posedge clk) disable iff (rst)
        m2s_wresp_valid[slice] |-> m2s_wresp_tag[slice*TAG_W+TAG_W-1-:2] == slice);
  end

  // AXI rules per port
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic read_open[IDS];
    logic write_open[IDS];
    logic read_second[IDS];
    logic w_second;
    int bursts_ahead;

    a_ar_held :
    assert property (@(posedge clk) disable iff (rst) m_axi_arvalid[port] && !m_axi_arready[port]
        |=> m_axi_arvalid[port] && $stable(
        m_axi_arid[port*ID_W+:ID_W]
    ) && $stable(
        m_axi_araddr[port*ADDR_W+:ADDR_W]
    ));
    a_aw_held :
    assert property (@(posedge clk) disable iff (rst) m_axi_awvalid[port] && !m_axi_awready[port]
        |=> m_axi_awvalid[port] && $stable(
        m_axi_awid[port*ID_W+:ID_W]
    ) && $stable(
        m_axi_awaddr[port*ADDR_W+:ADDR_W]
    ) && $stable(
        m_axi_awuser[port]
    ));
    a_w_held :
    assert property (@(posedge clk) disable iff (rst) m_axi_wvalid[port] && !m_axi_wready[port]
        |=> m_axi_wvalid[port] && $stable(
        m_axi_wdata[port*DATA_W+:DATA_W]
    ) && $stable(
        m_axi_wlast[port]
    ) && $stable(
        m_axi_wuser[port]
    ));

    a_ar_burst :
    assert property (@(posedge clk) disable iff (rst) m_axi_arvalid[port] |->
        m_axi_arlen[port*8+:8] == 8'd1 && m_axi_arsize[port*3+:3] == 3'd5
        && m_axi_arburst[port*2+:2] == 2'b01 && m_axi_araddr[port*ADDR_W+:6] == 0);
    a_aw_burst :
    assert property (@(posedge clk) disable iff (rst) m_axi_awvalid[port] |->
        m_axi_awlen[port*8+:8] == 8'd1 && m_axi_awsize[port*3+:3] == 3'd5
        && m_axi_awburst[port*2+:2] == 2'b01 && m_axi_awaddr[port*ADDR_W+:6] == 0);
    a_w_strobe :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_wvalid[port] |-> m_axi_wstrb[port*STRB_W+:STRB_W] == '1);

    // port p carries the slices whose bit 0 is p
    a_ar_port :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_arvalid[port] |-> m_axi_arid[port*ID_W+6] == port[0]);
    a_aw_port :
    assert property (@(posedge clk) disable iff (rst)
        m_axi_awvalid[port] |-> m_axi_awid[port*ID_W+6] == port[0]);

    // W beats pair into bursts, and W runs at most one burst ahead of AW
    a_w_last :
    assert property (@(posedge clk) disable iff (rst) m_axi_wvalid[port] |-> m_axi_wlast[port] == w_second);
    a_w_not_far_ahead :
    assert property (@(posedge clk) disable iff (rst) bursts_ahead <= 1);

    always @(posedge clk) begin
      logic [ID_W-1:0] id;
      if (rst) begin
        for (int index = 0; index < IDS; index++) begin
          read_open[index]   <= 0;
          write_open[index]  <= 0;
          read_second[index] <= 0;
        end
        w_second <= 0;
        bursts_ahead <= 0;
      end else begin
        int ahead;
        ahead = bursts_ahead;

        // at most one read and one write outstanding per ID
        if (m_axi_arvalid[port] && m_axi_arready[port]) begin
          id = m_axi_arid[port*ID_W+:ID_W];
          assert (!read_open[id])
          else $error("kmr_mem_chk: port %0d second read on ID %h", port, id);
          read_open[id] <= 1;
        end
        if (m_axi_awvalid[port] && m_axi_awready[port]) begin
          id = m_axi_awid[port*ID_W+:ID_W];
          assert (!write_open[id])
          else $error("kmr_mem_chk: port %0d second write on ID %h", port, id);
          write_open[id] <= 1;
          ahead--;
        end
        if (m_axi_wvalid[port] && m_axi_wready[port]) begin
          if (!w_second) ahead++;
          w_second <= !w_second;
        end
        bursts_ahead <= ahead;

        // memory answers only what was asked, beats of a burst in order
        if (m_axi_rvalid[port] && m_axi_rready[port]) begin
          id = m_axi_rid[port*ID_W+:ID_W];
          assert (read_open[id])
          else $error("kmr_mem_chk: port %0d read data for idle ID %h", port, id);
          assert (m_axi_rlast[port] == read_second[id])
          else
            $error(
                "kmr_mem_chk: port %0d RLAST %b out of place on ID %h", port, m_axi_rlast[port], id
            );
          read_second[id] <= !read_second[id];
          if (read_second[id]) read_open[id] <= 0;
        end
        if (m_axi_bvalid[port] && m_axi_bready[port]) begin
          id = m_axi_bid[port*ID_W+:ID_W];
          assert (write_open[id])
          else $error("kmr_mem_chk: port %0d write response for idle ID %h", port, id);
          write_open[id] <= 0;
        end
      end
    end
  end

endmodule

bind kmr_mem kmr_mem_chk #(
    .INFO_W  (INFO_W),
    .EVENTS_W(EVENTS_W)
) u_kmr_mem_chk (
    .clk(clk),
    .rst(rst),
    .s2m_rd_valid(s2m_rd_valid),
    .s2m_rd_ready(s2m_rd_ready),
    .s2m_wr_valid(s2m_wr_valid),
    .s2m_wr_ready(s2m_wr_ready),
    .m2s_rdata_valid(m2s_rdata_valid),
    .m2s_rdata_tag(m2s_rdata_tag),
    .m2s_wresp_valid(m2s_wresp_valid),
    .m2s_wresp_tag(m2s_wresp_tag),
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
    .m_axi_rlast(m_axi_rlast),
    .err_mem_count(err_mem_count),
    .err_poison_count(err_poison_count)
);
