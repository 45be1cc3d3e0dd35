`include "kmr_defs.vh"

module kmr_ltt_entry_round #(
    parameter SNOOP = 0
) (
    input clk,
    input rst,

    // start of a round by a decision or an eviction
    input s_start,
    input s_alloc_evict,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_alloc_targets,
    input s_alloc_owned,
    input [`KMR_SF_WAY_W-1:0] s_alloc_way,
    input [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] d_way,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] d_presence,
    input [`KMR_CLUSTERS-1:0] d_busy,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] d_snoop,
    input [`KMR_CLUSTER_W-1:0] d_spec_cluster,
    input [`KMR_CORE_W-1:0] d_spec_core,
    input [`KMR_CSNP_OP_W-1:0] d_spec_op,
    input d_fwd_after,
    input d_escalated,
    input d_data_need,
    input [`KMR_CORE_ST_W-1:0] d_fill_state,
    input [`KMR_CRSPD_OP_W-1:0] d_rsp_op,
    input [`KMR_CORE_ST_W-1:0] d_rsp_state,
    input d_present,
    input d_owned,
    input d_rsp_err,

    // snoops sent, answers, data beats and grants
    input [`KMR_CLUSTERS-1:0] s_snp_sent,
    input [`KMR_CLUSTERS*`KMR_CORE_W-1:0] s_snp_sent_core,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain,
    input s_answer,
    input [`KMR_CLUSTER_W-1:0] s_answer_cluster,
    input [`KMR_CORE_W-1:0] s_answer_core,
    input [`KMR_CRSPU_OP_W-1:0] s_answer_op,
    input [`KMR_CORE_ST_W-1:0] s_answer_state,
    input s_answer_dirty,
    input s_answer_hit,
    input s_answer_evicting,
    input s_answer_forged,
    input s_beat,
    input s_beat_index,
    input s_grant,
    input s_grant_beat,
    input [1:0] s_grant_state,
    input s_grant_err,
    input s_missed_hold,

    // round state
    output [`KMR_CLUSTERS*`KMR_SF_WAY_W-1:0] m_way,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_presence,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_round_presence,
    output [`KMR_CLUSTERS-1:0] m_busy,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_snoop,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_wait,
    output [`KMR_CLUSTER_W-1:0] m_spec_cluster,
    output [`KMR_CORE_W-1:0] m_spec_core,
    output [`KMR_CSNP_OP_W-1:0] m_spec_op,
    output m_fwd_after,
    output m_missed,
    output m_quiet,
    output m_snoops_done,
    output m_target_failed,
    output m_sole_evicted,
    output m_data_expected,
    output [1:0] m_data_beats,
    output m_dirty,
    output [`KMR_CLUSTER_W+`KMR_CORE_W-1:0] m_data_holder,
    output m_escalated,
    output m_grant_in,
    output [1:0] m_grant_state,
    output m_grant_err,
    output m_data_need,
    output [`KMR_CORE_ST_W-1:0] m_fill_state,
    output [`KMR_CRSPD_OP_W-1:0] m_rsp_op,
    output [`KMR_CORE_ST_W-1:0] m_rsp_state,
    output m_present,
    output m_owned,
    output m_rsp_err
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam WAY_W = `KMR_SF_WAY_W;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam HOLDER_W = `KMR_CLUSTER_W + `KMR_CORE_W;

  // Decodes are written as compares, because Yosys share takes shifts by a signal as candidates
  // and cannot finish on the flattened table.
  function [HOLDERS-1:0] holder_decode;
    input [HOLDER_W-1:0] index;
    integer position;
    begin
      holder_decode = {HOLDERS{1'b0}};
      for (position = 0; position < HOLDERS; position = position + 1) begin
        holder_decode[position] = index == position[HOLDER_W-1:0];
      end
    end
  endfunction

  reg [CLUSTERS*WAY_W-1:0] way_reg;
  reg [HOLDERS-1:0] presence_reg;
  reg [HOLDERS-1:0] presence_next;
  reg [HOLDERS-1:0] round_presence_reg;
  reg [CLUSTERS-1:0] busy_reg;
  reg [HOLDERS-1:0] snoop_reg;
  reg [HOLDERS-1:0] snoop_next;
  reg [HOLDERS-1:0] wait_reg;
  reg [HOLDERS-1:0] wait_next;
  reg [`KMR_CLUSTER_W-1:0] spec_cluster_reg;
  reg [`KMR_CORE_W-1:0] spec_core_reg;
  reg [`KMR_CSNP_OP_W-1:0] spec_op_reg;
  reg fwd_after_reg;
  reg fwd_after_next;
  reg missed_reg;
  reg missed_next;
  reg escalated_reg;
  reg [1:0] grant_beats_reg;
  reg [1:0] grant_beats_next;
  reg [1:0] grant_state_reg;
  reg [1:0] grant_state_next;
  reg grant_err_reg;
  reg grant_err_next;
  reg [1:0] data_beats_reg;
  reg [1:0] data_beats_next;
  reg data_expected_reg;
  reg data_expected_next;
  reg dirty_reg;
  reg dirty_next;
  reg [HOLDER_W-1:0] data_holder_reg;
  reg [HOLDER_W-1:0] data_holder_next;
  reg data_need_reg;
  reg [`KMR_CORE_ST_W-1:0] fill_state_reg;
  reg [`KMR_CRSPD_OP_W-1:0] rsp_op_reg;
  reg [`KMR_CORE_ST_W-1:0] rsp_state_reg;
  reg present_reg;
  reg owned_reg;
  reg rsp_err_reg;

  wire quiet;
  wire snoops_done;
  wire [HOLDERS-1:0] answer_bit;
  wire [HOLDERS-1:0] spec_bit;
  wire [HOLDERS-1:0] sent_bits;
  wire target_answer;
  wire target_evicting;

  assign answer_bit = holder_decode({s_answer_cluster, s_answer_core});
  assign spec_bit   = holder_decode({spec_cluster_reg, spec_core_reg});

  genvar holder;
  generate
    for (holder = 0; holder < HOLDERS; holder = holder + 1) begin : g_sent
      localparam integer CLUSTER = holder / CORES;
      localparam integer CORE = holder % CORES;

      assign sent_bits[holder] = s_snp_sent[CLUSTER]
          & (s_snp_sent_core[CLUSTER*`KMR_CORE_W+:`KMR_CORE_W] == CORE[`KMR_CORE_W-1:0]);
    end
  endgenerate

  // every snoop sent and answered, and any data that an answer announced has landed
  assign snoops_done = ~|snoop_reg & ~|wait_reg;
  assign quiet = snoops_done & (~data_expected_reg | &data_beats_reg);

  // A data or forwarding target that answers without data leaves the read without its line.
  // When the target had sent Evict, the read is served as if it had never held the line.
  assign target_answer = s_answer & (SNOOP == 0) & (answer_bit == spec_bit)
      & (spec_op_reg != `KMR_OP_SNP_INV) & ((s_answer_op == `KMR_OP_SNP_RESP) | s_answer_forged);
  assign target_evicting = ~s_answer_forged & ~s_answer_hit & s_answer_evicting;

  always @* begin
    presence_next = presence_reg;
    snoop_next = snoop_reg & ~sent_bits;
    wait_next = wait_reg;
    fwd_after_next = fwd_after_reg;
    missed_next = missed_reg;
    grant_beats_next = grant_beats_reg;
    grant_state_next = grant_state_reg;
    grant_err_next = grant_err_reg;
    data_beats_next = data_beats_reg;
    data_expected_next = data_expected_reg;
    dirty_next = dirty_reg;
    data_holder_next = data_holder_reg;

    // snoop answers and data
    if (s_answer) begin
      wait_next = wait_next & ~answer_bit;
      if (s_answer_state == `KMR_CORE_I) begin
        presence_next = presence_next & ~answer_bit;
      end
      if (s_answer_op == `KMR_OP_SNP_RESP_DATA) begin
        data_expected_next = 1'b1;
        dirty_next = dirty_reg | s_answer_dirty;
        data_holder_next = {s_answer_cluster, s_answer_core};
      end
    end
    if (target_answer & target_evicting) begin
      missed_next = 1'b1;
    end
    if (s_beat) begin
      data_beats_next[s_beat_index] = 1'b1;
    end
    if (s_grant) begin
      grant_beats_next[s_grant_beat] = 1'b1;
      grant_state_next = s_grant_state;
      grant_err_next = s_grant_err;
    end

    // second phase after the invalidations
    if (fwd_after_reg & snoops_done) begin
      fwd_after_next = 1'b0;
      snoop_next = snoop_next | spec_bit;
      wait_next = wait_next | spec_bit;
    end

    // a read whose target missed repeats its lookup once every answer is in
    if (missed_reg & quiet & ~s_missed_hold) begin
      missed_next = 1'b0;
    end

    if (s_start) begin
      presence_next = d_presence;
      snoop_next = d_snoop;
      wait_next = d_snoop;
      fwd_after_next = d_fwd_after;
      missed_next = 1'b0;
      grant_beats_next = 2'b00;
      data_beats_next = 2'b00;
      data_expected_next = 1'b0;
      dirty_next = 1'b0;
    end

    // an eviction starts with its back-invalidation
    if (s_alloc_evict) begin
      presence_next = s_alloc_targets;
      snoop_next = s_alloc_targets;
      wait_next = s_alloc_targets;
      fwd_after_next = 1'b0;
      missed_next = 1'b0;
      grant_beats_next = 2'b00;
      data_beats_next = 2'b00;
      data_expected_next = 1'b0;
      dirty_next = 1'b0;
    end

    // a contained core is sent no more snoops
    snoop_next = snoop_next & ~s_contain;
  end

  always @(posedge clk) begin
    if (rst) begin
      snoop_reg <= {HOLDERS{1'b0}};
      wait_reg <= {HOLDERS{1'b0}};
      fwd_after_reg <= 1'b0;
      missed_reg <= 1'b0;
      grant_beats_reg <= 2'b00;
      data_beats_reg <= 2'b00;
      data_expected_reg <= 1'b0;
    end else begin
      snoop_reg <= snoop_next;
      wait_reg <= wait_next;
      fwd_after_reg <= fwd_after_next;
      missed_reg <= missed_next;
      grant_beats_reg <= grant_beats_next;
      data_beats_reg <= data_beats_next;
      data_expected_reg <= data_expected_next;
    end

    presence_reg <= presence_next;
    grant_state_reg <= grant_state_next;
    grant_err_reg <= grant_err_next;
    dirty_reg <= dirty_next;
    data_holder_reg <= data_holder_next;
    if (s_alloc_evict) begin
      round_presence_reg <= s_alloc_targets;
      spec_cluster_reg <= {`KMR_CLUSTER_W{1'b0}};
      spec_core_reg <= {`KMR_CORE_W{1'b0}};
      spec_op_reg <= `KMR_OP_SNP_INV;
      escalated_reg <= 1'b0;
      data_need_reg <= 1'b0;
      fill_state_reg <= `KMR_CORE_I;
      rsp_op_reg <= `KMR_OP_COMP;
      rsp_state_reg <= `KMR_CORE_I;
      present_reg <= 1'b0;
      owned_reg <= s_alloc_owned;
      rsp_err_reg <= 1'b0;
      way_reg <= {CLUSTERS{s_alloc_way}};
    end
    if (s_start) begin
      round_presence_reg <= d_presence;
      way_reg <= d_way;
      busy_reg <= d_busy;
      spec_cluster_reg <= d_spec_cluster;
      spec_core_reg <= d_spec_core;
      spec_op_reg <= d_spec_op;
      escalated_reg <= d_escalated;
      data_need_reg <= d_data_need;
      fill_state_reg <= d_fill_state;
      rsp_op_reg <= d_rsp_op;
      rsp_state_reg <= d_rsp_state;
      present_reg <= d_present;
      owned_reg <= d_owned;
      rsp_err_reg <= d_rsp_err;
    end
  end

  assign m_way = way_reg;
  assign m_presence = presence_reg;
  assign m_round_presence = round_presence_reg;
  assign m_busy = busy_reg;
  assign m_snoop = snoop_reg;
  assign m_wait = wait_reg;
  assign m_spec_cluster = spec_cluster_reg;
  assign m_spec_core = spec_core_reg;
  assign m_spec_op = spec_op_reg;
  assign m_fwd_after = fwd_after_reg;
  assign m_missed = missed_reg;
  assign m_quiet = quiet;
  assign m_snoops_done = snoops_done;
  assign m_target_failed = target_answer & ~target_evicting;
  // the only holder of a home snoop's SnpShared had sent Evict, so the socket keeps nothing
  assign m_sole_evicted = s_answer & (SNOOP != 0) & (answer_bit == spec_bit)
      & (spec_op_reg == `KMR_OP_SNP_SHARED) & (s_answer_op == `KMR_OP_SNP_RESP) & target_evicting;
  assign m_data_expected = data_expected_reg;
  assign m_data_beats = data_beats_reg;
  assign m_dirty = dirty_reg;
  assign m_data_holder = data_holder_reg;
  assign m_escalated = escalated_reg;
  assign m_grant_in = &grant_beats_reg;
  assign m_grant_state = grant_state_reg;
  assign m_grant_err = grant_err_reg;
  assign m_data_need = data_need_reg;
  assign m_fill_state = fill_state_reg;
  assign m_rsp_op = rsp_op_reg;
  assign m_rsp_state = rsp_state_reg;
  assign m_present = present_reg;
  assign m_owned = owned_reg;
  assign m_rsp_err = rsp_err_reg;

endmodule
