`include "kmr_defs.vh"

module kmr_dir_resolve #(
    parameter STAGE = 4
) (
    input clk,
    input rst,

    input [`KMR_SOCKET_W-1:0] socket_id,
    input [ `KMR_SLICE_W-1:0] slice_id,

    input s_valid,
    input [1:0] s_op,
    input [`KMR_DIR_SET_W-1:0] s_set,
    input [`KMR_LINE_W-1:0] s_line,
    input [`KMR_DIR_WAYS*`KMR_DIR_DATA_W-1:0] s_data,
    input [`KMR_DIR_WAYS-1:0] s_corrected,
    input [`KMR_DIR_WAYS-1:0] s_uncorrectable,

    input [STAGE-1:0] s_stage_valid,
    input [STAGE*`KMR_DIR_SET_W-1:0] s_stage_set,
    input [STAGE*`KMR_DIR_WAY_W-1:0] s_stage_way,
    input [STAGE*`KMR_DIR_DATA_W-1:0] s_stage_data,

    input s_update_accept,
    input [`KMR_DIR_SET_W-1:0] s_update_set,
    input [`KMR_DIR_WAY_W-1:0] s_update_way,
    input [`KMR_DIR_DATA_W-1:0] s_update_entry,

    output m_may_repair,

    output m_busy_valid,
    output [`KMR_DIR_SET_W-1:0] m_busy_set,
    input [`KMR_DIR_WAYS-1:0] s_busy_ways,

    output m_repair_valid,
    output [`KMR_DIR_SET_W-1:0] m_repair_set,
    output [`KMR_DIR_WAYS-1:0] m_repair_mask,
    output [`KMR_DIR_WAYS*`KMR_DIR_DATA_W-1:0] m_repair_data,

    output m_report_valid,
    output [`KMR_DIR_SET_W-1:0] m_report_set,
    output [`KMR_DIR_WAYS-1:0] m_report_ways,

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
  localparam COUNT_W = 8;
  localparam IMAGE_W = WAYS * DATA_W;

  localparam [1:0] OP_LOOKUP = 2'd0;
  localparam [1:0] OP_RELEASE = 2'd1;

  localparam [COUNT_W-1:0] COUNT_FULL = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_TWO = 2;
  localparam PATTERN_W = DATA_W - COUNT_W;

  `include "kmr_dir_ways.vh"

  function automatic [DATA_W-1:0] broadcast_entry;
    input [COUNT_W-1:0] count;
    begin
      broadcast_entry = {DATA_W{1'b0}};
      broadcast_entry[`KMR_DIR_E_STATE] = `KMR_DIR_ST_BCAST;
      broadcast_entry[COUNT_W-1:0] = count;
    end
  endfunction

  // last repair, written to the ram in the cycle it is held here
  reg repair_valid_reg;
  reg [SET_W-1:0] repair_set_reg;
  reg [WAYS-1:0] repair_mask_reg;
  reg [IMAGE_W-1:0] repair_data_reg;
  reg repair_has_bcast_reg;
  reg [WAYS-1:0] repair_bcast_reg;
  reg [COUNT_W-1:0] repair_count_reg;
  reg [WAYS-1:0] resolved_reg;
  reg [WAYS-1:0] dropped_reg;

  assign m_repair_valid = repair_valid_reg;
  assign m_repair_set   = repair_set_reg;
  assign m_repair_mask  = repair_mask_reg;
  assign m_repair_data  = repair_data_reg;

  // stage positions seen by the same-set compares
  reg b_valid_reg;
  reg [SET_W-1:0] b_set_reg;
  reg r_valid_reg;
  reg [SET_W-1:0] r_set_reg;

  // forward pending writes over the ram image
  reg [IMAGE_W-1:0] forward_image;
  reg [WAYS-1:0] forwarded;

  always @* begin : b_forward
    integer way_index;
    integer slot;
    reg [STAGE-1:0] slot_hit;
    reg port_set_hit;
    reg repair_set_hit;
    reg [DATA_W-1:0] staged;
    reg staged_hit;

    port_set_hit   = s_update_accept & (s_update_set == s_set);
    repair_set_hit = repair_valid_reg & (repair_set_reg == s_set);
    for (slot = 0; slot < STAGE; slot = slot + 1) begin
      slot_hit[slot] = s_stage_valid[slot] & (s_stage_set[slot*SET_W+:SET_W] == s_set);
    end
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      staged = {DATA_W{1'b0}};
      staged_hit = 1'b0;
      for (slot = 0; slot < STAGE; slot = slot + 1) begin
        if (slot_hit[slot] & (s_stage_way[slot*WAY_W+:WAY_W] == way_index[WAY_W-1:0])) begin
          staged = staged | s_stage_data[slot*DATA_W+:DATA_W];
          staged_hit = 1'b1;
        end
      end
      if (port_set_hit & (s_update_way == way_index[WAY_W-1:0])) begin
        forward_image[way_index*DATA_W+:DATA_W] = s_update_entry;
        forwarded[way_index] = 1'b1;
      end else if (staged_hit) begin
        forward_image[way_index*DATA_W+:DATA_W] = staged;
        forwarded[way_index] = 1'b1;
      end else if (repair_set_hit & repair_mask_reg[way_index]) begin
        forward_image[way_index*DATA_W+:DATA_W] = repair_data_reg[way_index*DATA_W+:DATA_W];
        forwarded[way_index] = 1'b1;
      end else begin
        forward_image[way_index*DATA_W+:DATA_W] = s_data[way_index*DATA_W+:DATA_W];
        forwarded[way_index] = 1'b0;
      end
    end
  end

  // any error or a release may lead to a repair write, so issue is closed ahead of it
  assign m_may_repair = s_valid & ((|(s_corrected | s_uncorrectable)) | (s_op == OP_RELEASE));

  // classify registers
  reg a_valid_reg;
  reg [1:0] a_op_reg;
  reg [SET_W-1:0] a_set_reg;
  reg [LINE_W-1:0] a_line_reg;
  reg [IMAGE_W-1:0] a_image_reg;
  reg [WAYS-1:0] a_corrected_reg;
  reg [WAYS-1:0] a_uncorrectable_reg;
  reg a_bypass_same_reg;

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= s_valid;
    end
    a_op_reg <= s_op;
    a_set_reg <= s_set;
    a_line_reg <= s_line;
    a_image_reg <= forward_image;
    a_corrected_reg <= s_corrected & ~forwarded;
    a_uncorrectable_reg <= s_uncorrectable & ~forwarded;
    a_bypass_same_reg <= b_valid_reg & (b_set_reg == s_set);
  end

  // classify after the repair of the access two ahead
  reg [IMAGE_W-1:0] a_image;
  reg [WAYS-1:0] a_corrected;
  reg [WAYS-1:0] a_uncorrectable;
  reg [WAYS-1:0] a_live;
  reg [WAYS-1:0] a_free;
  reg [WAYS-1:0] a_bcast;
  reg [WAYS-1:0] a_hit;
  reg [WAYS-1:0] a_bcast_first;
  reg [DATA_W-1:0] a_bcast_entry;
  reg [COUNT_W-1:0] a_count;
  reg [WAYS-1:0] a_port_hit;
  wire [WAYS-1:0] a_near_bcast;

  always @* begin : b_classify
    integer way_index;
    reg [DATA_W-1:0] entry;
    reg bypass;

    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      bypass = a_bypass_same_reg & repair_valid_reg & repair_mask_reg[way_index];
      entry = bypass ? repair_data_reg[way_index*DATA_W+:DATA_W]
          : a_image_reg[way_index*DATA_W+:DATA_W];
      a_image[way_index*DATA_W+:DATA_W] = entry;
      a_corrected[way_index] = a_corrected_reg[way_index] & ~bypass;
      a_uncorrectable[way_index] = a_uncorrectable_reg[way_index] & ~bypass;
      a_live[way_index] = ~a_uncorrectable[way_index]
          & (entry[`KMR_DIR_E_STATE] == `KMR_DIR_ST_VALID);
      a_free[way_index] = ~a_uncorrectable[way_index]
          & (entry[`KMR_DIR_E_STATE] == `KMR_DIR_ST_INV);
      a_bcast[way_index] = ~a_uncorrectable[way_index]
          & (entry[`KMR_DIR_E_STATE] == `KMR_DIR_ST_BCAST);
      a_hit[way_index] = a_live[way_index] & (a_op_reg == OP_LOOKUP) & (entry[`KMR_DIR_E_TAG] ==
      `KMR_DIR_TAG_OF(a_line_reg)
      );
      a_port_hit[way_index] = s_update_accept & (s_update_set == a_set_reg)
          & (s_update_way == way_index[WAY_W-1:0]);
    end
    a_bcast_first = lowest_way(a_bcast);
    a_bcast_entry = select_entry(a_bcast_first, a_image);
    a_count = a_bcast_entry[COUNT_W-1:0];
  end

  // A lost way reads raw, and one within two bits of the broadcast pattern may have held the
  // count, which a double error on the state alone would hide.
  genvar near_way;
  generate
    for (near_way = 0; near_way < WAYS; near_way = near_way + 1) begin : g_near_bcast
      wire [DATA_W-1:COUNT_W] entry;

      assign entry = a_image[near_way*DATA_W+COUNT_W+:PATTERN_W];

      kmr_at_most_two #(
          .WIDTH(PATTERN_W)
      ) u_near (
          .s_vector({~entry[`KMR_DIR_E_STATE], entry[DATA_W-3:COUNT_W]}),
          .m_at_most_two(a_near_bcast[near_way])
      );
    end
  endgenerate

  assign m_busy_valid = a_valid_reg;
  assign m_busy_set   = a_set_reg;

  // repair registers
  reg [1:0] b_op_reg;
  reg [LINE_W-1:0] b_line_reg;
  reg [IMAGE_W-1:0] b_image_reg;
  reg [WAYS-1:0] b_corrected_reg;
  reg [WAYS-1:0] b_uncorrectable_reg;
  reg [WAYS-1:0] b_near_bcast_reg;
  reg [WAYS-1:0] b_live_reg;
  reg [WAYS-1:0] b_free_reg;
  reg [WAYS-1:0] b_hit_reg;
  reg [WAYS-1:0] b_bcast_reg;
  reg [COUNT_W-1:0] b_count_reg;
  reg [WAYS-1:0] b_held_reg;
  reg [WAYS-1:0] b_busy_reg;
  reg b_patch_same_reg;

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
    b_op_reg <= a_op_reg;
    b_set_reg <= a_set_reg;
    b_line_reg <= a_line_reg;
    b_image_reg <= a_image;
    b_corrected_reg <= a_corrected;
    b_uncorrectable_reg <= a_uncorrectable;
    b_near_bcast_reg <= a_near_bcast;
    b_live_reg <= a_live;
    b_free_reg <= a_free;
    b_hit_reg <= a_hit;
    b_bcast_reg <= a_bcast_first;
    b_count_reg <= a_count;
    b_held_reg <= a_port_hit;
    b_busy_reg <= s_busy_ways;
    b_patch_same_reg <= b_valid_reg & (b_set_reg == a_set_reg);
  end

  // repair after the repair of the access one ahead. Every corrected way is written back and
  // every lost way is freed or joins the broadcast way, so the next read of the set finds none of
  // the errors this access counts. Ways that are not rewritten keep their image, so the repair
  // data is also the image after the repair.
  reg [IMAGE_W-1:0] b_image;
  reg [WAYS-1:0] b_corrected;
  reg [WAYS-1:0] b_uncorrectable;
  reg [WAYS-1:0] b_live;
  reg [WAYS-1:0] b_free;
  reg [WAYS-1:0] b_bcast;
  reg [COUNT_W-1:0] b_count;
  reg [WAYS-1:0] b_fix;
  reg [WAYS-1:0] b_convert;
  reg [WAYS-1:0] b_convert_first;
  reg [WAYS-1:0] b_clear;
  reg [WAYS-1:0] b_reported;
  reg [WAYS-1:0] b_mask;
  reg [IMAGE_W-1:0] b_repair_data;
  reg [WAYS-1:0] b_post_free;
  reg [WAYS-1:0] b_post_bcast;
  reg [COUNT_W-1:0] b_post_count;
  reg [DATA_W-1:0] b_corrected_entry;
  reg [DATA_W-1:0] b_uncorrectable_entry;
  reg [WAYS-1:0] b_port_hit;
  wire b_convert_few;
  wire unused_fields;

  assign unused_fields = ^{a_bcast_entry[DATA_W-1:COUNT_W], b_corrected_entry[DATA_W-1:TAG_W],
                           b_uncorrectable_entry[DATA_W-1:TAG_W]};

  kmr_at_most_two #(
      .WIDTH(WAYS)
  ) u_convert_few (
      .s_vector(b_convert),
      .m_at_most_two(b_convert_few)
  );

  always @* begin : b_patch
    integer way_index;
    reg patch_all;
    reg patch;
    reg resolved;
    reg [DATA_W-1:0] entry;

    patch_all = b_patch_same_reg & (repair_valid_reg | |dropped_reg);
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      patch = b_patch_same_reg & ((repair_valid_reg & repair_mask_reg[way_index])
          | dropped_reg[way_index]);
      resolved = b_patch_same_reg & resolved_reg[way_index];
      entry = patch ? repair_data_reg[way_index*DATA_W+:DATA_W]
          : b_image_reg[way_index*DATA_W+:DATA_W];
      b_image[way_index*DATA_W+:DATA_W] = entry;
      b_corrected[way_index] = b_corrected_reg[way_index] & ~patch & ~resolved;
      b_uncorrectable[way_index] = b_uncorrectable_reg[way_index] & ~patch & ~resolved;
      b_live[way_index] = patch ? (entry[`KMR_DIR_E_STATE] == `KMR_DIR_ST_VALID)
          : b_live_reg[way_index];
      b_free[way_index] = patch ? (entry[`KMR_DIR_E_STATE] == `KMR_DIR_ST_INV)
          : b_free_reg[way_index];
      b_port_hit[way_index] = s_update_accept & (s_update_set == b_set_reg)
          & (s_update_way == way_index[WAY_W-1:0]);
    end
    b_bcast = patch_all ? (repair_has_bcast_reg ? repair_bcast_reg : {WAYS{1'b0}}) : b_bcast_reg;
    b_count = patch_all ? repair_count_reg : b_count_reg;

    // Ways written by the port since the forward are left to that write. An uncorrectable way that
    // the home tracker holds is freed and not counted, because its holder writes it whole at its
    // end, and its line cannot be the line of this access.
    b_fix = b_corrected & ~b_held_reg;
    b_clear = b_uncorrectable & (b_busy_reg | b_held_reg);
    b_convert = b_uncorrectable & ~b_busy_reg & ~b_held_reg;
    b_convert_first = lowest_way(b_convert);
    b_reported = b_corrected | b_uncorrectable;
  end

  always @* begin : b_repair
    integer way_index;
    reg has_bcast;
    reg convert_one;
    reg convert_two;
    reg release_now;
    reg saturated;
    reg bcast_write;
    reg bcast_free;
    reg [COUNT_W:0] count_sum;
    reg [COUNT_W-1:0] new_count;
    reg [COUNT_W-1:0] first_count;
    reg [DATA_W-1:0] new_entry;
    reg [DATA_W-1:0] first_entry;

    has_bcast = |b_bcast;
    convert_one = |b_convert;
    convert_two = |(b_convert & ~b_convert_first);

    // lost ways counted, three or more saturate
    release_now = (b_op_reg == OP_RELEASE) & has_bcast;
    saturated = b_count == COUNT_FULL;
    count_sum = {1'b0, b_count} + {{(COUNT_W - 1) {1'b0}}, convert_two, convert_one & ~convert_two}
        - {{COUNT_W{1'b0}}, release_now};
    new_count = (~b_convert_few | count_sum[COUNT_W]) ? COUNT_FULL : count_sum[COUNT_W-1:0];
    bcast_write = has_bcast & ~saturated & (convert_one | release_now)
        & ~(convert_one & ~convert_two & release_now);
    bcast_free = bcast_write & release_now & ~convert_one & (b_count == COUNT_ONE);
    if (|(b_uncorrectable & b_near_bcast_reg) | ~b_convert_few) begin
      first_count = COUNT_FULL;
    end else begin
      first_count = convert_two ? COUNT_TWO : COUNT_ONE;
    end
    new_entry = broadcast_entry(new_count);
    first_entry = broadcast_entry(first_count);

    b_mask = b_fix | b_convert | (b_clear & ~b_held_reg) | (b_bcast & {WAYS{bcast_write}});
    for (way_index = 0; way_index < WAYS; way_index = way_index + 1) begin
      if (b_bcast[way_index] & bcast_write) begin
        b_repair_data[way_index*DATA_W+:DATA_W] = bcast_free ? {DATA_W{1'b0}} : new_entry;
      end else if (b_convert_first[way_index] & ~has_bcast) begin
        b_repair_data[way_index*DATA_W+:DATA_W] = first_entry;
      end else if (b_convert[way_index] | b_clear[way_index]) begin
        b_repair_data[way_index*DATA_W+:DATA_W] = {DATA_W{1'b0}};
      end else begin
        b_repair_data[way_index*DATA_W+:DATA_W] = b_image[way_index*DATA_W+:DATA_W];
      end
    end

    b_post_bcast = has_bcast ? (b_bcast & {WAYS{~bcast_free}}) : b_convert_first;
    b_post_free = b_free | b_clear | (b_convert & ~b_post_bcast) | (b_bcast & {WAYS{bcast_free}});
    b_post_count = has_bcast ? (bcast_write ? new_count : b_count) : first_count;
    b_corrected_entry = select_entry(lowest_way(b_corrected), b_image);
    b_uncorrectable_entry = select_entry(lowest_way(b_uncorrectable), b_image);
  end

  assign m_report_valid = b_valid_reg;
  assign m_report_set   = b_set_reg;
  assign m_report_ways  = b_reported;

  // The errors that an access reports are gone after it, even where the port overwrote them, so
  // the access behind it on the same set does not report them again. That access also sees the
  // repairs that the port write replaced, because it reads the port write only as held.
  always @(posedge clk) begin
    if (rst) begin
      repair_valid_reg <= 1'b0;
      resolved_reg <= {WAYS{1'b0}};
      dropped_reg <= {WAYS{1'b0}};
    end else begin
      repair_valid_reg <= b_valid_reg & |(b_mask & ~b_port_hit);
      resolved_reg <= b_reported & {WAYS{b_valid_reg}};
      dropped_reg <= b_mask & b_port_hit & {WAYS{b_valid_reg}};
    end
    repair_set_reg <= b_set_reg;
    repair_mask_reg <= b_mask & ~b_port_hit;
    repair_data_reg <= b_repair_data;
    repair_has_bcast_reg <= |b_post_bcast;
    repair_bcast_reg <= b_post_bcast;
    repair_count_reg <= b_post_count;
  end

  // result registers
  reg [1:0] r_op_reg;
  reg [LINE_W-1:0] r_line_reg;
  reg [IMAGE_W-1:0] r_image_reg;
  reg [WAYS-1:0] r_live_reg;
  reg [WAYS-1:0] r_free_reg;
  reg [WAYS-1:0] r_hit_reg;
  reg r_bcast_reg;
  reg [WAYS-1:0] r_busy_reg;
  reg [WAYS-1:0] r_corrected_reg;
  reg [WAYS-1:0] r_uncorrectable_reg;
  reg [TAG_W-1:0] r_corrected_tag_reg;
  reg [TAG_W-1:0] r_uncorrectable_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= b_valid_reg;
    end
    r_op_reg <= b_op_reg;
    r_set_reg <= b_set_reg;
    r_line_reg <= b_line_reg;
    r_image_reg <= b_repair_data;
    r_live_reg <= b_live;
    r_free_reg <= b_post_free;
    r_hit_reg <= b_hit_reg;
    r_bcast_reg <= |b_post_bcast;
    r_busy_reg <= b_busy_reg;
    r_corrected_reg <= b_corrected;
    r_uncorrectable_reg <= b_uncorrectable;
    r_corrected_tag_reg <= b_corrected_entry[`KMR_DIR_E_TAG];
    r_uncorrectable_tag_reg <= b_uncorrectable_entry[`KMR_DIR_E_TAG];
  end

  // victim, hit entry and error reports
  kmr_dir_result u_result (
      .clk(clk),
      .rst(rst),
      .socket_id(socket_id),
      .slice_id(slice_id),
      .s_valid(r_valid_reg),
      .s_op(r_op_reg),
      .s_set(r_set_reg),
      .s_line(r_line_reg),
      .s_image(r_image_reg),
      .s_live(r_live_reg),
      .s_free(r_free_reg),
      .s_hit(r_hit_reg),
      .s_bcast(r_bcast_reg),
      .s_busy(r_busy_reg),
      .s_corrected(r_corrected_reg),
      .s_uncorrectable(r_uncorrectable_reg),
      .s_corrected_tag(r_corrected_tag_reg),
      .s_uncorrectable_tag(r_uncorrectable_tag_reg),
      .s_next_set(b_set_reg),
      .m_result_valid(m_result_valid),
      .m_result_op(m_result_op),
      .m_result_line(m_result_line),
      .m_result_set(m_result_set),
      .m_result_hit(m_result_hit),
      .m_result_hit_way(m_result_hit_way),
      .m_result_sharers(m_result_sharers),
      .m_result_owned(m_result_owned),
      .m_result_bcast(m_result_bcast),
      .m_result_victim_valid(m_result_victim_valid),
      .m_result_victim_free(m_result_victim_free),
      .m_result_victim_way(m_result_victim_way),
      .m_result_victim_line(m_result_victim_line),
      .m_result_victim_sharers(m_result_victim_sharers),
      .m_result_victim_owned(m_result_victim_owned),
      .m_result_entries(m_result_entries),
      .m_result_busy(m_result_busy),
      .m_err_ce_valid(m_err_ce_valid),
      .m_err_ce_count(m_err_ce_count),
      .m_err_ce_way(m_err_ce_way),
      .m_err_ce_line(m_err_ce_line),
      .m_err_ue_valid(m_err_ue_valid),
      .m_err_ue_count(m_err_ue_count),
      .m_err_ue_way(m_err_ue_way),
      .m_err_ue_line(m_err_ue_line)
  );

endmodule
