`include "kmr_defs.vh"

module kmr_port_chk (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic [`KMR_CORES-1:0] contain_core_mask,
    input logic s_cl_req_valid,
    input logic s_cl_rsp_valid,
    input logic s_cl_dat_valid,
    input logic m_cl_snp_credit,
    input logic m_cl_rsp_credit,
    input logic m_cl_dat_credit,
    input logic s_cl_req_credit,
    input logic s_cl_rsp_credit,
    input logic s_cl_dat_credit,
    input logic m_cl_snp_valid,
    input logic [`KMR_CSNP_W-1:0] m_cl_snp_msg,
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
    input logic [`KMR_SLICES*`KMR_CSNP_W-1:0] s2p_snp_msg,
    input logic [`KMR_SLICES-1:0] s2p_rsp_valid,
    input logic [`KMR_SLICES-1:0] s2p_rsp_ready,
    input logic [`KMR_SLICES*`KMR_CRSPD_W-1:0] s2p_rsp_msg,
    input logic [`KMR_SLICES-1:0] s2p_dat_valid,
    input logic [`KMR_SLICES-1:0] s2p_dat_ready,
    input logic [`KMR_SLICES*`KMR_CDATD_W-1:0] s2p_dat_msg,
    input logic err_protocol
);

  localparam int SLICES = `KMR_SLICES;
  localparam int REQ_W = `KMR_CREQ_W;
  localparam int RSP_W = `KMR_CRSPU_W;
  localparam int DAT_W = `KMR_CDATU_W;
  localparam int DATD_W = `KMR_CDATD_W;
  localparam int FILL_KEYS = `KMR_CORES << `KMR_REQID_W;

  // fills whose beat 0 has left and beat 1 has not, by core and request id
  logic [FILL_KEYS-1:0] fill_open;
  logic [`KMR_CORE_W+`KMR_REQID_W-1:0] fill_key;

  // slice that holds DAT down after its beat 0
  logic dat_held;
  logic [`KMR_SLICES-1:0] dat_holder;

  // reset and initialization
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_cl_snp_valid && !m_cl_rsp_valid && !m_cl_dat_valid
      && !s_cl_req_credit && !s_cl_rsp_credit && !s_cl_dat_credit && !err_protocol);
  a_slices_quiet_in_reset :
  assert property (@(posedge clk) rst |-> p2s_req_valid == 0 && p2s_rsp_valid == 0 && p2s_dat_valid == 0
      && s2p_snp_ready == 0 && s2p_rsp_ready == 0 && s2p_dat_ready == 0);
  // a transfer or credit that the cluster drives in reset is not taken, so nothing reaches a slice and
  // no error is logged until the cluster has driven one out of reset
  logic cluster_spoke;

  always @(posedge clk) begin
    if (rst) cluster_spoke <= 1'b0;
    else if (s_cl_req_valid || s_cl_rsp_valid || s_cl_dat_valid || m_cl_snp_credit || m_cl_rsp_credit
        || m_cl_dat_credit)
      cluster_spoke <= 1'b1;
  end

  a_reset_transfer_dropped :
  assert property (@(posedge clk) disable iff (rst)
      p2s_req_valid != 0 || p2s_rsp_valid != 0 || p2s_dat_valid != 0 || err_protocol |-> cluster_spoke);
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

  // Offers at the arbiters stay until taken. A snoop is withdrawn instead when its core is
  // contained.
  for (genvar slice = 0; slice < SLICES; slice++) begin : g_offer
    logic [`KMR_CSNP_W-1:0] snp_message;
    logic [`KMR_CORE_W-1:0] snp_core_last;
    assign snp_message = s2p_snp_msg[slice*`KMR_CSNP_W+:`KMR_CSNP_W];

    always @(posedge clk) snp_core_last <= snp_message[`KMR_CSNP_CORE];

    a_snp_offer_held :
    assert property (@(posedge clk) disable iff (rst)
        s2p_snp_valid[slice] && !s2p_snp_ready[slice]
        |=> !s2p_snp_valid[slice] || $stable(
        s2p_snp_msg[slice*`KMR_CSNP_W+:`KMR_CSNP_W]
    ));
    a_snp_offer_withdrawn :
    assert property (@(posedge clk) disable iff (rst)
        s2p_snp_valid[slice] && !s2p_snp_ready[slice]
        |=> s2p_snp_valid[slice] || contain_core_mask[snp_core_last]);
    a_rsp_offer_held :
    assert property (@(posedge clk) disable iff (rst)
        s2p_rsp_valid[slice] && !s2p_rsp_ready[slice]
        |=> s2p_rsp_valid[slice] && $stable(
        s2p_rsp_msg[slice*`KMR_CRSPD_W+:`KMR_CRSPD_W]
    ));
    a_dat_offer_held :
    assert property (@(posedge clk) disable iff (rst)
        s2p_dat_valid[slice] && !s2p_dat_ready[slice]
        |=> s2p_dat_valid[slice] && $stable(
        s2p_dat_msg[slice*DATD_W+:DATD_W]
    ));
    a_snp_offer_live :
    assert property (@(posedge clk) disable iff (rst)
        s2p_snp_valid[slice] |-> !contain_core_mask[snp_message[`KMR_CSNP_CORE]]);
  end

  // Contained cores, from the first cycle of their bit: no snoop leaves for them, and a fill whose
  // beat 0 leaves after that cycle is an error fill in both beats.
  logic [`KMR_CORES-1:0] contained;
  logic [(1<<`KMR_REQID_W)-1:0] fill_failed;

  always @(posedge clk) begin
    if (rst) begin
      contained   <= '0;
      fill_failed <= '0;
    end else begin
      contained <= contain_core_mask;
      if (m_cl_dat_valid)
        fill_failed[m_cl_dat_msg[`KMR_CDATD_REQID]] <= !m_cl_dat_msg[`KMR_CDATD_BEAT]
            && contained[m_cl_dat_msg[`KMR_CDATD_CORE]];
    end
  end

  a_no_snoop_contained :
  assert property (@(posedge clk) disable iff (rst)
      m_cl_snp_valid |-> !contained[m_cl_snp_msg[`KMR_CSNP_CORE]]);
  a_fill_failed :
  assert property (@(posedge clk) disable iff (rst)
      m_cl_dat_valid && (m_cl_dat_msg[`KMR_CDATD_BEAT] ? fill_failed[m_cl_dat_msg[`KMR_CDATD_REQID]]
      : contained[m_cl_dat_msg[`KMR_CDATD_CORE]])
      |-> m_cl_dat_msg[`KMR_CDATD_ERR] && m_cl_dat_msg[`KMR_CDATD_POISON]
      && m_cl_dat_msg[`KMR_CDATD_STATE] == `KMR_CORE_I);
  c_snoop_withdrawn :
  cover property (@(posedge clk) disable iff (rst) s2p_snp_valid == '0 && $past(
      s2p_snp_valid != '0 && s2p_snp_ready == '0
  ) && contain_core_mask != $past(
      contain_core_mask
  ));
  c_fill_failed :
  cover property (@(posedge clk) disable iff (rst)
      m_cl_dat_valid && !m_cl_dat_msg[`KMR_CDATD_BEAT] && contained[m_cl_dat_msg[`KMR_CDATD_CORE]]);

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

  a_dat_one_slice :
  assert property (@(posedge clk) disable iff (rst) $onehot0(p2s_dat_valid));

  // DAT down as the interface gives it: per core and request id, beat 0 and then beat 1, once each
  assign fill_key = {m_cl_dat_msg[`KMR_CDATD_CORE], m_cl_dat_msg[`KMR_CDATD_REQID]};

  always @(posedge clk) begin
    if (rst) begin
      fill_open <= '0;
    end else if (m_cl_dat_valid) begin
      if (!m_cl_dat_msg[`KMR_CDATD_BEAT]) begin
        assert (!fill_open[fill_key])
        else
          $error(
              "kmr_port_chk: DAT down beat 0 of request %0d core %0d while its last fill lacks beat 1",
              m_cl_dat_msg[`KMR_CDATD_REQID],
              m_cl_dat_msg[`KMR_CDATD_CORE]
          );
      end else begin
        assert (fill_open[fill_key])
        else
          $error(
              "kmr_port_chk: DAT down beat 1 of request %0d core %0d without its beat 0",
              m_cl_dat_msg[`KMR_CDATD_REQID],
              m_cl_dat_msg[`KMR_CDATD_CORE]
          );
      end
      fill_open[fill_key] <= !m_cl_dat_msg[`KMR_CDATD_BEAT];
    end
  end

  // The DAT down arbiter keeps the channel for a slice from its beat 0 until its next beat, so a slice
  // that sends its fills in pairs sees their beats leave back to back.
  always @(posedge clk) begin
    if (rst) begin
      dat_held   <= 1'b0;
      dat_holder <= '0;
    end else if (s2p_dat_ready != 0) begin
      dat_held   <= !dat_beat(s2p_dat_ready, s2p_dat_msg) && !dat_held;
      dat_holder <= s2p_dat_ready;
    end
  end

  a_dat_down_slice_held :
  assert property (@(posedge clk) disable iff (rst)
      dat_held && s2p_dat_ready != 0 |-> s2p_dat_ready == dat_holder);

  function automatic logic dat_beat(input logic [SLICES-1:0] ready,
                                    input logic [SLICES*DATD_W-1:0] messages);
    for (int slice = 0; slice < SLICES; slice++)
    if (ready[slice]) return messages[slice*DATD_W+`KMR_CDATD_BEAT];
    return 1'b0;
  endfunction

  // A snoop leaves after every RSP down to its core that a slice offered in an earlier cycle, so that
  // a core never sees a snoop ahead of the Comp of its own Evict. Messages are stamped with the cycle
  // in which their slice first offered them.
  longint unsigned now;
  longint unsigned snp_offered[SLICES];
  longint unsigned rsp_offered[SLICES];
  logic [SLICES-1:0] snp_waited;
  logic [SLICES-1:0] rsp_waited;

  always @(posedge clk) begin
    if (rst) begin
      now <= 0;
      snp_waited <= '0;
      rsp_waited <= '0;
    end else begin
      now <= now + 1;
      snp_waited <= s2p_snp_valid & ~s2p_snp_ready;
      rsp_waited <= s2p_rsp_valid & ~s2p_rsp_ready;
      for (int slice = 0; slice < SLICES; slice++) begin
        if (s2p_snp_valid[slice] && !snp_waited[slice]) snp_offered[slice] <= now;
        if (s2p_rsp_valid[slice] && !rsp_waited[slice]) rsp_offered[slice] <= now;
      end
    end
  end

  for (genvar snoop = 0; snoop < SLICES; snoop++) begin : g_snp_order
    logic [`KMR_CSNP_W-1:0] snp_message;
    longint unsigned snp_stamp;
    assign snp_message = s2p_snp_msg[snoop*`KMR_CSNP_W+:`KMR_CSNP_W];
    assign snp_stamp   = snp_waited[snoop] ? snp_offered[snoop] : now;

    for (genvar older = 0; older < SLICES; older++) begin : g_older
      logic [`KMR_CRSPD_W-1:0] rsp_message;
      longint unsigned rsp_stamp;
      logic same_core;
      logic ahead;
      assign rsp_message = s2p_rsp_msg[older*`KMR_CRSPD_W+:`KMR_CRSPD_W];
      assign rsp_stamp = rsp_waited[older] ? rsp_offered[older] : now;
      assign same_core = rsp_message[`KMR_CRSPD_CORE] == snp_message[`KMR_CSNP_CORE];
      assign ahead = s2p_rsp_valid[older] && same_core && rsp_stamp < snp_stamp;

      a_snp_after_rsp_down :
      assert property (@(posedge clk) disable iff (rst) !(s2p_snp_ready[snoop] && ahead))
      else
        $error(
            "kmr_port_chk: SNP of slice %0d to core %0d ahead of an older RSP down of slice %0d",
            snoop,
            snp_message[`KMR_CSNP_CORE],
            older
        );

      c_snp_waits_for_rsp_down :
      cover property (@(posedge clk) disable iff (rst) s2p_snp_valid[snoop] && ahead);
    end
  end

  c_dat_down_fills_interleaved :
  cover property (@(posedge clk) disable iff (rst)
      m_cl_dat_valid && !m_cl_dat_msg[`KMR_CDATD_BEAT] && fill_open != 0);

endmodule

// the arbitration toward the cluster is checked behind the skids, where it takes its transfers
bind kmr_port kmr_port_chk u_kmr_port_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .contain_core_mask(contain_core_mask),
    .s_cl_req_valid(s_cl_req_valid),
    .s_cl_rsp_valid(s_cl_rsp_valid),
    .s_cl_dat_valid(s_cl_dat_valid),
    .m_cl_snp_credit(m_cl_snp_credit),
    .m_cl_rsp_credit(m_cl_rsp_credit),
    .m_cl_dat_credit(m_cl_dat_credit),
    .s_cl_req_credit(s_cl_req_credit),
    .s_cl_rsp_credit(s_cl_rsp_credit),
    .s_cl_dat_credit(s_cl_dat_credit),
    .m_cl_snp_valid(m_cl_snp_valid),
    .m_cl_snp_msg(m_cl_snp_msg),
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
    .s2p_snp_valid(snp_offered),
    .s2p_snp_ready(snp_taken),
    .s2p_snp_msg(snp_msg),
    .s2p_rsp_valid(rsp_valid),
    .s2p_rsp_ready(rsp_taken),
    .s2p_rsp_msg(rsp_msg),
    .s2p_dat_valid(dat_valid),
    .s2p_dat_ready(dat_taken),
    .s2p_dat_msg(dat_msg),
    .err_protocol(err_protocol)
);
