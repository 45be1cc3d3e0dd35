`include "kmr_defs.vh"

module kmr_top_chk (
    input logic clk,
    input logic rst,

    // cluster ports
    input logic [`KMR_CLUSTERS-1:0] s_cl_req_credit,
    input logic [`KMR_CLUSTERS-1:0] s_cl_rsp_credit,
    input logic [`KMR_CLUSTERS-1:0] s_cl_dat_credit,
    input logic [`KMR_CLUSTERS-1:0] m_cl_snp_valid,
    input logic [`KMR_CLUSTERS-1:0] m_cl_rsp_valid,
    input logic [`KMR_CLUSTERS-1:0] m_cl_dat_valid,

    // links
    input logic [`KMR_LINKS-1:0] s_phy_ready,
    input logic [`KMR_LINKS-1:0] m_phy_tx_valid,
    input logic [`KMR_LINKS-1:0] m_phy_retrain_req,
    input logic [`KMR_LINKS-1:0] layer_up,
    input logic [`KMR_LINKS-1:0] layer_down,
    input logic [`KMR_LINKS-1:0] cfg_link_enable,
    input logic [`KMR_LINKS-1:0] contained_by_init,
    input logic [`KMR_LINKS-1:0] link_contain,

    // memory
    input logic [`KMR_AXI_PORTS-1:0] m_axi_awvalid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_wvalid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_arvalid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_bready,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_rready,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_bvalid,
    input logic [`KMR_AXI_PORTS-1:0] m_axi_rvalid,
    input logic [`KMR_SLICES-1:0] mem_rdata_valid,
    input logic [`KMR_SLICES-1:0] mem_wresp_valid,

    // registers
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic irq,

    input logic sweep_done
);

  localparam int SWEEP_LIMIT = 4096;
  localparam int INIT_LIMIT = `KMR_LINK_INIT_TIMEOUT;

  // every port is idle in reset
  a_no_credit_in_reset :
  assert property (@(posedge clk) rst |->
      s_cl_req_credit == '0 && s_cl_rsp_credit == '0 && s_cl_dat_credit == '0);
  a_no_cluster_valid_in_reset :
  assert property (@(posedge clk) rst |->
      m_cl_snp_valid == '0 && m_cl_rsp_valid == '0 && m_cl_dat_valid == '0);
  a_no_flit_in_reset :
  assert property (@(posedge clk) rst |-> m_phy_tx_valid == '0 && m_phy_retrain_req == '0);
  a_no_axi_in_reset :
  assert property (@(posedge clk) rst |->
      m_axi_awvalid == '0 && m_axi_wvalid == '0 && m_axi_arvalid == '0
      && m_axi_bready == '0 && m_axi_rready == '0);
  a_apb_held_in_reset :
  assert property (@(posedge clk) rst |-> !s_apb_pready && !s_apb_pslverr && !irq);
  a_not_initialized_in_reset :
  assert property (@(posedge clk) rst |-> !sweep_done);

  // the registers answer and memory responses sink from the first cycle after reset
  a_apb_ready_after_reset :
  assert property (@(posedge clk) !rst |-> s_apb_pready);
  a_axi_ready_after_reset :
  assert property (@(posedge clk) !rst |-> m_axi_bready == '1 && m_axi_rready == '1);

  // Transfers, credits, flits and responses that arrive in reset are not taken. Whatever a port passes
  // on, or logs as an error, follows an input of that port out of reset.
  logic [`KMR_LINKS-1:0] phy_ready_seen;
  logic [`KMR_AXI_PORTS-1:0] read_beat_seen;
  logic [`KMR_AXI_PORTS-1:0] write_response_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      phy_ready_seen <= '0;
      read_beat_seen <= '0;
      write_response_seen <= '0;
    end else begin
      phy_ready_seen <= phy_ready_seen | s_phy_ready;
      read_beat_seen <= read_beat_seen | (m_axi_rvalid & m_axi_rready);
      write_response_seen <= write_response_seen | (m_axi_bvalid & m_axi_bready);
    end
  end

  for (genvar link = 0; link < `KMR_LINKS; link++) begin : g_phy
    a_first_flit_after_ready :
    assert property (@(posedge clk) disable iff (rst) m_phy_tx_valid[link] |-> phy_ready_seen[link]);
  end

  a_axi_reset_response_dropped :
  assert property (@(posedge clk) disable iff (rst)
      (mem_rdata_valid == 0 || read_beat_seen != 0)
      && (mem_wresp_valid == 0 || write_response_seen != 0));

  // nothing passes a cluster port or memory before the sweep ends
  a_no_credit_before_sweep :
  assert property (@(posedge clk) !sweep_done |->
      s_cl_req_credit == '0 && s_cl_rsp_credit == '0 && s_cl_dat_credit == '0);
  a_no_cluster_valid_before_sweep :
  assert property (@(posedge clk) !sweep_done |->
      m_cl_snp_valid == '0 && m_cl_rsp_valid == '0 && m_cl_dat_valid == '0);
  a_no_axi_before_sweep :
  assert property (@(posedge clk) !sweep_done |->
      m_axi_awvalid == '0 && m_axi_wvalid == '0 && m_axi_arvalid == '0);

  // the sweep ends within its limit and stays ended until reset
  int unsigned since_reset;
  int unsigned since_sweep;
  logic [`KMR_LINKS-1:0] ever_up;

  always_ff @(posedge clk) begin
    if (rst) begin
      since_reset <= 0;
      since_sweep <= 0;
      ever_up <= '0;
    end else begin
      if (since_reset <= SWEEP_LIMIT) since_reset <= since_reset + 1;
      if (sweep_done && since_sweep <= INIT_LIMIT + 4) since_sweep <= since_sweep + 1;
      ever_up <= ever_up | layer_up;
    end
  end

  a_sweep_in_time :
  assert property (@(posedge clk) disable iff (rst) since_reset >= SWEEP_LIMIT |-> sweep_done);
  a_sweep_stays :
  assert property (@(posedge clk) disable iff (rst) sweep_done |=> sweep_done);

  // a link that is neither up nor down at the initialization limit is contained and goes down
  a_init_limit :
  assert property (@(posedge clk) disable iff (rst)
      since_sweep == INIT_LIMIT + 4 |-> (ever_up | layer_down | ~cfg_link_enable) == '1);
  a_by_init_only_late :
  assert property (@(posedge clk) disable iff (rst)
      contained_by_init != '0 |-> since_sweep >= INIT_LIMIT);
  a_by_init_never_up :
  assert property (@(posedge clk) disable iff (rst) (contained_by_init & ever_up) == '0);
  a_contain_held :
  assert property (@(posedge clk) disable iff (rst) ($past(link_contain) & ~link_contain) == '0);

endmodule

bind kmr_top kmr_top_chk u_kmr_top_chk (
    .clk(clk),
    .rst(rst),
    .s_cl_req_credit(s_cl_req_credit),
    .s_cl_rsp_credit(s_cl_rsp_credit),
    .s_cl_dat_credit(s_cl_dat_credit),
    .m_cl_snp_valid(m_cl_snp_valid),
    .m_cl_rsp_valid(m_cl_rsp_valid),
    .m_cl_dat_valid(m_cl_dat_valid),
    .s_phy_ready(s_phy_ready),
    .m_phy_tx_valid(m_phy_tx_valid),
    .m_phy_retrain_req(m_phy_retrain_req),
    .layer_up(layer_up),
    .layer_down(layer_down),
    .cfg_link_enable(cfg_link_enable),
    .contained_by_init(contained_by_init),
    .link_contain(link_contain),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_rready(m_axi_rready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_rvalid(m_axi_rvalid),
    .mem_rdata_valid(mem_rdata_valid),
    .mem_wresp_valid(mem_wresp_valid),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq),
    .sweep_done(sweep_done)
);

module kmr_top_slices_chk (
    input logic clk,
    input logic rst,
    input logic [`KMR_CLUSTERS-1:0] s_cl_req_valid,
    input logic [`KMR_CLUSTERS-1:0] s_cl_rsp_valid,
    input logic [`KMR_CLUSTERS-1:0] s_cl_dat_valid,
    input logic [`KMR_CLUSTERS-1:0] m_cl_snp_credit,
    input logic [`KMR_CLUSTERS-1:0] m_cl_rsp_credit,
    input logic [`KMR_CLUSTERS-1:0] m_cl_dat_credit,
    input logic [`KMR_CLUSTERS*`KMR_SLICES-1:0] port_req_valid,
    input logic [`KMR_CLUSTERS*`KMR_SLICES-1:0] port_rsp_valid,
    input logic [`KMR_CLUSTERS*`KMR_SLICES-1:0] port_dat_valid,
    input logic [`KMR_CLUSTERS*`KMR_PORT_ERR_W-1:0] m_err_port_protocol
);

  // whatever a cluster port passes to the slices, or logs as an error, follows an input of that port
  // out of reset
  logic [`KMR_CLUSTERS-1:0] cluster_spoke;

  always_ff @(posedge clk) begin
    if (rst) begin
      cluster_spoke <= '0;
    end else begin
      cluster_spoke <= cluster_spoke | s_cl_req_valid | s_cl_rsp_valid | s_cl_dat_valid
          | m_cl_snp_credit | m_cl_rsp_credit | m_cl_dat_credit;
    end
  end

  for (genvar port = 0; port < `KMR_CLUSTERS; port++) begin : g_cluster
    a_cluster_reset_transfer_dropped :
    assert property (@(posedge clk) disable iff (rst)
        port_req_valid[port*`KMR_SLICES+:`KMR_SLICES] != 0
        || port_rsp_valid[port*`KMR_SLICES+:`KMR_SLICES] != 0
        || port_dat_valid[port*`KMR_SLICES+:`KMR_SLICES] != 0 || m_err_port_protocol[port*`KMR_PORT_ERR_W+:`KMR_PORT_ERR_W] != 0
        |-> cluster_spoke[port]);
  end

endmodule

bind kmr_top_slices kmr_top_slices_chk u_kmr_top_slices_chk (
    .clk(clk),
    .rst(rst),
    .s_cl_req_valid(s_cl_req_valid),
    .s_cl_rsp_valid(s_cl_rsp_valid),
    .s_cl_dat_valid(s_cl_dat_valid),
    .m_cl_snp_credit(m_cl_snp_credit),
    .m_cl_rsp_credit(m_cl_rsp_credit),
    .m_cl_dat_credit(m_cl_dat_credit),
    .port_req_valid(port_req_valid),
    .port_rsp_valid(port_rsp_valid),
    .port_dat_valid(port_dat_valid),
    .m_err_port_protocol(m_err_port_protocol)
);

module kmr_top_links_chk (
    input logic clk,
    input logic rst,
    input logic sweep_done,
    input logic [`KMR_LINKS-1:0] s_phy_rx_valid,
    input logic [`KMR_LINKS-1:0] m_layer_up,
    input logic [`KMR_LINKS-1:0] rx_req_valid,
    input logic [`KMR_LINKS-1:0] rx_req_ready,
    input logic [`KMR_LINKS-1:0] rx_snp_valid,
    input logic [`KMR_LINKS-1:0] rx_snp_ready,
    input logic [`KMR_LINKS-1:0] rx_rsp_valid,
    input logic [`KMR_LINKS-1:0] rx_rsp_ready,
    input logic [`KMR_LINKS-1:0] rx_dat_valid,
    input logic [`KMR_LINKS-1:0] rx_dat_ready
);

  // a link comes up or delivers only after a flit has arrived out of reset
  logic [`KMR_LINKS-1:0] flit_seen;

  always_ff @(posedge clk) begin
    if (rst) begin
      flit_seen <= '0;
    end else begin
      flit_seen <= flit_seen | s_phy_rx_valid;
    end
  end

  for (genvar link = 0; link < `KMR_LINKS; link++) begin : g_phy
    a_phy_reset_flit_dropped :
    assert property (@(posedge clk) disable iff (rst)
        m_layer_up[link] || rx_req_valid[link] || rx_snp_valid[link] || rx_rsp_valid[link]
        || rx_dat_valid[link] |-> flit_seen[link]);
  end

  // nothing is taken from a link receiver before the sweep ends
  a_no_link_message_before_sweep :
  assert property (@(posedge clk) !sweep_done |->
      (rx_req_valid & rx_req_ready) == '0 && (rx_snp_valid & rx_snp_ready) == '0
      && (rx_rsp_valid & rx_rsp_ready) == '0 && (rx_dat_valid & rx_dat_ready) == '0);

endmodule

bind kmr_top_links kmr_top_links_chk u_kmr_top_links_chk (
    .clk(clk),
    .rst(rst),
    .sweep_done(sweep_done),
    .s_phy_rx_valid(s_phy_rx_valid),
    .m_layer_up(m_layer_up),
    .rx_req_valid(rx_req_valid),
    .rx_req_ready(rx_req_ready),
    .rx_snp_valid(rx_snp_valid),
    .rx_snp_ready(rx_snp_ready),
    .rx_rsp_valid(rx_rsp_valid),
    .rx_rsp_ready(rx_rsp_ready),
    .rx_dat_valid(rx_dat_valid),
    .rx_dat_ready(rx_dat_ready)
);
