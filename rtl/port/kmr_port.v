`include "kmr_defs.vh"

module kmr_port (
    input clk,
    input rst,
    input init_done,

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

  reg [ERROR_W-1:0] error_count;
  reg [ERROR_W-1:0] error_count_reg;
  reg [ERRORS-1:0] errors_reg;

  reg [SLICES*CORES-1:0] rsp_queued_reg;
  reg [CORES-1:0] core_queued_reg;
  reg [SLICES-1:0] snp_waiting_reg;
  reg [SLICES*SLICES-1:0] snp_behind_reg;
  reg [CORES-1:0] core_queued_next;

  wire [ROUTE_W-1:0] route_slice;
  wire [CORES-1:0] evicting;
  wire [ERRORS-1:0] errors;
  wire [SLICES*CORES-1:0] rsp_queued_next;
  wire [SLICES*SLICES-1:0] snp_behind;
  wire [SLICES-1:0] snp_hold;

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

  // RSP down waiting for the cluster, by slice and by core
  generate
    genvar queued;
    for (queued = 0; queued < SLICES; queued = queued + 1) begin : g_rsp_queued
      // only the CORE field of the message is read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`KMR_CRSPD_W-1:0] message;
      /* verilator lint_on UNUSEDSIGNAL */
      wire waiting;

      assign message = s2p_rsp_msg[queued*`KMR_CRSPD_W+:`KMR_CRSPD_W];
      assign waiting = s2p_rsp_valid[queued] & ~s2p_rsp_ready[queued];
      assign rsp_queued_next[queued*CORES+:CORES] = {{(CORES - 1) {1'b0}}, waiting} << message[`KMR_CRSPD_CORE];
    end
  endgenerate

  always @* begin : core_queued_update
    integer slice;
    core_queued_next = {CORES{1'b0}};
    for (slice = 0; slice < SLICES; slice = slice + 1) begin
      core_queued_next = core_queued_next | rsp_queued_next[slice*CORES+:CORES];
    end
  end

  // A snoop leaves only after every RSP down to its core that a slice offered before it, because a
  // core that still waits for the Comp of its Evict would answer the snoop with HIT. A snoop that
  // arrives records the slices whose RSP down it must follow, and RSP down never waits for SNP.
  generate
    genvar snoop;
    genvar older;
    for (snoop = 0; snoop < SLICES; snoop = snoop + 1) begin : g_snp_order
      // only the CORE field of the message is read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`KMR_CSNP_W-1:0] message;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [CORE_W-1:0] core;
      wire arrived;

      assign message = s2p_snp_msg[snoop*`KMR_CSNP_W+:`KMR_CSNP_W];
      assign core = message[`KMR_CSNP_CORE];
      assign arrived = s2p_snp_valid[snoop] & ~snp_waiting_reg[snoop];
      assign snp_hold[snoop] = arrived ? core_queued_reg[core] : |snp_behind_reg[snoop*SLICES+:SLICES];

      for (older = 0; older < SLICES; older = older + 1) begin : g_older
        assign snp_behind[snoop*SLICES+older] = arrived ? rsp_queued_reg[older*CORES+core]
            : snp_behind_reg[snoop*SLICES+older];
      end
    end
  endgenerate

  always @(posedge clk) begin : order_registers
    integer slice;
    if (rst) begin
      rsp_queued_reg  <= {(SLICES * CORES) {1'b0}};
      core_queued_reg <= {CORES{1'b0}};
      snp_waiting_reg <= {SLICES{1'b0}};
      snp_behind_reg  <= {(SLICES * SLICES) {1'b0}};
    end else begin
      rsp_queued_reg  <= rsp_queued_next;
      core_queued_reg <= core_queued_next;
      snp_waiting_reg <= s2p_snp_valid & ~s2p_snp_ready;
      for (slice = 0; slice < SLICES; slice = slice + 1) begin
        snp_behind_reg[slice*SLICES+:SLICES] <= snp_behind[slice*SLICES+:SLICES] & ~s2p_rsp_ready
            & {SLICES{s2p_snp_valid[slice] & ~s2p_snp_ready[slice]}};
      end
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
      .s2p_valid(s2p_snp_valid & ~snp_hold),
      .s2p_ready(s2p_snp_ready),
      .s2p_msg(s2p_snp_msg),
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
      .s2p_valid(s2p_rsp_valid),
      .s2p_ready(s2p_rsp_ready),
      .s2p_msg(s2p_rsp_msg),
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
      .s2p_valid(s2p_dat_valid),
      .s2p_ready(s2p_dat_ready),
      .s2p_msg(s2p_dat_msg),
      .m_cl_valid(m_cl_dat_valid),
      .m_cl_msg(m_cl_dat_msg),
      .m_cl_credit(m_cl_dat_credit),
      .m_err_overflow(errors[6])
  );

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
