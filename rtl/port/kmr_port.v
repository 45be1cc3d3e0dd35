`include "kmr_defs.vh"

module kmr_port (
    input clk,
    input rst,
    input init_done,
    input [`KMR_CORES-1:0] contain_core_mask,

    input s_cl_req_valid,
    input [`KMR_CREQ_W-1:0] s_cl_req_msg,
    output s_cl_req_credit,
    input s_cl_rsp_valid,
    input [`KMR_CRSPU_W-1:0] s_cl_rsp_msg,
    output s_cl_rsp_credit,
    input s_cl_dat_valid,
    input [`KMR_CDATU_W-1:0] s_cl_dat_msg,
    output s_cl_dat_credit,
    output m_cl_snp_valid,
    output [`KMR_CSNP_W-1:0] m_cl_snp_msg,
    input m_cl_snp_credit,
    output m_cl_rsp_valid,
    output [`KMR_CRSPD_W-1:0] m_cl_rsp_msg,
    input m_cl_rsp_credit,
    output m_cl_dat_valid,
    output [`KMR_CDATD_W-1:0] m_cl_dat_msg,
    input m_cl_dat_credit,

    output [`KMR_SLICES-1:0] p2s_req_valid,
    input [`KMR_SLICES-1:0] p2s_req_ready,
    output [`KMR_SLICES*`KMR_CREQ_W-1:0] p2s_req_msg,
    output [`KMR_SLICES-1:0] p2s_rsp_valid,
    input [`KMR_SLICES-1:0] p2s_rsp_ready,
    output [`KMR_SLICES*`KMR_CRSPU_W-1:0] p2s_rsp_msg,
    output [`KMR_SLICES-1:0] p2s_dat_valid,
    input [`KMR_SLICES-1:0] p2s_dat_ready,
    output [`KMR_SLICES*`KMR_CDATU_W-1:0] p2s_dat_msg,

    input [`KMR_SLICES-1:0] s2p_snp_valid,
    output [`KMR_SLICES-1:0] s2p_snp_ready,
    input [`KMR_SLICES*`KMR_CSNP_W-1:0] s2p_snp_msg,
    input [`KMR_SLICES-1:0] s2p_rsp_valid,
    output [`KMR_SLICES-1:0] s2p_rsp_ready,
    input [`KMR_SLICES*`KMR_CRSPD_W-1:0] s2p_rsp_msg,
    input [`KMR_SLICES-1:0] s2p_dat_valid,
    output [`KMR_SLICES-1:0] s2p_dat_ready,
    input [`KMR_SLICES*`KMR_CDATD_W-1:0] s2p_dat_msg,
    input [`KMR_SLICES-1:0] s2p_done_valid,
    input [`KMR_SLICES*`KMR_REQID_W-1:0] s2p_done_reqid,

    output [`KMR_PORT_ERR_W-1:0] err_protocol
);

  localparam ROUTE_W = (1 << `KMR_REQID_W) * `KMR_SLICE_W;
  localparam ERRORS = 7;
  localparam ERROR_W = `KMR_PORT_ERR_W;
  localparam SLICES = `KMR_SLICES;
  localparam CORES = `KMR_CORES;
  localparam CORE_W = `KMR_CORE_W;
  localparam SNP_W = `KMR_CSNP_W;
  localparam RSP_W = `KMR_CRSPD_W;
  localparam DAT_W = `KMR_CDATD_W;
  localparam IDS = 1 << `KMR_REQID_W;
  localparam DEPTH_W = 2;
  localparam [DEPTH_W-1:0] DEPTH_ZERO = 2'd0;
  localparam [DEPTH_W-1:0] DEPTH_ONE = 2'd1;
  localparam [DEPTH_W-1:0] DEPTH_TWO = 2'd2;

  reg [ERROR_W-1:0] error_count;
  reg [ERROR_W-1:0] error_count_reg;
  reg [ERRORS-1:0] errors_reg;

  reg [SLICES*CORES*DEPTH_W-1:0] rsp_depth_reg;
  reg [SLICES*CORES*DEPTH_W-1:0] rsp_depth_next;
  reg [CORES-1:0] core_queued_reg;
  reg [CORES-1:0] core_queued_next;
  reg [SLICES-1:0] snp_waiting_reg;
  reg [SLICES*SLICES*DEPTH_W-1:0] snp_behind_reg;
  reg [SLICES*SLICES*DEPTH_W-1:0] snp_behind;
  reg [SLICES*SLICES*DEPTH_W-1:0] snp_behind_next;
  reg [SLICES-1:0] snp_hold;

  wire [ROUTE_W-1:0] route_slice;
  wire [CORES-1:0] evicting;
  wire [ERRORS-1:0] errors;

  // requests
  kmr_port_req u_req (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .s_cl_req_valid(s_cl_req_valid),
      .s_cl_req_msg(s_cl_req_msg),
      .s_cl_req_credit(s_cl_req_credit),
      .p2s_req_valid(p2s_req_valid),
      .p2s_req_ready(p2s_req_ready),
      .p2s_req_msg(p2s_req_msg),
      .s2p_done_valid(s2p_done_valid),
      .s2p_done_reqid(s2p_done_reqid),
      .s_rsp_sent(m_cl_rsp_valid),
      .s_rsp_sent_reqid(m_cl_rsp_msg[`KMR_CRSPD_REQID]),
      .m_route_slice(route_slice),
      .m_evicting(evicting),
      .m_err_no_credit(errors[0]),
      .m_err_duplicate(errors[1])
  );

  // responses and data from the cluster
  kmr_port_rspu u_rspu (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .s_cl_rsp_valid(s_cl_rsp_valid),
      .s_cl_rsp_msg(s_cl_rsp_msg),
      .s_cl_rsp_credit(s_cl_rsp_credit),
      .p2s_rsp_valid(p2s_rsp_valid),
      .p2s_rsp_ready(p2s_rsp_ready),
      .p2s_rsp_msg(p2s_rsp_msg),
      .s_route_slice(route_slice),
      .s_evicting(evicting),
      .m_err_no_credit(errors[2])
  );

  kmr_port_datu u_datu (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .s_cl_dat_valid(s_cl_dat_valid),
      .s_cl_dat_msg(s_cl_dat_msg),
      .s_cl_dat_credit(s_cl_dat_credit),
      .p2s_dat_valid(p2s_dat_valid),
      .p2s_dat_ready(p2s_dat_ready),
      .p2s_dat_msg(p2s_dat_msg),
      .s_route_slice(route_slice),
      .m_err_no_credit(errors[3])
  );

  // skid per slice and channel down, so that no ready depends on the arbitration of the cycle
  wire [SLICES-1:0] snp_valid;
  wire [SLICES-1:0] snp_taken;
  wire [SLICES*SNP_W-1:0] snp_msg;
  wire [SLICES-1:0] rsp_valid;
  wire [SLICES-1:0] rsp_taken;
  wire [SLICES*RSP_W-1:0] rsp_msg;
  wire [SLICES-1:0] dat_valid;
  wire [SLICES-1:0] dat_taken;
  wire [SLICES*DAT_W-1:0] dat_msg;
  wire [DAT_W-1:0] dat_out;
  wire [SLICES-1:0] snp_drop;
  wire [SLICES-1:0] snp_offered;
  wire [SLICES*CORE_W-1:0] snp_core;
  wire [SLICES*CORE_W-1:0] rsp_core;
  wire [SLICES*CORE_W-1:0] rsp_offered_core;

  generate
    genvar skid;
    for (skid = 0; skid < SLICES; skid = skid + 1) begin : g_skid
      // only the CORE fields are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SNP_W-1:0] snoop;
      wire [RSP_W-1:0] response;
      wire [RSP_W-1:0] offered;
      /* verilator lint_on UNUSEDSIGNAL */

      assign snoop = snp_msg[skid*SNP_W+:SNP_W];
      assign response = rsp_msg[skid*RSP_W+:RSP_W];
      assign offered = s2p_rsp_msg[skid*RSP_W+:RSP_W];
      assign snp_core[skid*CORE_W+:CORE_W] = snoop[`KMR_CSNP_CORE];
      assign rsp_core[skid*CORE_W+:CORE_W] = response[`KMR_CRSPD_CORE];
      assign rsp_offered_core[skid*CORE_W+:CORE_W] = offered[`KMR_CRSPD_CORE];

      // a snoop to a contained core leaves the skid without reaching the arbiter
      assign snp_drop[skid] = snp_valid[skid] & contain_core_mask[snoop[`KMR_CSNP_CORE]];
      assign snp_offered[skid] = snp_valid[skid] & ~snp_drop[skid];

      kmr_skid #(
          .WIDTH(SNP_W)
      ) u_snp_skid (
          .clk(clk),
          .rst(rst),
          .s_valid(s2p_snp_valid[skid]),
          .s_ready(s2p_snp_ready[skid]),
          .s_data(s2p_snp_msg[skid*SNP_W+:SNP_W]),
          .m_valid(snp_valid[skid]),
          .m_ready(snp_taken[skid] | snp_drop[skid]),
          .m_data(snp_msg[skid*SNP_W+:SNP_W])
      );

      kmr_skid #(
          .WIDTH(RSP_W)
      ) u_rsp_skid (
          .clk(clk),
          .rst(rst),
          .s_valid(s2p_rsp_valid[skid]),
          .s_ready(s2p_rsp_ready[skid]),
          .s_data(s2p_rsp_msg[skid*RSP_W+:RSP_W]),
          .m_valid(rsp_valid[skid]),
          .m_ready(rsp_taken[skid]),
          .m_data(rsp_msg[skid*RSP_W+:RSP_W])
      );

      kmr_skid #(
          .WIDTH(DAT_W)
      ) u_dat_skid (
          .clk(clk),
          .rst(rst),
          .s_valid(s2p_dat_valid[skid]),
          .s_ready(s2p_dat_ready[skid]),
          .s_data(s2p_dat_msg[skid*DAT_W+:DAT_W]),
          .m_valid(dat_valid[skid]),
          .m_ready(dat_taken[skid]),
          .m_data(dat_msg[skid*DAT_W+:DAT_W])
      );
    end
  endgenerate

  // RSP down waiting for the cluster, per slice and core the number that must leave up to the last
  // one to the core. A slice holds at most two, one in its skid and one still offered behind it.
  always @* begin : rsp_depth_update
    integer slice;
    integer core;
    reg [CORE_W-1:0] skid_core;
    reg [CORE_W-1:0] offered_core;
    reg skid_left;
    reg offered_left;

    rsp_depth_next   = {(SLICES * CORES * DEPTH_W) {1'b0}};
    core_queued_next = {CORES{1'b0}};
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      skid_core = rsp_core[slice*CORE_W+:CORE_W];
      offered_core = rsp_offered_core[slice*CORE_W+:CORE_W];
      skid_left = rsp_valid[slice] & ~rsp_taken[slice];
      offered_left = s2p_rsp_valid[slice] & ~s2p_rsp_ready[slice];
      for (core = 0; core < CORES; core = core + 1) begin
        if (offered_left & (offered_core == core[CORE_W-1:0])) begin
          rsp_depth_next[(slice*CORES+core)*DEPTH_W+:DEPTH_W] = skid_left ? DEPTH_TWO : DEPTH_ONE;
        end else if (skid_left & (skid_core == core[CORE_W-1:0])) begin
          rsp_depth_next[(slice*CORES+core)*DEPTH_W+:DEPTH_W] = DEPTH_ONE;
        end
        core_queued_next[core] = core_queued_next[core]
            | (rsp_depth_next[(slice*CORES+core)*DEPTH_W+:DEPTH_W] != DEPTH_ZERO);
      end
    end
  end

  // A snoop leaves only after every RSP down to its core that a slice offered before it, because a
  // core that still waits for the Comp of its Evict would answer the snoop with HIT. A snoop that
  // arrives records how many RSP down of each slice it must follow, and RSP down never waits for SNP.
  always @* begin : snp_order_update
    integer snoop;
    integer older;
    integer core;
    reg arrived;

    for (snoop = 0; snoop < SLICES; snoop = snoop + 1) begin
      core = {{(32 - CORE_W) {1'b0}}, snp_core[snoop*CORE_W+:CORE_W]};
      arrived = snp_valid[snoop] & ~snp_waiting_reg[snoop];
      snp_hold[snoop] = arrived ? core_queued_reg[core]
          : |snp_behind_reg[snoop*SLICES*DEPTH_W+:SLICES*DEPTH_W];
      for (older = 0; older < SLICES; older = older + 1) begin
        snp_behind[(snoop*SLICES+older)*DEPTH_W+:DEPTH_W] = arrived
            ? rsp_depth_reg[(older*CORES+core)*DEPTH_W+:DEPTH_W]
            : snp_behind_reg[(snoop*SLICES+older)*DEPTH_W+:DEPTH_W];
      end
    end
  end

  // each RSP down that leaves from a slice is one fewer to wait for
  always @* begin : snp_behind_update
    integer snoop;
    integer older;
    reg [DEPTH_W-1:0] behind;

    for (snoop = 0; snoop < SLICES; snoop = snoop + 1) begin
      for (older = 0; older < SLICES; older = older + 1) begin
        behind = snp_behind[(snoop*SLICES+older)*DEPTH_W+:DEPTH_W];
        if (rsp_taken[older] & (behind != DEPTH_ZERO)) begin
          behind = behind - DEPTH_ONE;
        end
        snp_behind_next[(snoop*SLICES+older)*DEPTH_W+:DEPTH_W] =
            snp_offered[snoop] & ~snp_taken[snoop] ? behind : DEPTH_ZERO;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rsp_depth_reg   <= {(SLICES * CORES * DEPTH_W) {1'b0}};
      core_queued_reg <= {CORES{1'b0}};
      snp_waiting_reg <= {SLICES{1'b0}};
      snp_behind_reg  <= {(SLICES * SLICES * DEPTH_W) {1'b0}};
    end else begin
      rsp_depth_reg   <= rsp_depth_next;
      core_queued_reg <= core_queued_next;
      snp_waiting_reg <= snp_offered & ~snp_taken;
      snp_behind_reg  <= snp_behind_next;
    end
  end

  // channels to the cluster
  kmr_port_down #(
      .MSG_W(`KMR_CSNP_W),
      .PAIRED(0),
      .BEAT_BIT(0)
  ) u_snp (
      .clk(clk),
      .rst(rst),
      .s2p_valid(snp_offered & ~snp_hold),
      .s2p_ready(snp_taken),
      .s2p_msg(snp_msg),
      .m_cl_valid(m_cl_snp_valid),
      .m_cl_msg(m_cl_snp_msg),
      .m_cl_credit(m_cl_snp_credit),
      .m_err_overflow(errors[4])
  );

  kmr_port_down #(
      .MSG_W(`KMR_CRSPD_W),
      .PAIRED(0),
      .BEAT_BIT(0)
  ) u_rspd (
      .clk(clk),
      .rst(rst),
      .s2p_valid(rsp_valid),
      .s2p_ready(rsp_taken),
      .s2p_msg(rsp_msg),
      .m_cl_valid(m_cl_rsp_valid),
      .m_cl_msg(m_cl_rsp_msg),
      .m_cl_credit(m_cl_rsp_credit),
      .m_err_overflow(errors[5])
  );

  kmr_port_down #(
      .MSG_W(`KMR_CDATD_W),
      .PAIRED(1),
      .BEAT_BIT(`KMR_CDATD_BEAT)
  ) u_datd (
      .clk(clk),
      .rst(rst),
      .s2p_valid(dat_valid),
      .s2p_ready(dat_taken),
      .s2p_msg(dat_msg),
      .m_cl_valid(m_cl_dat_valid),
      .m_cl_msg(dat_out),
      .m_cl_credit(m_cl_dat_credit),
      .m_err_overflow(errors[6])
  );

  // A fill whose beat 0 leaves after the first cycle of its core's CONTAIN_CORE bit is sent as an
  // error fill, whichever cycle the slice offered it in. The mask is registered because a beat on
  // the channel was chosen a cycle earlier.
  reg [CORES-1:0] contained_reg;
  reg [IDS-1:0] fill_failed_reg;
  reg [DAT_W-1:0] dat_sent;
  wire fill_failed;

  assign fill_failed = contained_reg[dat_out[`KMR_CDATD_CORE]]
      & (~dat_out[`KMR_CDATD_BEAT] | fill_failed_reg[dat_out[`KMR_CDATD_REQID]]);

  always @* begin
    dat_sent = dat_out;
    if (fill_failed) begin
      dat_sent[`KMR_CDATD_ERR] = 1'b1;
      dat_sent[`KMR_CDATD_STATE] = `KMR_CORE_I;
      dat_sent[`KMR_CDATD_POISON] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      contained_reg   <= {CORES{1'b0}};
      fill_failed_reg <= {IDS{1'b0}};
    end else begin
      contained_reg <= contain_core_mask;
      if (m_cl_dat_valid) begin
        fill_failed_reg[dat_out[`KMR_CDATD_REQID]] <= fill_failed & ~dat_out[`KMR_CDATD_BEAT];
      end
    end
  end

  assign m_cl_dat_msg = dat_sent;

  // protocol errors of the cycle, counted
  always @* begin : error_update
    integer source;
    error_count = {ERROR_W{1'b0}};
    for (source = 0; source < ERRORS; source = source + 1) begin
      error_count = error_count + {{(ERROR_W - 1) {1'b0}}, errors_reg[source]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      errors_reg <= {ERRORS{1'b0}};
      error_count_reg <= {ERROR_W{1'b0}};
    end else begin
      errors_reg <= errors;
      error_count_reg <= error_count;
    end
  end

  assign err_protocol = error_count_reg & {ERROR_W{~rst}};

endmodule
