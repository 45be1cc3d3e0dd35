`include "kmr_defs.vh"

module kmr_ltt_entry_timeout #(
    parameter REQUEST = 1,
    parameter WAIT_W  = 17
) (
    input clk,
    input rst,

    // what the entry waits for from cores
    input [`KMR_CLUSTER_W+`KMR_CORE_W-1:0] s_requester,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_snoop,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_wait,
    input s_data_expected,
    input [1:0] s_data_beats,
    input [`KMR_CLUSTER_W+`KMR_CORE_W-1:0] s_data_holder,
    input s_fwd_after,
    input s_missed,
    input s_fill_need,
    input s_rsp_pend,
    input s_rsp_after_wait,
    input s_ack_wait,
    input s_wb_wait,
    input s_wb_header,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_round_presence,
    input s_owned,
    input s_present,

    // messages of cores for the entry, contained cores and the timeout tick
    input s_answer,
    input s_beat,
    input s_compack,
    input s_wbhdr,
    input [`KMR_CLUSTERS*`KMR_CORES-1:0] s_contain,
    input s_tick,
    input [WAIT_W-1:0] s_wait_limit,
    input s_timeout_taken,

    // timeout and containment reports, and messages made up for contained cores
    output m_requester_contained,
    output [`KMR_CLUSTERS*`KMR_CORES-1:0] m_contain,
    output m_timeout,
    output [`KMR_CLUSTER_W+`KMR_CORE_W-1:0] m_timeout_holder,
    output m_beats_forge,
    output m_wb_forge,
    output m_forge,
    output [1:0] m_forge_kind,
    output [`KMR_CLUSTER_W+`KMR_CORE_W-1:0] m_forge_holder,
    output m_forge_data,
    output m_beat_drop
);

  localparam CLUSTERS = `KMR_CLUSTERS;
  localparam CORES = `KMR_CORES;
  localparam HOLDERS = CLUSTERS * CORES;
  localparam HOLDER_W = `KMR_CLUSTER_W + `KMR_CORE_W;

  localparam [1:0] FORGE_ANSWER = 2'd0;
  localparam [1:0] FORGE_COMPACK = 2'd1;
  localparam [1:0] FORGE_WBHDR = 2'd2;
  localparam [1:0] FORGE_BEAT = 2'd3;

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

  function [HOLDER_W-1:0] lowest_holder;
    input [HOLDERS-1:0] vector;
    integer position;
    begin
      lowest_holder = {HOLDER_W{1'b0}};
      for (position = HOLDERS - 1; position >= 0; position = position - 1) begin
        if (vector[position]) begin
          lowest_holder = position[HOLDER_W-1:0];
        end
      end
    end
  endfunction

  reg [WAIT_W-1:0] wait_count_reg;
  reg expired_reg;
  reg timeout_reg;
  reg [HOLDER_W-1:0] timeout_holder_reg;

  // What the entry waits for from cores: answers of snoops already sent, the beats of a
  // SnpRespData, the requester's CompAck once its completion has left, and its WbData after WbGo.
  wire [HOLDERS-1:0] requester_bit;
  wire requester_contained;
  wire [HOLDERS-1:0] data_bit;
  wire [HOLDERS-1:0] answer_owed;
  wire beats_owed;
  wire ack_owed;
  wire wb_owed;
  wire [HOLDERS-1:0] owed;
  wire [HOLDERS-1:0] owed_live;
  wire wait_restart;
  wire expire;

  assign requester_bit = holder_decode(s_requester);
  assign requester_contained = (REQUEST != 0) & |(requester_bit & s_contain);
  assign data_bit = holder_decode(s_data_holder);
  assign answer_owed = s_wait & ~s_snoop;
  assign beats_owed = s_data_expected & ~&s_data_beats;
  assign ack_owed = s_ack_wait & ~s_fill_need & ~s_rsp_pend & ~s_rsp_after_wait & ~s_fwd_after
      & ~s_missed & ~|s_wait;
  assign wb_owed = s_wb_wait & ~s_rsp_pend;
  assign owed = answer_owed | data_bit & {HOLDERS{beats_owed}}
      | requester_bit & {HOLDERS{ack_owed | wb_owed}};
  assign owed_live = owed & ~s_contain;

  // core timeout, in ticks of 256 cycles, started again by every message of a core for the entry
  assign wait_restart = ~|owed_live | s_answer | s_beat | s_compack | s_wbhdr;
  assign expire = ~wait_restart & ~expired_reg & |s_wait_limit & (wait_count_reg >= s_wait_limit);

  always @(posedge clk) begin
    if (rst | wait_restart) begin
      wait_count_reg <= {WAIT_W{1'b0}};
    end else if (s_tick & ~expired_reg) begin
      wait_count_reg <= wait_count_reg + 1'b1;
    end
    if (rst) begin
      expired_reg <= 1'b0;
      timeout_reg <= 1'b0;
    end else begin
      expired_reg <= (expired_reg | expire) & ~wait_restart;
      timeout_reg <= timeout_reg & ~s_timeout_taken | expire;
    end
    if (expire) begin
      timeout_holder_reg <= lowest_holder(owed_live);
    end
  end

  // Answers for contained cores are made up one message at a time and taken like the core's own:
  // snoop answers first, then missing data beats, the WbData header and the CompAck.
  wire [HOLDERS-1:0] answer_forge;
  wire beats_forge;
  wire wb_forge;
  wire ack_forge;
  wire [HOLDER_W-1:0] answer_holder;
  wire [HOLDERS-1:0] answer_holder_bit;

  assign answer_forge = answer_owed & s_contain;
  assign beats_forge = beats_owed & |(data_bit & s_contain);
  assign wb_forge = wb_owed & requester_contained;
  assign ack_forge = ack_owed & requester_contained;
  assign answer_holder = lowest_holder(answer_forge);
  assign answer_holder_bit = holder_decode(answer_holder);

  assign m_requester_contained = requester_contained;
  assign m_contain = owed_live & {HOLDERS{expire}};
  assign m_timeout = timeout_reg;
  assign m_timeout_holder = timeout_holder_reg;
  assign m_beats_forge = beats_forge;
  assign m_wb_forge = wb_forge;
  assign m_forge = |answer_forge | beats_forge | wb_forge | ack_forge;
  assign m_forge_kind = |answer_forge ? FORGE_ANSWER : beats_forge | wb_forge & s_wb_header ?
      FORGE_BEAT : wb_forge ? FORGE_WBHDR : FORGE_COMPACK;
  assign m_forge_holder = |answer_forge ? answer_holder : beats_forge ? s_data_holder : s_requester;
  // A contained core counts as the dirty owner only if it was the sole holder when the snoop
  // round began. Holders that answered since may have sent the line to the requester.
  assign m_forge_data = |answer_forge ? s_owned & (s_round_presence == answer_holder_bit)
      : s_present;
  assign m_beat_drop = s_data_expected & |(data_bit & s_contain)
      | (s_wb_wait | s_wb_header) & requester_contained;

endmodule
