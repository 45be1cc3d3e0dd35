`include "kmr_defs.vh"

module kmr_ltt_port #(
    parameter ENTRIES = `KMR_LTT_ENTRIES
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_CLUSTER_W-1:0] s_port,

    // entry fields: snoop targets in this port, {op, core, cluster} of the special snoop,
    // {src_tag, link, reqid, core, cluster, line} and {op, err, state} of the completion
    input [ENTRIES*`KMR_CORES-1:0] s_snoop,
    input [ENTRIES*(`KMR_CSNP_OP_W+`KMR_CORE_W+`KMR_CLUSTER_W)-1:0] s_spec,
    input [ENTRIES*(`KMR_TAG_W+`KMR_LINK_W+`KMR_REQID_W+`KMR_CORE_W+`KMR_CLUSTER_W+`KMR_LINE_W)-1:0] s_common,
    input [ENTRIES-1:0] s_rsp_request,
    input [ENTRIES*(`KMR_CRSPD_OP_W+1+`KMR_CORE_ST_W)-1:0] s_rsp_fields,
    input [ENTRIES-1:0] s_done_request,
    input [`KMR_CORES-1:0] s_contain,

    output m_snp_valid,
    input m_snp_ready,
    output [`KMR_CSNP_W-1:0] m_snp_msg,
    output m_snp_sent,
    output [$clog2(ENTRIES)-1:0] m_snp_index,
    output [`KMR_CORE_W-1:0] m_snp_core,

    output m_rsp_valid,
    input m_rsp_ready,
    output [`KMR_CRSPD_W-1:0] m_rsp_msg,
    output m_rsp_sent,
    output [$clog2(ENTRIES)-1:0] m_rsp_index,

    output m_done_valid,
    output [`KMR_REQID_W-1:0] m_done_reqid,
    output m_done_sent,
    output [$clog2(ENTRIES)-1:0] m_done_index
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam CORES = `KMR_CORES;
  localparam LINE_W = `KMR_LINE_W;
  localparam SPEC_W = `KMR_CSNP_OP_W + `KMR_CORE_W + `KMR_CLUSTER_W;
  localparam C_CORE = LINE_W + `KMR_CLUSTER_W;
  localparam C_REQID = C_CORE + `KMR_CORE_W;
  localparam COMMON_W = C_REQID + `KMR_REQID_W + `KMR_LINK_W + `KMR_TAG_W;
  localparam RSP_W = `KMR_CRSPD_OP_W + 1 + `KMR_CORE_ST_W;

  function [`KMR_CORE_W-1:0] lowest_core;
    input [CORES-1:0] vector;
    integer position;
    begin
      lowest_core = {`KMR_CORE_W{1'b0}};
      for (position = CORES - 1; position >= 0; position = position - 1) begin
        if (vector[position]) begin
          lowest_core = position[`KMR_CORE_W-1:0];
        end
      end
    end
  endfunction

  // snoops, one core of the picked entry at a time
  wire [ENTRIES-1:0] snp_request;
  wire snp_any;
  wire [ENTRIES-1:0] snp_grant;
  wire [INDEX_W-1:0] snp_pick;
  wire snp_load;
  wire [CORES-1:0] targets;
  wire [SPEC_W-1:0] spec;
  wire [COMMON_W-1:0] snp_common;
  wire [`KMR_CORE_W-1:0] target;
  wire special;
  wire [`KMR_CSNP_OP_W-1:0] snoop_op;
  wire forwarding;
  reg snp_valid_reg;
  reg [`KMR_CSNP_W-1:0] snp_msg_reg;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_request
      assign snp_request[entry] = |s_snoop[entry*CORES+:CORES];
    end
  endgenerate

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_snp_arb (
      .clk(clk),
      .rst(rst),
      .s_request(snp_request),
      .s_accept(snp_load),
      .m_valid(snp_any),
      .m_grant(snp_grant),
      .m_index(snp_pick)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (CORES)
  ) u_snp_targets (
      .s_one_hot(snp_grant),
      .s_vector (s_snoop),
      .m_value  (targets)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (SPEC_W)
  ) u_snp_spec (
      .s_one_hot(snp_grant),
      .s_vector (s_spec),
      .m_value  (spec)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W)
  ) u_snp_common (
      .s_one_hot(snp_grant),
      .s_vector (s_common),
      .m_value  (snp_common)
  );

  assign target = lowest_core(targets);
  assign special = (spec[0+:`KMR_CLUSTER_W] == s_port)
      & (spec[`KMR_CLUSTER_W+:`KMR_CORE_W] == target);
  assign snoop_op = special ? spec[SPEC_W-1-:`KMR_CSNP_OP_W] : `KMR_OP_SNP_INV;
  assign forwarding = (snoop_op == `KMR_OP_SNP_FWD_SHARED) | (snoop_op == `KMR_OP_SNP_FWD_UNIQUE);
  // A snoop that waits here when its core is contained is withdrawn, and its answer is made up.
  // The cycle without valid tells the port that the next snoop is a new one.
  wire snp_drop;

  assign snp_drop = snp_valid_reg & s_contain[snp_msg_reg[`KMR_CSNP_CORE]];
  assign snp_load = snp_any & (~snp_valid_reg | m_snp_ready | snp_drop);

  always @(posedge clk) begin
    if (rst) begin
      snp_valid_reg <= 1'b0;
    end else if (snp_load) begin
      snp_valid_reg <= 1'b1;
    end else if (m_snp_ready | snp_drop) begin
      snp_valid_reg <= 1'b0;
    end
    if (snp_load) begin
      snp_msg_reg <= {
        snoop_op,
        target,
        forwarding ? snp_common[C_CORE+:`KMR_CORE_W] : {`KMR_CORE_W{1'b0}},
        forwarding ? snp_common[C_REQID+:`KMR_REQID_W] : {`KMR_REQID_W{1'b0}},
        slice_id,
        {(`KMR_SNPID_W - `KMR_SLICE_W - INDEX_W) {1'b0}},
        snp_pick,
        snp_common[0+:LINE_W]
      };
    end
  end

  assign m_snp_valid = snp_valid_reg & ~snp_drop;
  assign m_snp_msg   = snp_msg_reg;
  assign m_snp_sent  = snp_load;
  assign m_snp_index = snp_pick;
  assign m_snp_core  = target;

  // completions
  wire rsp_any;
  wire [ENTRIES-1:0] rsp_grant;
  wire [INDEX_W-1:0] rsp_pick;
  wire rsp_load;
  wire [RSP_W-1:0] rsp_fields;
  wire [COMMON_W-1:0] rsp_common;
  reg rsp_valid_reg;
  reg [`KMR_CRSPD_W-1:0] rsp_msg_reg;
  reg [INDEX_W-1:0] rsp_index_reg;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_rsp_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_rsp_request),
      .s_accept(rsp_load),
      .m_valid(rsp_any),
      .m_grant(rsp_grant),
      .m_index(rsp_pick)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (RSP_W)
  ) u_rsp_fields (
      .s_one_hot(rsp_grant),
      .s_vector (s_rsp_fields),
      .m_value  (rsp_fields)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W)
  ) u_rsp_common (
      .s_one_hot(rsp_grant),
      .s_vector (s_common),
      .m_value  (rsp_common)
  );

  assign rsp_load = rsp_any & (~rsp_valid_reg | m_rsp_ready);

  always @(posedge clk) begin
    if (rst) begin
      rsp_valid_reg <= 1'b0;
    end else if (rsp_load) begin
      rsp_valid_reg <= 1'b1;
    end else if (m_rsp_ready) begin
      rsp_valid_reg <= 1'b0;
    end
    if (rsp_load) begin
      rsp_msg_reg <= {
        rsp_fields, rsp_common[C_CORE+:`KMR_CORE_W], rsp_common[C_REQID+:`KMR_REQID_W]
      };
    end
  end

  assign m_rsp_valid = rsp_valid_reg;
  assign m_rsp_msg   = rsp_msg_reg;
  assign m_rsp_sent  = rsp_load;
  assign m_rsp_index = rsp_pick;

  // a request ends only once its Comp or WbGo has left, so its done never overtakes it
  always @(posedge clk) begin
    if (rst) begin
      rsp_index_reg <= {INDEX_W{1'b0}};
    end else if (rsp_load) begin
      rsp_index_reg <= rsp_pick;
    end
  end

  wire [ENTRIES-1:0] rsp_held;
  wire [ENTRIES-1:0] done_ready;

  assign rsp_held   = {{(ENTRIES - 1) {1'b0}}, rsp_valid_reg & ~m_rsp_ready} << rsp_index_reg;
  assign done_ready = s_done_request & ~s_rsp_request & ~rsp_held;

  // request ended at the port
  wire done_any;
  wire [ENTRIES-1:0] done_grant;
  wire [INDEX_W-1:0] done_pick;
  wire [COMMON_W-1:0] done_common;
  reg done_valid_reg;
  reg [`KMR_REQID_W-1:0] done_reqid_reg;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_done_arb (
      .clk(clk),
      .rst(rst),
      .s_request(done_ready),
      .s_accept(done_any),
      .m_valid(done_any),
      .m_grant(done_grant),
      .m_index(done_pick)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W)
  ) u_done_common (
      .s_one_hot(done_grant),
      .s_vector (s_common),
      .m_value  (done_common)
  );

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= done_any;
    end
    done_reqid_reg <= done_common[C_REQID+:`KMR_REQID_W];
  end

  assign m_done_valid = done_valid_reg;
  assign m_done_reqid = done_reqid_reg;
  assign m_done_sent  = done_any;
  assign m_done_index = done_pick;

  wire unused_port;
  assign unused_port = ^{
    snp_common[LINE_W+:`KMR_CLUSTER_W],
    snp_common[COMMON_W-1:C_REQID+`KMR_REQID_W],
    rsp_common[C_CORE-1:0],
    rsp_common[COMMON_W-1:C_REQID+`KMR_REQID_W],
    done_common[C_REQID-1:0],
    done_common[COMMON_W-1:C_REQID+`KMR_REQID_W]
  };

endmodule
