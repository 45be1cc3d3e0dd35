`include "kmr_defs.vh"

module kmr_engine_update_queue (
    input clk,
    input rst,

    // snoop filter writes of the transaction table
    input s_valid,
    output m_space,
    input [$clog2(`KMR_LTT_ENTRIES)-1:0] s_owner,
    input [`KMR_CLUSTER_W-1:0] s_cluster,
    input [`KMR_SF_SET_W-1:0] s_set,
    input [`KMR_SF_WAY_W-1:0] s_way,
    input [`KMR_SF_DATA_W-1:0] s_mask,
    input [`KMR_SF_DATA_W-1:0] s_value,

    output m_valid,
    input m_ready,
    output [`KMR_CLUSTER_W-1:0] m_cluster,
    output [`KMR_SF_SET_W-1:0] m_set,
    output [`KMR_SF_WAY_W-1:0] m_way,
    output [`KMR_SF_DATA_W-1:0] m_mask,
    output [`KMR_SF_DATA_W-1:0] m_value,

    // entries with a write waiting here
    output [`KMR_LTT_ENTRIES-1:0] m_owner_pending,

    // lines offered to the lookup, and whether a write of their set waits here
    input [`KMR_LINE_W-1:0] s_snoop_line,
    input [`KMR_LINE_W-1:0] s_request_line,
    output m_snoop_set_busy,
    output m_request_set_busy,

    // sets of the waiting writes and of the write pushed in this cycle, for the issue stage
    output [`KMR_LTT_EVENT_WRITES-1:0] m_wait_valid,
    output [`KMR_LTT_EVENT_WRITES*`KMR_SF_SET_W-1:0] m_wait_set,
    output m_push_valid,
    output [`KMR_SF_SET_W-1:0] m_push_set
);

  localparam WAY_W = `KMR_SF_WAY_W;
  localparam DATA_W = `KMR_SF_DATA_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam UPD_W = `KMR_CLUSTER_W + `KMR_SF_SET_W + WAY_W + 2 * DATA_W;
  localparam UPD_DEPTH = `KMR_LTT_EVENT_WRITES;
  localparam UPD_POINTER_W = $clog2(UPD_DEPTH);
  localparam ENTRIES = `KMR_LTT_ENTRIES;

  wire upd_space;
  wire upd_push;
  wire upd_pop;
  reg [UPD_DEPTH-1:0] upd_slot_valid_reg;
  reg [UPD_DEPTH*UPD_W-1:0] upd_slot_reg;
  reg [UPD_DEPTH*ENTRIES-1:0] upd_owner_reg;
  wire [ENTRIES-1:0] owner_hot;
  reg [ENTRIES-1:0] owner_pending;
  reg [UPD_POINTER_W-1:0] upd_head_reg;
  reg [UPD_POINTER_W-1:0] upd_tail_reg;
  wire [UPD_DEPTH-1:0] upd_head_hot;
  wire [UPD_DEPTH-1:0] upd_tail_hot;
  reg [UPD_W-1:0] upd_head_data;
  wire [UPD_DEPTH-1:0] snoop_set_match;
  wire [UPD_DEPTH-1:0] request_set_match;
  wire [`KMR_SF_SET_W-1:0] snoop_set;
  wire [`KMR_SF_SET_W-1:0] request_set;

  assign upd_space = ~|(upd_slot_valid_reg & upd_tail_hot);
  assign upd_push = s_valid & upd_space;
  assign m_valid = |(upd_slot_valid_reg & upd_head_hot);
  assign upd_pop = m_valid & m_ready;
  assign m_space = upd_space;
  assign owner_hot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << s_owner;
  assign snoop_set = `KMR_SF_SET_OF(s_snoop_line);
  assign request_set = `KMR_SF_SET_OF(s_request_line);

  genvar slot;
  generate
    for (slot = 0; slot < UPD_DEPTH; slot = slot + 1) begin : g_upd_slot
      assign upd_head_hot[slot] = upd_head_reg == slot;
      assign upd_tail_hot[slot] = upd_tail_reg == slot;
      assign snoop_set_match[slot] = upd_slot_valid_reg[slot]
          & (upd_slot_reg[slot*UPD_W+2*DATA_W+WAY_W+:`KMR_SF_SET_W] == snoop_set);
      assign request_set_match[slot] = upd_slot_valid_reg[slot]
          & (upd_slot_reg[slot*UPD_W+2*DATA_W+WAY_W+:`KMR_SF_SET_W] == request_set);
      assign m_wait_set[slot*`KMR_SF_SET_W+:`KMR_SF_SET_W] =
          upd_slot_reg[slot*UPD_W+2*DATA_W+WAY_W+:`KMR_SF_SET_W];

      always @(posedge clk) begin
        if (rst) begin
          upd_slot_valid_reg[slot] <= 1'b0;
        end else if (upd_push & upd_tail_hot[slot]) begin
          upd_slot_valid_reg[slot] <= 1'b1;
        end else if (upd_pop & upd_head_hot[slot]) begin
          upd_slot_valid_reg[slot] <= 1'b0;
        end
        if (upd_push & upd_tail_hot[slot]) begin
          upd_slot_reg[slot*UPD_W+:UPD_W] <= {s_cluster, s_set, s_way, s_mask, s_value};
          upd_owner_reg[slot*ENTRIES+:ENTRIES] <= owner_hot;
        end
      end
    end
  endgenerate

  always @* begin : b_upd_head
    integer index;
    upd_head_data = {UPD_W{1'b0}};
    for (index = 0; index < UPD_DEPTH; index = index + 1) begin
      upd_head_data = upd_head_data | upd_slot_reg[index*UPD_W+:UPD_W] & {UPD_W{upd_head_hot[index]}};
    end
  end

  assign {m_cluster, m_set, m_way, m_mask, m_value} = upd_head_data;

  always @* begin : b_owner_pending
    integer index;
    owner_pending = {ENTRIES{1'b0}};
    for (index = 0; index < UPD_DEPTH; index = index + 1) begin
      owner_pending = owner_pending
          | upd_owner_reg[index*ENTRIES+:ENTRIES] & {ENTRIES{upd_slot_valid_reg[index]}};
    end
  end

  assign m_owner_pending = owner_pending;

  always @(posedge clk) begin
    if (rst) begin
      upd_head_reg <= {UPD_POINTER_W{1'b0}};
      upd_tail_reg <= {UPD_POINTER_W{1'b0}};
    end else begin
      if (upd_push) begin
        upd_tail_reg <= upd_tail_reg + 1'b1;
      end
      if (upd_pop) begin
        upd_head_reg <= upd_head_reg + 1'b1;
      end
    end
  end

  // A lookup is not offered while a write of its set waits here. A write pushed in the cycle in
  // which a lookup is taken is not seen by this check, and holds the lookup at issue instead.
  assign m_snoop_set_busy = |snoop_set_match;
  assign m_request_set_busy = |request_set_match;

  assign m_wait_valid = upd_slot_valid_reg;
  assign m_push_valid = upd_push;
  assign m_push_set = s_set;

  wire unused_queue;
  assign unused_queue = ^{
    s_snoop_line[LINE_W-1:3*`KMR_SF_SET_W+2],
    s_snoop_line[1:0],
    s_request_line[LINE_W-1:3*`KMR_SF_SET_W+2],
    s_request_line[1:0]
  };

endmodule
