`include "kmr_defs.vh"

module kmr_port_chk (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic s_cl_req_credit,
    input logic s_cl_rsp_credit,
    input logic s_cl_dat_credit,
    input logic m_cl_snp_valid,
    input logic m_cl_rsp_valid,
    input logic m_cl_dat_valid,
    input logic [`KMR_CDATD_W-1:0] m_cl_dat_msg,
    input logic [`KMR_SLICES-1:0] p2s_req_valid,
    input logic [`KMR_SLICES-1:0] p2s_req_ready,
    input logic [`KMR_SLICES*`KMR_CREQ_W-1:0] p2s_req_msg,
    input logic [`KMR_SLICES-1:0] p2s_rsp_valid,
    input logic [`KMR_SLICES-1:0] p2s_rsp_ready,
    input logic [`KMR_SLICES*`KMR_CRSPU_W-1:0] p2s_rsp_msg,
    input logic [`KMR_SLICES-1:0] p2s_dat_valid,
    input logic [`KMR_SLICES-1:0] p2s_dat_ready,
    input logic [`KMR_SLICES*`KMR_CDATU_W-1:0] p2s_dat_msg,
    input logic [`KMR_SLICES-1:0] s2p_snp_valid,
    input logic [`KMR_SLICES-1:0] s2p_snp_ready,
    input logic [`KMR_SLICES-1:0] s2p_rsp_valid,
    input logic [`KMR_SLICES-1:0] s2p_rsp_ready,
    input logic [`KMR_SLICES-1:0] s2p_dat_valid,
    input logic [`KMR_SLICES-1:0] s2p_dat_ready,
    input logic err_protocol
);

  localparam int SLICES = `KMR_SLICES;
  localparam int REQ_W = `KMR_CREQ_W;
  localparam int RSP_W = `KMR_CRSPU_W;
  localparam int DAT_W = `KMR_CDATU_W;

  // open line on DAT down, between its beat 0 and beat 1
  logic pair_open;
  logic [`KMR_REQID_W-1:0] pair_reqid;
  logic [`KMR_CORE_W-1:0] pair_core;

  // reset and initialization
  a_quiet_after_reset :
  assert property (@(posedge clk) rst |=> !m_cl_snp_valid && !m_cl_rsp_valid && !m_cl_dat_valid
      && !s_cl_req_credit && !s_cl_rsp_credit && !s_cl_dat_credit && !err_protocol);
  a_slices_quiet_in_reset :
  assert property (@(posedge clk) rst |-> p2s_req_valid == 0 && p2s_rsp_valid == 0 && p2s_dat_valid == 0
      && s2p_snp_ready == 0 && s2p_rsp_ready == 0 && s2p_dat_ready == 0);
  a_no_credit_before_init :
  assert property (@(posedge clk) disable iff (rst)
      !init_done |=> !s_cl_req_credit && !s_cl_rsp_credit && !s_cl_dat_credit);

  // arbitration toward the cluster
  a_snp_one_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      s2p_snp_ready
  ) && (s2p_snp_ready & ~s2p_snp_valid) == 0);
  a_rsp_one_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      s2p_rsp_ready
  ) && (s2p_rsp_ready & ~s2p_rsp_valid) == 0);
  a_dat_one_grant :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      s2p_dat_ready
  ) && (s2p_dat_ready & ~s2p_dat_valid) == 0);
  a_snp_sent :
  assert property (@(posedge clk) disable iff (rst) s2p_snp_ready != 0 |=> m_cl_snp_valid);
  a_rsp_sent :
  assert property (@(posedge clk) disable iff (rst) s2p_rsp_ready != 0 |=> m_cl_rsp_valid);
  a_dat_sent :
  assert property (@(posedge clk) disable iff (rst) s2p_dat_ready != 0 |=> m_cl_dat_valid);

  // handshakes toward the slices
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_req_held :
    assert property (@(posedge clk) disable iff (rst) p2s_req_valid[slice] && !p2s_req_ready[slice]
        |=> p2s_req_valid[slice] && $stable(
        p2s_req_msg[slice*REQ_W+:REQ_W]
    ));
    a_rsp_held :
    assert property (@(posedge clk) disable iff (rst) p2s_rsp_valid[slice] && !p2s_rsp_ready[slice]
        |=> p2s_rsp_valid[slice] && $stable(
        p2s_rsp_msg[slice*RSP_W+:RSP_W]
    ));
    a_dat_held :
    assert property (@(posedge clk) disable iff (rst) p2s_dat_valid[slice] && !p2s_dat_ready[slice]
        |=> p2s_dat_valid[slice] && $stable(
        p2s_dat_msg[slice*DAT_W+:DAT_W]
    ));
  end

  a_rsp_one_slice :
  assert property (@(posedge clk) disable iff (rst) $onehot0(p2s_rsp_valid));
  a_dat_one_slice :
  assert property (@(posedge clk) disable iff (rst) $onehot0(p2s_dat_valid));

  // the beats of a line leave without another line between them
  always @(posedge clk) begin
    if (rst) begin
      pair_open <= 1'b0;
    end else if (m_cl_dat_valid) begin
      if (pair_open) begin
        assert (m_cl_dat_msg[`KMR_CDATD_BEAT] && m_cl_dat_msg[`KMR_CDATD_REQID] == pair_reqid
                && m_cl_dat_msg[`KMR_CDATD_CORE] == pair_core)
        else
          $error(
              "kmr_port_chk: DAT down beat of request %0d inside the line of request %0d",
              m_cl_dat_msg[`KMR_CDATD_REQID],
              pair_reqid
          );
      end else begin
        assert (!m_cl_dat_msg[`KMR_CDATD_BEAT])
        else
          $error(
              "kmr_port_chk: DAT down beat 1 of request %0d without its beat 0",
              m_cl_dat_msg[`KMR_CDATD_REQID]
          );
      end
      pair_open  <= !pair_open;
      pair_reqid <= m_cl_dat_msg[`KMR_CDATD_REQID];
      pair_core  <= m_cl_dat_msg[`KMR_CDATD_CORE];
    end
  end

endmodule

bind kmr_port kmr_port_chk u_kmr_port_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .s_cl_req_credit(s_cl_req_credit),
    .s_cl_rsp_credit(s_cl_rsp_credit),
    .s_cl_dat_credit(s_cl_dat_credit),
    .m_cl_snp_valid(m_cl_snp_valid),
    .m_cl_rsp_valid(m_cl_rsp_valid),
    .m_cl_dat_valid(m_cl_dat_valid),
    .m_cl_dat_msg(m_cl_dat_msg),
    .p2s_req_valid(p2s_req_valid),
    .p2s_req_ready(p2s_req_ready),
    .p2s_req_msg(p2s_req_msg),
    .p2s_rsp_valid(p2s_rsp_valid),
    .p2s_rsp_ready(p2s_rsp_ready),
    .p2s_rsp_msg(p2s_rsp_msg),
    .p2s_dat_valid(p2s_dat_valid),
    .p2s_dat_ready(p2s_dat_ready),
    .p2s_dat_msg(p2s_dat_msg),
    .s2p_snp_valid(s2p_snp_valid),
    .s2p_snp_ready(s2p_snp_ready),
    .s2p_rsp_valid(s2p_rsp_valid),
    .s2p_rsp_ready(s2p_rsp_ready),
    .s2p_dat_valid(s2p_dat_valid),
    .s2p_dat_ready(s2p_dat_ready),
    .err_protocol(err_protocol)
);
