`include "kmr_defs.vh"

module kmr_dir_result (
    input clk,
    input rst,

    input [`KMR_SOCKET_W-1:0] socket_id,
    input [ `KMR_SLICE_W-1:0] slice_id,

    // access after its repair
    input s_valid,
    input [1:0] s_op,
    input [`KMR_DIR_SET_W-1:0] s_set,
    input [`KMR_LINE_W-1:0] s_line,
    input [`KMR_DIR_WAYS*`KMR_DIR_DATA_W-1:0] s_image,
    input [`KMR_DIR_WAYS-1:0] s_live,
    input [`KMR_DIR_WAYS-1:0] s_free,
    input [`KMR_DIR_WAYS-1:0] s_hit,
    input s_bcast,
    input [`KMR_DIR_WAYS-1:0] s_busy,
    input [`KMR_DIR_WAYS-1:0] s_corrected,
    input [`KMR_DIR_WAYS-1:0] s_uncorrectable,
    input [`KMR_DIR_TAG_W-1:0] s_corrected_tag,
    input [`KMR_DIR_TAG_W-1:0] s_uncorrectable_tag,

    // set of the access one behind, whose victim avoids the ways claimed here
    input [`KMR_DIR_SET_W-1:0] s_next_set,

    output m_result_valid,
    output [1:0] m_result_op,
    output [`KMR_LINE_W-1:0] m_result_line,
    output [`KMR_DIR_SET_W-1:0] m_result_set,
    output m_result_hit,
    output [`KMR_DIR_WAY_W-1:0] m_result_hit_way,
    output [`KMR_LINKS-1:0] m_result_sharers,
    output m_result_owned,
    output m_result_bcast,
    output m_result_victim_valid,
    output m_result_victim_free,
    output [`KMR_DIR_WAY_W-1:0] m_result_victim_way,
    output [`KMR_LINE_W-1:0] m_result_victim_line,
    output [`KMR_LINKS-1:0] m_result_victim_sharers,
    output m_result_victim_owned,
    output [`KMR_DIR_WAYS*`KMR_DIR_DATA_W-1:0] m_result_entries,
    output [`KMR_DIR_WAYS-1:0] m_result_busy,

    output m_err_ce_valid,
    output [`KMR_DIR_ERR_W-1:0] m_err_ce_count,
    output [`KMR_DIR_WAY_W-1:0] m_err_ce_way,
    output [`KMR_LINE_W-1:0] m_err_ce_line,
    output m_err_ue_valid,
    output [`KMR_DIR_ERR_W-1:0] m_err_ue_count,
    output [`KMR_DIR_WAY_W-1:0] m_err_ue_way,
    output [`KMR_LINE_W-1:0] m_err_ue_line
);

  localparam WAYS = `KMR_DIR_WAYS;
  localparam WAY_W = `KMR_DIR_WAY_W;
  localparam DATA_W = `KMR_DIR_DATA_W;
  localparam SET_W = `KMR_DIR_SET_W;
  localparam TAG_W = `KMR_DIR_TAG_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam LINKS = `KMR_LINKS;
  localparam IMAGE_W = WAYS * DATA_W;
  localparam ERR_W = `KMR_DIR_ERR_W;

  localparam [1:0] OP_LOOKUP = 2'd0;

  `include "kmr_dir_ways.vh"

  `include "kmr_dir_line.vh"

  // ways claimed by the three accesses ahead, which the victim of a later access of their set
  // leaves alone
  reg out_valid_reg;
  reg [SET_W-1:0] out_set_reg;
  reg [WAYS-1:0] out_claim_reg;
  reg old_valid_reg;
  reg [SET_W-1:0] old_set_reg;
  reg [WAYS-1:0] old_claim_reg;
  reg [WAYS-1:0] oldest_claim_reg;
  reg [2:0] claim_same_reg;

  always @(posedge clk) begin
    claim_same_reg <= {
      old_valid_reg & (old_set_reg == s_next_set),
      out_valid_reg & (out_set_reg == s_next_set),
      s_valid & (s_set == s_next_set)
    };
  end

  // victim, hit entry and error reports
  reg [WAY_W-1:0] pointer_reg;
  reg [WAY_W-1:0] pointer_next;
  reg [WAYS-1:0] r_hit_first;
  reg [WAYS-1:0] r_victim;
  reg r_victim_valid;
  reg r_victim_free;
  reg [WAYS-1:0] r_claim;
  reg [DATA_W-1:0] r_hit_entry;
  reg [DATA_W-1:0] r_victim_entry;
  reg [WAYS-1:0] r_corrected_first;
  reg [WAY_W-1:0] r_hit_way;
  reg [WAY_W-1:0] r_victim_way;
  reg [WAY_W-1:0] r_corrected_way;
  reg [WAY_W-1:0] r_uncorrectable_way;
  reg [LINE_W-1:0] r_victim_line;
  reg [LINE_W-1:0] r_corrected_line;
  reg [LINE_W-1:0] r_uncorrectable_line;
  wire ue_near_line;
  wire unused_fields;

  // A lost entry within two bits of the looked-up tag is taken to be the looked-up line, which a
  // double error in the tag would otherwise hide from the log.
  kmr_at_most_two #(
      .WIDTH(TAG_W)
  ) u_ue_near (
      .s_vector(s_uncorrectable_tag ^ `KMR_DIR_TAG_OF(s_line)),
      .m_at_most_two(ue_near_line)
  );

  assign unused_fields = ^{r_hit_entry[`KMR_DIR_E_STATE], r_hit_entry[`KMR_DIR_E_TAG],
                           r_victim_entry[`KMR_DIR_E_STATE]};

  // entries in error, each one event
  wire [ERR_W-1:0] r_corrected_count;
  wire [ERR_W-1:0] r_uncorrectable_count;

  kmr_count_ones #(
      .WIDTH  (WAYS),
      .COUNT_W(ERR_W)
  ) u_corrected (
      .s_vector(s_corrected & {WAYS{s_valid}}),
      .m_count (r_corrected_count)
  );

  kmr_count_ones #(
      .WIDTH  (WAYS),
      .COUNT_W(ERR_W)
  ) u_uncorrectable (
      .s_vector(s_uncorrectable & {WAYS{s_valid}}),
      .m_count (r_uncorrectable_count)
  );

  always @* begin : b_result
    integer way_index;
    reg lookup;
    reg [WAYS-1:0] claimed;
    reg [WAYS-1:0] open;
    reg [WAYS-1:0] free_candidates;
    reg [WAYS-1:0] live_candidates;
    reg [WAYS-1:0] at_pointer;
    reg [WAYS-1:0] upper;

    lookup = s_op == OP_LOOKUP;
    claimed = (out_claim_reg & {WAYS{claim_same_reg[0]}})
        | (old_claim_reg & {WAYS{claim_same_reg[1]}})
        | (oldest_claim_reg & {WAYS{claim_same_reg[2]}});
    open = ~s_busy & ~claimed & ~s_hit & {WAYS{lookup}};
    free_candidates = s_free & open;
    live_candidates = s_live & open;
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      at_pointer[way_index] = way_index[WAY_W-1:0] >= pointer_reg;
    end
    upper = live_candidates & at_pointer;

    r_hit_first = lowest_way(s_hit);
    r_victim_free = |free_candidates;
    if (r_victim_free) begin
      r_victim = lowest_way(free_candidates);
    end else if (|upper) begin
      r_victim = lowest_way(upper);
    end else begin
      r_victim = lowest_way(live_candidates);
    end
    r_victim_valid = |r_victim;
    r_claim = (|r_hit_first ? r_hit_first : r_victim) & {WAYS{lookup}};

    r_hit_way = encode_way(r_hit_first);
    r_victim_way = encode_way(r_victim);
    pointer_next = pointer_reg;
    if (s_valid & r_victim_valid & ~r_victim_free) begin
      pointer_next = r_victim_way + 1'b1;
    end

    r_hit_entry = select_entry(r_hit_first, s_image);
    r_victim_entry = select_entry(r_victim, s_image);
    r_corrected_first = lowest_way(s_corrected);
    r_corrected_way = encode_way(r_corrected_first);
    r_uncorrectable_way = encode_way(lowest_way(s_uncorrectable));
    r_victim_line = entry_line(r_victim_entry[`KMR_DIR_E_TAG], s_set, socket_id, slice_id);
    r_corrected_line = entry_line(s_corrected_tag, s_set, socket_id, slice_id);
    r_uncorrectable_line = (lookup & ue_near_line) ? s_line :
        entry_line(s_uncorrectable_tag, s_set, socket_id, slice_id);
  end

  // outputs
  reg [1:0] out_op_reg;
  reg [LINE_W-1:0] out_line_reg;
  reg out_hit_reg;
  reg [WAY_W-1:0] out_hit_way_reg;
  reg [LINKS-1:0] out_sharers_reg;
  reg out_owned_reg;
  reg out_bcast_reg;
  reg out_victim_valid_reg;
  reg out_victim_free_reg;
  reg [WAY_W-1:0] out_victim_way_reg;
  reg [LINE_W-1:0] out_victim_line_reg;
  reg [LINKS-1:0] out_victim_sharers_reg;
  reg out_victim_owned_reg;
  reg [IMAGE_W-1:0] out_entries_reg;
  reg [WAYS-1:0] out_busy_reg;
  reg out_ce_valid_reg;
  reg [ERR_W-1:0] out_ce_count_reg;
  reg [WAY_W-1:0] out_ce_way_reg;
  reg [LINE_W-1:0] out_ce_line_reg;
  reg out_ue_valid_reg;
  reg [ERR_W-1:0] out_ue_count_reg;
  reg [WAY_W-1:0] out_ue_way_reg;
  reg [LINE_W-1:0] out_ue_line_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_ce_valid_reg <= 1'b0;
      out_ce_count_reg <= {ERR_W{1'b0}};
      out_ue_valid_reg <= 1'b0;
      out_ue_count_reg <= {ERR_W{1'b0}};
      old_valid_reg <= 1'b0;
      pointer_reg <= {WAY_W{1'b0}};
      out_claim_reg <= {WAYS{1'b0}};
      old_claim_reg <= {WAYS{1'b0}};
      oldest_claim_reg <= {WAYS{1'b0}};
    end else begin
      out_valid_reg <= s_valid;
      out_ce_valid_reg <= s_valid & |s_corrected;
      out_ce_count_reg <= r_corrected_count;
      out_ue_valid_reg <= s_valid & |s_uncorrectable;
      out_ue_count_reg <= r_uncorrectable_count;
      old_valid_reg <= out_valid_reg;
      pointer_reg <= pointer_next;
      out_claim_reg <= r_claim & {WAYS{s_valid}};
      old_claim_reg <= out_claim_reg;
      oldest_claim_reg <= old_claim_reg;
    end
    out_set_reg <= s_set;
    old_set_reg <= out_set_reg;
    out_op_reg <= s_op;
    out_line_reg <= s_line;
    out_hit_reg <= |r_hit_first;
    out_hit_way_reg <= r_hit_way;
    out_sharers_reg <= r_hit_entry[`KMR_DIR_E_SHARERS];
    out_owned_reg <= r_hit_entry[`KMR_DIR_E_OWNED];
    out_bcast_reg <= s_bcast;
    out_victim_valid_reg <= r_victim_valid;
    out_victim_free_reg <= r_victim_free;
    out_victim_way_reg <= r_victim_way;
    out_victim_line_reg <= r_victim_line;
    out_victim_sharers_reg <= r_victim_entry[`KMR_DIR_E_SHARERS];
    out_victim_owned_reg <= r_victim_entry[`KMR_DIR_E_OWNED];
    out_entries_reg <= s_image;
    out_busy_reg <= s_busy;
    out_ce_way_reg <= r_corrected_way;
    out_ce_line_reg <= r_corrected_line;
    out_ue_way_reg <= r_uncorrectable_way;
    out_ue_line_reg <= r_uncorrectable_line;
  end

  assign m_result_valid = out_valid_reg;
  assign m_result_op = out_op_reg;
  assign m_result_line = out_line_reg;
  assign m_result_set = out_set_reg;
  assign m_result_hit = out_hit_reg;
  assign m_result_hit_way = out_hit_way_reg;
  assign m_result_sharers = out_sharers_reg;
  assign m_result_owned = out_owned_reg;
  assign m_result_bcast = out_bcast_reg;
  assign m_result_victim_valid = out_victim_valid_reg;
  assign m_result_victim_free = out_victim_free_reg;
  assign m_result_victim_way = out_victim_way_reg;
  assign m_result_victim_line = out_victim_line_reg;
  assign m_result_victim_sharers = out_victim_sharers_reg;
  assign m_result_victim_owned = out_victim_owned_reg;
  assign m_result_entries = out_entries_reg;
  assign m_result_busy = out_busy_reg;
  assign m_err_ce_valid = out_ce_valid_reg;
  assign m_err_ce_count = out_ce_count_reg;
  assign m_err_ce_way = out_ce_way_reg;
  assign m_err_ce_line = out_ce_line_reg;
  assign m_err_ue_valid = out_ue_valid_reg;
  assign m_err_ue_count = out_ue_count_reg;
  assign m_err_ue_way = out_ue_way_reg;
  assign m_err_ue_line = out_ue_line_reg;

endmodule
