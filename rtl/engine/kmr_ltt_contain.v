`include "kmr_defs.vh"

module kmr_ltt_contain #(
    parameter ENTRIES  = `KMR_LTT_ENTRIES,
    parameter COMMON_W = 1,
    parameter WAIT_W   = 17
) (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [23:0] cfg_timeout_core,

    // step of the core timeout and its limit in steps, zero when off
    output m_tick,
    output [WAIT_W-1:0] m_wait_limit,

    // entries that owe a message of a contained core, {hit, beat, data, holder, kind} of it
    input [ENTRIES-1:0] s_forge,
    input [ENTRIES*(`KMR_CLUSTER_W+`KMR_CORE_W+5)-1:0] s_forge_fields,
    input [ENTRIES*COMMON_W-1:0] s_common,

    // expired entries and the cores they waited for
    input [ENTRIES-1:0] s_timeout,
    input [ENTRIES*(`KMR_CLUSTER_W+`KMR_CORE_W)-1:0] s_timeout_holder,
    input [ENTRIES*`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain_request,
    output [ENTRIES-1:0] m_timeout_taken,

    // entries with a lost line to report
    input  [ENTRIES-1:0] s_lost,
    output [ENTRIES-1:0] m_lost_taken,

    // made-up RSP up messages and DAT up beats
    output m_rsp_valid,
    input m_rsp_ready,
    output [`KMR_CLUSTER_W-1:0] m_rsp_cluster,
    output [`KMR_CRSPU_W-1:0] m_rsp_msg,
    output m_dat_valid,
    input m_dat_ready,
    output [$clog2(ENTRIES)-1:0] m_dat_index,
    output m_dat_beat,

    // reports
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_contain_core,
    output m_timeout_valid,
    input m_timeout_ready,
    output [`KMR_CLUSTER_W-1:0] m_timeout_cluster,
    output [`KMR_CORE_W-1:0] m_timeout_core,
    output [`KMR_LINE_W-1:0] m_timeout_line,
    output m_lost_valid,
    input m_lost_ready,
    output [`KMR_LINE_W-1:0] m_lost_line
);

  localparam INDEX_W = $clog2(ENTRIES);
  localparam HOLDERS = `KMR_CLUSTERS * `KMR_CORES;
  localparam HOLDER_W = `KMR_CLUSTER_W + `KMR_CORE_W;
  localparam FORGE_W = HOLDER_W + 5;
  localparam LINE_W = `KMR_LINE_W;
  localparam C_REQID = LINE_W + `KMR_CLUSTER_W + `KMR_CORE_W;

  localparam [1:0] FORGE_ANSWER = 2'd0;
  localparam [1:0] FORGE_COMPACK = 2'd1;
  localparam [1:0] FORGE_WBHDR = 2'd2;
  localparam [1:0] FORGE_BEAT = 2'd3;

  // Waits are counted in steps of 256 cycles against ceil(TO_CORE / 256) + 1 steps, so an entry
  // times out between TO_CORE and TO_CORE + 512 cycles after its wait began.
  reg [7:0] tick_count_reg;
  reg tick_reg;
  reg [WAIT_W-1:0] wait_limit_reg;

  always @(posedge clk) begin
    if (rst) begin
      tick_count_reg <= 8'd0;
      tick_reg <= 1'b0;
      wait_limit_reg <= {WAIT_W{1'b0}};
    end else begin
      tick_count_reg <= tick_count_reg + 1'b1;
      tick_reg <= &tick_count_reg;
      wait_limit_reg <= |cfg_timeout_core ? {1'b0, cfg_timeout_core[23:8]}
          + {{(WAIT_W - 1) {1'b0}}, |cfg_timeout_core[7:0]} + 1'b1 : {WAIT_W{1'b0}};
    end
  end

  assign m_tick = tick_reg;
  assign m_wait_limit = wait_limit_reg;

  // containment requests of every entry that expired in the cycle
  kmr_or_merge #(
      .COUNT(ENTRIES),
      .WIDTH(HOLDERS)
  ) u_contain (
      .clk(clk),
      .rst(rst),
      .s_fields(s_contain_request),
      .m_merged(m_contain_core)
  );

  // timeout reports
  wire timeout_any;
  wire [ENTRIES-1:0] timeout_grant;
  wire [INDEX_W-1:0] timeout_index;
  wire [HOLDER_W-1:0] timeout_holder;
  wire [COMMON_W-1:0] timeout_common;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_timeout_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_timeout),
      .s_accept(m_timeout_ready),
      .m_valid(timeout_any),
      .m_grant(timeout_grant),
      .m_index(timeout_index)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (HOLDER_W)
  ) u_timeout_holder (
      .s_one_hot(timeout_grant),
      .s_vector (s_timeout_holder),
      .m_value  (timeout_holder)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W)
  ) u_timeout_common (
      .s_one_hot(timeout_grant),
      .s_vector (s_common),
      .m_value  (timeout_common)
  );

  assign m_timeout_valid = timeout_any;
  assign m_timeout_cluster = timeout_holder[`KMR_CORE_W+:`KMR_CLUSTER_W];
  assign m_timeout_core = timeout_holder[0+:`KMR_CORE_W];
  assign m_timeout_line = timeout_common[0+:LINE_W];
  assign m_timeout_taken = timeout_grant & {ENTRIES{m_timeout_ready}};

  // lost-line reports
  wire lost_any;
  wire [ENTRIES-1:0] lost_grant;
  wire [INDEX_W-1:0] lost_index;
  wire [COMMON_W-1:0] lost_common;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_lost_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_lost),
      .s_accept(m_lost_ready),
      .m_valid(lost_any),
      .m_grant(lost_grant),
      .m_index(lost_index)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W)
  ) u_lost_common (
      .s_one_hot(lost_grant),
      .s_vector (s_common),
      .m_value  (lost_common)
  );

  assign m_lost_valid = lost_any;
  assign m_lost_line  = lost_common[0+:LINE_W];
  assign m_lost_taken = lost_grant & {ENTRIES{m_lost_ready}};

  // One made-up message per cycle, registered ahead of the event path. The entry whose message
  // waits in the register takes no part in the arbitration, because its owed state changes only
  // when that message is taken.
  wire forge_any;
  wire [ENTRIES-1:0] forge_grant;
  wire [INDEX_W-1:0] forge_index;
  wire [FORGE_W-1:0] forge_fields;
  wire [COMMON_W-1:0] forge_common;
  wire forge_taken;
  wire forge_load;
  reg forge_valid_reg;
  reg [ENTRIES-1:0] forge_hot_reg;
  reg forge_dat_reg;
  reg [INDEX_W-1:0] forge_index_reg;
  reg forge_beat_reg;
  reg [`KMR_CLUSTER_W-1:0] forge_cluster_reg;
  reg [`KMR_CRSPU_W-1:0] forge_msg_reg;

  kmr_rr_arb #(
      .N(ENTRIES)
  ) u_forge_arb (
      .clk(clk),
      .rst(rst),
      .s_request(s_forge & ~(forge_hot_reg &{ENTRIES{forge_valid_reg}})),
      .s_accept(forge_load),
      .m_valid(forge_any),
      .m_grant(forge_grant),
      .m_index(forge_index)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (FORGE_W)
  ) u_forge_fields (
      .s_one_hot(forge_grant),
      .s_vector (s_forge_fields),
      .m_value  (forge_fields)
  );

  kmr_ltt_select #(
      .ENTRIES(ENTRIES),
      .WIDTH  (COMMON_W)
  ) u_forge_common (
      .s_one_hot(forge_grant),
      .s_vector (s_common),
      .m_value  (forge_common)
  );

  wire [1:0] forge_kind;
  wire [HOLDER_W-1:0] forge_holder;
  wire forge_data;
  wire forge_beat;
  wire forge_hit;
  wire forge_answer;
  reg [`KMR_CRSPU_W-1:0] rsp_msg;

  assign {forge_hit, forge_beat, forge_data, forge_holder, forge_kind} = forge_fields;
  assign forge_answer = forge_kind == FORGE_ANSWER;
  assign forge_taken = forge_valid_reg & (forge_dat_reg ? m_dat_ready : m_rsp_ready);
  assign forge_load = forge_any & (~forge_valid_reg | forge_taken);

  // a contained holder of an owned line is taken to have held it dirty
  always @* begin
    rsp_msg = {`KMR_CRSPU_W{1'b0}};
    rsp_msg[`KMR_CRSPU_CORE] = forge_holder[0+:`KMR_CORE_W];
    if (forge_answer) begin
      rsp_msg[`KMR_CRSPU_ID] = {
        slice_id, {(`KMR_SNPID_W - `KMR_SLICE_W - INDEX_W) {1'b0}}, forge_index
      };
      rsp_msg[`KMR_CRSPU_STATE] = `KMR_CORE_I;
      rsp_msg[`KMR_CRSPU_DIRTY] = forge_data;
      rsp_msg[`KMR_CRSPU_OP] = forge_data ? `KMR_OP_SNP_RESP_DATA : `KMR_OP_SNP_RESP;
      rsp_msg[`KMR_CRSPU_HIT] = forge_data | forge_hit;
    end else begin
      rsp_msg[`KMR_CRSPU_ID] = {3'b000, forge_common[C_REQID+:`KMR_REQID_W]};
      rsp_msg[`KMR_CRSPU_CANCEL] = (forge_kind == FORGE_WBHDR) & ~forge_data;
      rsp_msg[`KMR_CRSPU_OP] = (forge_kind == FORGE_COMPACK) ? `KMR_OP_COMP_ACK : `KMR_OP_WB_DATA;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      forge_valid_reg <= 1'b0;
    end else begin
      forge_valid_reg <= forge_load | forge_valid_reg & ~forge_taken;
    end
    if (forge_load) begin
      forge_hot_reg <= forge_grant;
      forge_dat_reg <= forge_kind == FORGE_BEAT;
      forge_index_reg <= forge_index;
      forge_beat_reg <= forge_beat;
      forge_cluster_reg <= forge_holder[`KMR_CORE_W+:`KMR_CLUSTER_W];
      forge_msg_reg <= rsp_msg;
    end
  end

  assign m_rsp_valid = forge_valid_reg & ~forge_dat_reg;
  assign m_rsp_cluster = forge_cluster_reg;
  assign m_rsp_msg = forge_msg_reg;
  assign m_dat_valid = forge_valid_reg & forge_dat_reg;
  assign m_dat_index = forge_index_reg;
  assign m_dat_beat = forge_beat_reg;

  wire unused_contain;
  assign unused_contain = ^{
    timeout_index,
    lost_index,
    lost_common[COMMON_W-1:LINE_W],
    forge_common[COMMON_W-1:C_REQID+`KMR_REQID_W],
    forge_common[C_REQID-1:0],
    timeout_common[COMMON_W-1:LINE_W]
  };

endmodule
