`include "kmr_defs.vh"

module kmr_sys_socket
  import kmr_sys_pkg::*;
#(
    parameter int SOCKET = 0
) (
    input logic clk,
    input logic rst,

    output wire [            `KMR_LINKS-1:0] m_phy_tx_valid,
    output wire [`KMR_LINKS*`KMR_FLIT_W-1:0] m_phy_tx_flit,
    input  wire [            `KMR_LINKS-1:0] s_phy_rx_valid,
    input  wire [`KMR_LINKS*`KMR_FLIT_W-1:0] s_phy_rx_flit,
    input  wire [            `KMR_LINKS-1:0] s_phy_ready,
    output wire [            `KMR_LINKS-1:0] m_phy_retrain_req,
    input  wire [            `KMR_LINKS-1:0] s_phy_retrain_done,
    input  wire [            `KMR_LINKS-1:0] s_phy_retrain_ok,
    output wire                              irq
);

  localparam int REQ_W = `KMR_CREQ_W;
  localparam int RSPU_W = `KMR_CRSPU_W;
  localparam int DATU_W = `KMR_CDATU_W;
  localparam int SNP_W = `KMR_CSNP_W;
  localparam int RSPD_W = `KMR_CRSPD_W;
  localparam int DATD_W = `KMR_CDATD_W;
  localparam int ID_W = `KMR_AXI_ID_W;
  localparam int ADDR_W = `KMR_AXI_ADDR_W;
  localparam int DATA_W = `KMR_AXI_DATA_W;
  localparam int IDS = 1 << `KMR_REQID_W;

  // cluster ports
  wire [CLUSTERS-1:0] req_valid;
  wire [CLUSTERS*REQ_W-1:0] req_msg;
  wire [CLUSTERS-1:0] req_credit;
  wire [CLUSTERS-1:0] rspu_valid;
  wire [CLUSTERS*RSPU_W-1:0] rspu_msg;
  wire [CLUSTERS-1:0] rspu_credit;
  wire [CLUSTERS-1:0] datu_valid;
  wire [CLUSTERS*DATU_W-1:0] datu_msg;
  wire [CLUSTERS-1:0] datu_credit;
  wire [CLUSTERS-1:0] snp_valid;
  wire [CLUSTERS*SNP_W-1:0] snp_msg;
  wire [CLUSTERS-1:0] snp_credit;
  wire [CLUSTERS-1:0] rspd_valid;
  wire [CLUSTERS*RSPD_W-1:0] rspd_msg;
  wire [CLUSTERS-1:0] rspd_credit;
  wire [CLUSTERS-1:0] datd_valid;
  wire [CLUSTERS*DATD_W-1:0] datd_msg;
  wire [CLUSTERS-1:0] datd_credit;

  // memory ports
  wire [PORTS-1:0] awvalid;
  wire [PORTS-1:0] awready;
  wire [PORTS*ID_W-1:0] awid;
  wire [PORTS*ADDR_W-1:0] awaddr;
  wire [PORTS*8-1:0] awlen;
  wire [PORTS*3-1:0] awsize;
  wire [PORTS*2-1:0] awburst;
  wire [PORTS-1:0] awuser;
  wire [PORTS-1:0] wvalid;
  wire [PORTS-1:0] wready;
  wire [PORTS*DATA_W-1:0] wdata;
  wire [PORTS*32-1:0] wstrb;
  wire [PORTS-1:0] wlast;
  wire [PORTS-1:0] wuser;
  wire [PORTS-1:0] bvalid;
  wire [PORTS-1:0] bready;
  wire [PORTS*ID_W-1:0] bid;
  wire [PORTS*2-1:0] bresp;
  wire [PORTS-1:0] arvalid;
  wire [PORTS-1:0] arready;
  wire [PORTS*ID_W-1:0] arid;
  wire [PORTS*ADDR_W-1:0] araddr;
  wire [PORTS*8-1:0] arlen;
  wire [PORTS*3-1:0] arsize;
  wire [PORTS*2-1:0] arburst;
  wire [PORTS-1:0] rvalid;
  wire [PORTS-1:0] rready;
  wire [PORTS*ID_W-1:0] rid;
  wire [PORTS*DATA_W-1:0] rdata;
  wire [PORTS*2-1:0] rresp;
  wire [PORTS-1:0] rlast;
  wire [PORTS-1:0] ruser;

  // register port
  wire apb_psel;
  wire apb_penable;
  wire apb_pwrite;
  wire [`KMR_APB_ADDR_W-1:0] apb_paddr;
  wire [`KMR_APB_DATA_W-1:0] apb_pwdata;
  wire [3:0] apb_pstrb;
  wire [2:0] apb_pprot;
  wire apb_pready;
  wire [`KMR_APB_DATA_W-1:0] apb_prdata;
  wire apb_pslverr;

  function automatic longint cycle_now();
    return longint'(($time + 1) / 2);
  endfunction

  kmr_sys_bridge u_bridge (
      .clk(clk),
      .rst(rst),
      .socket_id(2'(SOCKET)),
      .s_cl_req_valid(req_valid),
      .s_cl_req_msg(req_msg),
      .s_cl_req_credit(req_credit),
      .s_cl_rsp_valid(rspu_valid),
      .s_cl_rsp_msg(rspu_msg),
      .s_cl_rsp_credit(rspu_credit),
      .s_cl_dat_valid(datu_valid),
      .s_cl_dat_msg(datu_msg),
      .s_cl_dat_credit(datu_credit),
      .m_cl_snp_valid(snp_valid),
      .m_cl_snp_msg(snp_msg),
      .m_cl_snp_credit(snp_credit),
      .m_cl_rsp_valid(rspd_valid),
      .m_cl_rsp_msg(rspd_msg),
      .m_cl_rsp_credit(rspd_credit),
      .m_cl_dat_valid(datd_valid),
      .m_cl_dat_msg(datd_msg),
      .m_cl_dat_credit(datd_credit),
      .m_phy_tx_valid(m_phy_tx_valid),
      .m_phy_tx_flit(m_phy_tx_flit),
      .s_phy_rx_valid(s_phy_rx_valid),
      .s_phy_rx_flit(s_phy_rx_flit),
      .s_phy_ready(s_phy_ready),
      .m_phy_retrain_req(m_phy_retrain_req),
      .s_phy_retrain_done(s_phy_retrain_done),
      .s_phy_retrain_ok(s_phy_retrain_ok),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awuser(awuser),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wuser(wuser),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_ruser(ruser),
      .s_apb_psel(apb_psel),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite(apb_pwrite),
      .s_apb_paddr(apb_paddr),
      .s_apb_pwdata(apb_pwdata),
      .s_apb_pstrb(apb_pstrb),
      .s_apb_pprot(apb_pprot),
      .s_apb_pready(apb_pready),
      .s_apb_prdata(apb_prdata),
      .s_apb_pslverr(apb_pslverr),
      .irq(irq)
  );

  for (genvar c = 0; c < CLUSTERS; c++) begin : g_cluster
    kmr_cluster_model #(
        .SOCKET (SOCKET),
        .CLUSTER(c)
    ) u_cluster (
        .clk(clk),
        .rst(rst),
        .m_req_valid(req_valid[c]),
        .m_req_msg(req_msg[c*REQ_W+:REQ_W]),
        .m_req_credit(req_credit[c]),
        .m_rsp_valid(rspu_valid[c]),
        .m_rsp_msg(rspu_msg[c*RSPU_W+:RSPU_W]),
        .m_rsp_credit(rspu_credit[c]),
        .m_dat_valid(datu_valid[c]),
        .m_dat_msg(datu_msg[c*DATU_W+:DATU_W]),
        .m_dat_credit(datu_credit[c]),
        .s_snp_valid(snp_valid[c]),
        .s_snp_msg(snp_msg[c*SNP_W+:SNP_W]),
        .s_snp_credit(snp_credit[c]),
        .s_rsp_valid(rspd_valid[c]),
        .s_rsp_msg(rspd_msg[c*RSPD_W+:RSPD_W]),
        .s_rsp_credit(rspd_credit[c]),
        .s_dat_valid(datd_valid[c]),
        .s_dat_msg(datd_msg[c*DATD_W+:DATD_W]),
        .s_dat_credit(datd_credit[c])
    );

    // commands from the test, then the published state
    always @(posedge clk) begin
      command_t command;
      cluster_status_t status;
      bit excluded;
      while (cluster_commands[SOCKET][c].size() != 0) begin
        command = cluster_commands[SOCKET][c].pop_front();
        case (command.kind)
          CMD_LOAD: u_cluster.load(command.core, command.line);
          CMD_STORE: u_cluster.store(command.core, command.line);
          CMD_EVICT: u_cluster.evict(command.core, command.line);
          CMD_STALL:
          u_cluster.stall(command.core, command.value[0], command.value[1], command.value[2]);
          CMD_POOL: u_cluster.set_pool(cluster_pool[SOCKET][c]);
          CMD_RANDOM: u_cluster.start_random(command.value);
          CMD_KNOB:
          case (command.knob)
            KNOB_ISSUE_PERCENT: u_cluster.issue_percent = command.value;
            KNOB_LOAD_PERCENT: u_cluster.load_percent = command.value;
            KNOB_STORE_PERCENT: u_cluster.store_percent = command.value;
            KNOB_CAPACITY: u_cluster.capacity = command.value;
            KNOB_PER_CORE_LIMIT: u_cluster.per_core_limit = command.value;
            KNOB_LATENCY_LIMIT: u_cluster.latency_limit = command.value;
            KNOB_SNP_CREDITS: u_cluster.down_credits[0] = command.value;
            KNOB_RSP_CREDITS: u_cluster.down_credits[1] = command.value;
            KNOB_DAT_CREDITS: u_cluster.down_credits[2] = command.value;
            KNOB_CREDIT_SKIP: u_cluster.down_credit_skip_percent = command.value;
            KNOB_SNOOP_DELAY_MIN: u_cluster.snoop_delay_min = command.value;
            KNOB_SNOOP_DELAY_MAX: u_cluster.snoop_delay_max = command.value;
            KNOB_FORWARD_DELAY: u_cluster.forward_delay = command.value;
            KNOB_SNOOP_CREDIT_HOLD: u_cluster.snoop_credit_hold = command.value != 0;
            KNOB_ALLOW_ERRORS: u_cluster.allow_errors = command.value != 0;
            KNOB_VERBOSE: u_cluster.verbose = command.value != 0;
            KNOB_FORWARD_JITTER: u_cluster.forward_jitter = command.value;
            KNOB_ACK_JITTER: u_cluster.ack_jitter = command.value;
            default: u_cluster.dat_shuffle_window = command.value;
          endcase
          CMD_CASE:
          fork
            u_cluster.run_case(kmr_sys_case_holder::reader);
          join_none
          default: u_cluster.report();
        endcase
      end
      // copies of the tracked cores for the inclusion check
      if (snapshot_done[SOCKET][c] != snapshot_request) begin
        for (int core = 0; core < CORES; core++) begin
          line_t line;
          copy_t copy;
          if (u_cluster.excluded[core] || u_cluster.cache[core].num() == 0) continue;
          void'(u_cluster.cache[core].first(line));
          do begin
            copy = '{
                socket: SOCKET,
                cluster: c,
                core: core,
                line: line,
                state: u_cluster.cache[core][line].state
            };
            if (copy.state != CORE_I) copies.push_back(copy);
          end while (u_cluster.cache[core].next(
              line
          ) != 0);
        end
        snapshot_done[SOCKET][c] = snapshot_request;
      end
      excluded = 1'b0;
      status.outstanding = 0;
      for (int core = 0; core < CORES; core++) begin
        excluded |= u_cluster.excluded[core];
        if (!u_cluster.excluded[core]) status.outstanding += u_cluster.outstanding[core];
      end
      status.idle = u_cluster.idle();
      status.excluded_any = excluded;
      status.req_credits = u_cluster.req_credits;
      status.rsp_credits = u_cluster.rsp_credits;
      status.dat_credits = u_cluster.dat_credits;
      status.completions = u_cluster.latency_count;
      status.latency_max = u_cluster.latency_max;
      status.fills = u_cluster.fills;
      status.grants = u_cluster.grants;
      status.error_completions = u_cluster.error_completions;
      status.poisoned_fills = u_cluster.poisoned_fills;
      status.requests = u_cluster.requests_sent[0] + u_cluster.requests_sent[1] +
          u_cluster.requests_sent[2] + u_cluster.requests_sent[3];
      status.loads = u_cluster.loads;
      status.stores = u_cluster.stores;
      status.evicts = u_cluster.evicts;
      status.forwards = u_cluster.forwards_sent;
      status.snoops_from_invalid = u_cluster.snoops_from_invalid;
      cluster_status[SOCKET][c] = status;
    end

    // port monitor
    longint request_cycle[IDS];
    line_t  request_line [IDS];
    always @(posedge clk) begin
      logic [REQ_W-1:0] req;
      logic [SNP_W-1:0] snp;
      logic [RSPU_W-1:0] rspu;
      logic [DATU_W-1:0] datu;
      logic [RSPD_W-1:0] rspd;
      logic [DATD_W-1:0] datd;
      port_event_t entry;
      forward_sample_t sample;
      int reqid;
      longint now;

      now = cycle_now();
      if (rst) begin
        socket_status[SOCKET].first_credit[c] = -1;
        socket_status[SOCKET].first_request[c] = -1;
        socket_status[SOCKET].requests[c] = 0;
      end else begin
        if (req_credit[c] && socket_status[SOCKET].first_credit[c] < 0)
          socket_status[SOCKET].first_credit[c] = now;
        entry = '{default: 0};
        entry.socket = SOCKET;
        entry.cluster = c;
        entry.cycle = now;

        if (req_valid[c] === 1'b1) begin
          req = req_msg[c*REQ_W+:REQ_W];
          reqid = int'(req[`KMR_CREQ_REQID]);
          request_cycle[reqid] = now;
          request_line[reqid] = req[`KMR_CREQ_LINE];
          socket_status[SOCKET].requests[c]++;
          if (socket_status[SOCKET].first_request[c] < 0)
            socket_status[SOCKET].first_request[c] = now;
          if (log_enable) begin
            entry.channel = CH_REQ;
            entry.op = int'(req[`KMR_CREQ_OP]);
            entry.core = int'(req[`KMR_CREQ_CORE]);
            entry.id = reqid;
            entry.line = req[`KMR_CREQ_LINE];
            port_log.push_back(entry);
          end
        end

        if (snp_valid[c] === 1'b1) begin
          snp   = snp_msg[c*SNP_W+:SNP_W];
          reqid = int'(snp[`KMR_CSNP_REQID]);
          if (log_enable && (int'(snp[`KMR_CSNP_OP]) == OP_SNP_FWD_SHARED ||
                             int'(snp[`KMR_CSNP_OP]) == OP_SNP_FWD_UNIQUE) &&
              request_line[reqid] == snp[`KMR_CSNP_LINE]) begin
            sample.socket = SOCKET;
            sample.cluster = c;
            sample.op = int'(snp[`KMR_CSNP_OP]);
            sample.line = snp[`KMR_CSNP_LINE];
            sample.request_cycle = request_cycle[reqid];
            sample.snoop_cycle = now;
            forward_samples.push_back(sample);
          end
          if (log_enable) begin
            entry.channel = CH_SNP;
            entry.op = int'(snp[`KMR_CSNP_OP]);
            entry.core = int'(snp[`KMR_CSNP_CORE]);
            entry.id = int'(snp[`KMR_CSNP_SNPID]);
            entry.req_core = int'(snp[`KMR_CSNP_REQ_CORE]);
            entry.line = snp[`KMR_CSNP_LINE];
            port_log.push_back(entry);
          end
        end

        if (log_enable && rspu_valid[c] === 1'b1) begin
          rspu = rspu_msg[c*RSPU_W+:RSPU_W];
          entry.channel = CH_RSPU;
          entry.op = int'(rspu[`KMR_CRSPU_OP]);
          entry.core = int'(rspu[`KMR_CRSPU_CORE]);
          entry.id = int'(rspu[`KMR_CRSPU_ID]);
          entry.state = int'(rspu[`KMR_CRSPU_STATE]);
          entry.line = '0;
          port_log.push_back(entry);
        end

        if (log_enable && datu_valid[c] === 1'b1) begin
          datu = datu_msg[c*DATU_W+:DATU_W];
          entry.channel = CH_DATU;
          entry.op = int'(datu[`KMR_CDATU_WB]);
          entry.core = 0;
          entry.id = int'(datu[`KMR_CDATU_ID]);
          entry.poison = datu[`KMR_CDATU_POISON];
          entry.beat = datu[`KMR_CDATU_BEAT];
          port_log.push_back(entry);
        end

        if (log_enable && rspd_valid[c] === 1'b1) begin
          rspd = rspd_msg[c*RSPD_W+:RSPD_W];
          reqid = int'(rspd[`KMR_CRSPD_REQID]);
          entry.channel = CH_RSPD;
          entry.op = int'(rspd[`KMR_CRSPD_OP]);
          entry.core = int'(rspd[`KMR_CRSPD_CORE]);
          entry.id = reqid;
          entry.state = int'(rspd[`KMR_CRSPD_STATE]);
          entry.error = rspd[`KMR_CRSPD_ERR];
          entry.line = request_line[reqid];
          entry.poison = 1'b0;
          entry.beat = 1'b0;
          port_log.push_back(entry);
        end

        if (log_enable && datd_valid[c] === 1'b1) begin
          datd = datd_msg[c*DATD_W+:DATD_W];
          reqid = int'(datd[`KMR_CDATD_REQID]);
          entry.channel = CH_DATD;
          entry.op = 0;
          entry.core = int'(datd[`KMR_CDATD_CORE]);
          entry.id = reqid;
          entry.state = int'(datd[`KMR_CDATD_STATE]);
          entry.error = datd[`KMR_CDATD_ERR];
          entry.poison = datd[`KMR_CDATD_POISON];
          entry.beat = datd[`KMR_CDATD_BEAT];
          entry.line = request_line[reqid];
          port_log.push_back(entry);
        end
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_memory
    kmr_axi_mem_model #(
        .SOCKET(SOCKET),
        .PORT  (p)
    ) u_memory (
        .clk(clk),
        .rst(rst),
        .s_axi_awvalid(awvalid[p]),
        .s_axi_awready(awready[p]),
        .s_axi_awid(awid[p*ID_W+:ID_W]),
        .s_axi_awaddr(awaddr[p*ADDR_W+:ADDR_W]),
        .s_axi_awlen(awlen[p*8+:8]),
        .s_axi_awsize(awsize[p*3+:3]),
        .s_axi_awburst(awburst[p*2+:2]),
        .s_axi_awuser(awuser[p]),
        .s_axi_wvalid(wvalid[p]),
        .s_axi_wready(wready[p]),
        .s_axi_wdata(wdata[p*DATA_W+:DATA_W]),
        .s_axi_wstrb(wstrb[p*32+:32]),
        .s_axi_wlast(wlast[p]),
        .s_axi_wuser(wuser[p]),
        .s_axi_bvalid(bvalid[p]),
        .s_axi_bready(bready[p]),
        .s_axi_bid(bid[p*ID_W+:ID_W]),
        .s_axi_bresp(bresp[p*2+:2]),
        .s_axi_arvalid(arvalid[p]),
        .s_axi_arready(arready[p]),
        .s_axi_arid(arid[p*ID_W+:ID_W]),
        .s_axi_araddr(araddr[p*ADDR_W+:ADDR_W]),
        .s_axi_arlen(arlen[p*8+:8]),
        .s_axi_arsize(arsize[p*3+:3]),
        .s_axi_arburst(arburst[p*2+:2]),
        .s_axi_rvalid(rvalid[p]),
        .s_axi_rready(rready[p]),
        .s_axi_rid(rid[p*ID_W+:ID_W]),
        .s_axi_rdata(rdata[p*DATA_W+:DATA_W]),
        .s_axi_rresp(rresp[p*2+:2]),
        .s_axi_rlast(rlast[p]),
        .s_axi_ruser(ruser[p])
    );

    always @(posedge clk) begin
      memory_command_t command;
      memory_status_t  status;
      while (memory_commands[SOCKET][p].size() != 0) begin
        command = memory_commands[SOCKET][p].pop_front();
        case (command.knob)
          MEM_READ_LATENCY: u_memory.read_latency = command.value;
          MEM_READ_JITTER: u_memory.read_jitter = command.value;
          MEM_WRITE_LATENCY: u_memory.write_latency = command.value;
          MEM_WRITE_JITTER: u_memory.write_jitter = command.value;
          MEM_READY_PERCENT: u_memory.ready_percent = command.value;
          MEM_INTERLEAVE: u_memory.interleave = command.value;
          MEM_REORDER: u_memory.reorder = command.value != 0;
          MEM_STALE_READS: u_memory.stale_reads = command.value != 0;
          MEM_CHECK_READ_AFTER_WRITE: u_memory.check_read_after_write = command.value != 0;
          MEM_ALLOW_ERRORS: u_memory.allow_errors = command.value != 0;
          default: u_memory.report();
        endcase
      end
      status.idle = u_memory.idle();
      status.reads = u_memory.reads;
      status.writes = u_memory.writes;
      status.stale_served = u_memory.stale_served;
      status.poisoned_writes = u_memory.poisoned_writes;
      memory_status[SOCKET][p] = status;
    end
  end

  // backdoor poison of a line in this socket's memory
  function automatic bit [1:0] memory_poison(line_t line);
    if (slice_of(line) % 2 == 0) return g_memory[0].u_memory.poison_of(line);
    return g_memory[1].u_memory.poison_of(line);
  endfunction

  function automatic void poison_memory(line_t line);
    if (slice_of(line) % 2 == 0) g_memory[0].u_memory.poison_line(line);
    else g_memory[1].u_memory.poison_line(line);
  endfunction

  kmr_apb_driver u_apb (
      .clk(clk),
      .rst(rst),
      .m_apb_psel(apb_psel),
      .m_apb_penable(apb_penable),
      .m_apb_pwrite(apb_pwrite),
      .m_apb_paddr(apb_paddr),
      .m_apb_pwdata(apb_pwdata),
      .m_apb_pstrb(apb_pstrb),
      .m_apb_pprot(apb_pprot),
      .m_apb_pready(apb_pready),
      .m_apb_prdata(apb_prdata),
      .m_apb_pslverr(apb_pslverr)
  );

  // register accesses queued by the test, one at a time
  initial begin
    apb_request request;
    bit [`KMR_APB_DATA_W-1:0] read_data;
    bit error;
    forever begin
      @(posedge clk);
      while (apb_queue[SOCKET].size() != 0) begin
        request = apb_queue[SOCKET].pop_front();
        u_apb.transfer(request.write, request.address, request.data, 4'hf, read_data, error);
        request.read_data = read_data;
        request.error = error;
        request.done = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    socket_status[SOCKET].irq <= irq;
    socket_status[SOCKET].in_reset <= rst;
  end

endmodule
