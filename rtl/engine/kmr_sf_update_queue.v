`include "kmr_defs.vh"

module kmr_sf_update_queue #(
    parameter WAYS   = `KMR_SF_WAYS,
    parameter DATA_W = `KMR_SF_DATA_W,
    parameter SETS   = `KMR_SF_SLICE_SETS,
    parameter BANKS  = `KMR_SF_BANKS,
    parameter DEPTH  = 16,
    parameter IMAGES = 4
) (
    input clk,
    input rst,
    input s_init_done,

    input s_build_valid,
    input [$clog2(SETS)-1:0] s_build_set,
    input [$clog2(WAYS)-1:0] s_build_way,
    input [DATA_W-1:0] s_build_mask,
    input [DATA_W-1:0] s_build_value,

    input s_direct_valid,
    input [$clog2(SETS)-1:0] s_direct_set,
    input [$clog2(WAYS)-1:0] s_direct_way,
    input [DATA_W-1:0] s_direct_mask,
    input [DATA_W-1:0] s_direct_value,

    output [$clog2(DEPTH+1)-1:0] m_free_count,

    input s_issue_valid,
    input [$clog2(SETS)-1:0] s_issue_set,
    output m_issue_hold,
    input s_read_stage_valid,
    input [$clog2(SETS)-1:0] s_read_stage_set,
    input s_ecc_stage_valid,
    input [$clog2(SETS)-1:0] s_ecc_stage_set,

    output [WAYS-1:0] m_fwd_valid,
    output [WAYS*DATA_W-1:0] m_fwd_mask,
    output [WAYS*DATA_W-1:0] m_fwd_value,
    output m_image_valid,
    output [WAYS*DATA_W-1:0] m_image_data,
    output [WAYS-1:0] m_image_bad,

    output m_read_valid,
    output [$clog2(SETS)-1:0] m_read_set,
    input [WAYS*DATA_W-1:0] s_read_data,
    input [WAYS-1:0] s_read_corrected,
    input [WAYS-1:0] s_read_uncorrectable,

    output m_write_valid,
    input s_write_ready,
    output [$clog2(SETS)-1:0] m_write_set,
    output [WAYS*DATA_W-1:0] m_write_data,

    output m_error_valid,
    output [$clog2(SETS)-1:0] m_error_set,
    output [WAYS-1:0] m_error_corrected,
    output [WAYS-1:0] m_error_uncorrectable
);

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam BANK_W = $clog2(BANKS);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam IMAGE_COUNT_W = $clog2(IMAGES + 1);
  localparam LINE_DATA_W = WAYS * DATA_W;
  localparam ID_W = 2;
  localparam [1:0] STATE_INVALID = `KMR_SF_ST_INV;

  // two writes of one way in order, older first
  // A partial write lands only on a correctable valid entry. An entry of all ones is an
  // uncorrectable entry that was written back.
  function [2*DATA_W-1:0] compose;
    input [DATA_W-1:0] older_mask;
    input [DATA_W-1:0] older_value;
    input [DATA_W-1:0] younger_mask;
    input [DATA_W-1:0] younger_value;
    reg [DATA_W-1:0] merged;
    reg older_takes;
    begin
      merged = older_value & ~younger_mask | younger_value & younger_mask;
      older_takes = (older_value[DATA_W-1:DATA_W-2] != STATE_INVALID) & ~(&older_value);
      if (&younger_mask) begin
        compose = {younger_mask, younger_value};
      end else if (&older_mask) begin
        compose = {older_mask, older_takes ? merged : older_value};
      end else if ((|older_mask[DATA_W-1:DATA_W-2])
          && older_value[DATA_W-1:DATA_W-2] == STATE_INVALID) begin
        compose = {older_mask, older_value};
      end else begin
        compose = {older_mask | younger_mask, merged};
      end
    end
  endfunction

  function [DEPTH-1:0] lowest_slot;
    input [DEPTH-1:0] vector;
    integer shift;
    reg [DEPTH-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < DEPTH; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_slot = vector & ~below;
    end
  endfunction

  function [DEPTH-1:0] highest_slot;
    input [DEPTH-1:0] vector;
    integer shift;
    reg [DEPTH-1:0] above;
    begin
      above = vector >> 1;
      for (shift = 1; shift < DEPTH; shift = shift * 2) begin
        above = above | (above >> shift);
      end
      highest_slot = vector & ~above;
    end
  endfunction

  function [IMAGES-1:0] lowest_image;
    input [IMAGES-1:0] vector;
    integer shift;
    reg [IMAGES-1:0] below;
    begin
      below = vector << 1;
      for (shift = 1; shift < IMAGES; shift = shift * 2) begin
        below = below | (below << shift);
      end
      lowest_image = vector & ~below;
    end
  endfunction

  function [IMAGE_COUNT_W-1:0] image_count;
    input [IMAGES-1:0] vector;
    integer image;
    begin
      image_count = {IMAGE_COUNT_W{1'b0}};
      for (image = 0; image < IMAGES; image = image + 1) begin
        image_count = image_count + {{(IMAGE_COUNT_W - 1) {1'b0}}, vector[image]};
      end
    end
  endfunction

  function [COUNT_W-1:0] slot_count;
    input [DEPTH-1:0] vector;
    integer slot;
    begin
      slot_count = {COUNT_W{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        slot_count = slot_count + {{(COUNT_W - 1) {1'b0}}, vector[slot]};
      end
    end
  endfunction

  // queue slots
  reg [DEPTH-1:0] slot_valid_reg;
  reg [DEPTH-1:0] slot_valid_next;
  reg [DEPTH-1:0] slot_batch_reg;
  reg [DEPTH-1:0] slot_batch_next;
  reg [DEPTH-1:0] slot_blocked_reg;
  reg [DEPTH-1:0] slot_blocked_next;
  reg [DEPTH-1:0] slot_forward_reg;
  reg [DEPTH-1:0] slot_forward_next;
  reg [ID_W-1:0] slot_id_reg[0:DEPTH-1];
  reg [ID_W-1:0] slot_id_next[0:DEPTH-1];
  reg [SET_W-1:0] slot_set_reg[0:DEPTH-1];
  reg [SET_W-1:0] slot_set_next[0:DEPTH-1];
  reg [WAY_W-1:0] slot_way_reg[0:DEPTH-1];
  reg [WAY_W-1:0] slot_way_next[0:DEPTH-1];
  reg [WAYS-1:0] slot_way_hot_reg[0:DEPTH-1];
  reg [WAYS-1:0] slot_way_hot_next[0:DEPTH-1];
  reg [DATA_W-1:0] slot_mask_reg[0:DEPTH-1];
  reg [DATA_W-1:0] slot_mask_next[0:DEPTH-1];
  reg [DATA_W-1:0] slot_value_reg[0:DEPTH-1];
  reg [DATA_W-1:0] slot_value_next[0:DEPTH-1];
  reg [COUNT_W-1:0] free_count_reg;

  // read-modify-write stages: picked, read issued, two array cycles, merge
  reg pick_valid_reg;
  reg [SET_W-1:0] pick_set_reg;
  reg [ID_W-1:0] pick_id_reg;
  reg [ID_W-1:0] next_id_reg;
  reg first_valid_reg;
  reg [SET_W-1:0] first_set_reg;
  reg [ID_W-1:0] first_id_reg;
  reg second_valid_reg;
  reg [SET_W-1:0] second_set_reg;
  reg [ID_W-1:0] second_id_reg;
  reg merge_valid_reg;
  reg [SET_W-1:0] merge_set_reg;
  reg [ID_W-1:0] merge_id_reg;

  // set images from the merge until their write is accepted
  reg [IMAGES-1:0] image_valid_reg;
  reg [IMAGES-1:0] image_forward_reg;
  reg [SET_W-1:0] image_set_reg[0:IMAGES-1];
  reg [LINE_DATA_W-1:0] image_data_reg[0:IMAGES-1];
  reg [WAYS-1:0] image_bad_reg[0:IMAGES-1];

  // error report
  reg error_valid_reg;
  reg [SET_W-1:0] error_set_reg;
  reg [WAYS-1:0] error_corrected_reg;
  reg [WAYS-1:0] error_uncorrectable_reg;

  // image write, first one clear of the lookups in the two stages behind the issue
  reg [IMAGES-1:0] writable;
  reg [IMAGES-1:0] issue_conflict;
  wire [IMAGES-1:0] write_one_hot;
  wire [IMAGES-1:0] write_done;
  reg [SET_W-1:0] write_set;
  reg [LINE_DATA_W-1:0] write_data;

  always @* begin : b_write_select
    integer image;

    for (image = 0; image < IMAGES; image = image + 1) begin
      writable[image] = image_valid_reg[image]
          & ~(s_read_stage_valid & (image_set_reg[image] == s_read_stage_set))
          & ~(s_ecc_stage_valid & (image_set_reg[image] == s_ecc_stage_set));
      issue_conflict[image] = image_valid_reg[image] & (image_set_reg[image] == s_issue_set);
    end
  end

  assign write_one_hot = lowest_image(writable);
  assign write_done = write_one_hot & {IMAGES{s_write_ready}};

  always @* begin : b_write_mux
    integer image;

    write_set  = {SET_W{1'b0}};
    write_data = {LINE_DATA_W{1'b0}};
    for (image = 0; image < IMAGES; image = image + 1) begin
      write_set  = write_set | (image_set_reg[image] & {SET_W{write_one_hot[image]}});
      write_data = write_data | (image_data_reg[image] & {LINE_DATA_W{write_one_hot[image]}});
    end
  end

  assign m_write_valid = |writable;
  assign m_write_set   = write_set;
  assign m_write_data  = write_data;
  assign m_issue_hold  = s_issue_valid & (|issue_conflict);

  // fair pick of a set with no read-modify-write in flight
  reg [DEPTH-1:0] eligible;
  wire pick_room;
  wire pick_go;
  wire pick_any;
  wire [DEPTH-1:0] pick_grant;
  wire [$clog2(DEPTH)-1:0] pick_index;
  wire read_go;
  wire [IMAGE_COUNT_W-1:0] images_busy;

  always @* begin : b_eligible
    integer slot;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      eligible[slot] = slot_valid_reg[slot] & ~slot_batch_reg[slot] & ~slot_blocked_reg[slot]
          & ~(pick_valid_reg & (slot_set_reg[slot] == pick_set_reg));
    end
  end

  // every read-modify-write in flight holds an image slot from its pick
  assign images_busy = image_count(
      image_valid_reg
  ) + image_count(
      {{(IMAGES - 1) {1'b0}}, pick_valid_reg}
  ) + image_count(
      {{(IMAGES - 1) {1'b0}}, first_valid_reg}
  ) + image_count(
      {{(IMAGES - 1) {1'b0}}, second_valid_reg}
  ) + image_count(
      {{(IMAGES - 1) {1'b0}}, merge_valid_reg}
  );

  // the read waits for a bank other than the one the lookup issue may use
  assign read_go = pick_valid_reg
      & ~(s_issue_valid & (pick_set_reg[BANK_W-1:0] == s_issue_set[BANK_W-1:0]));
  assign pick_room = s_init_done & (~pick_valid_reg | read_go) & (images_busy < IMAGES);
  assign pick_go = pick_room & pick_any;

  kmr_rr_arb #(
      .N(DEPTH)
  ) u_pick (
      .clk(clk),
      .rst(rst),
      .s_request(eligible),
      .s_accept(pick_room),
      .m_valid(pick_any),
      .m_grant(pick_grant),
      .m_index(pick_index)
  );

  assign m_read_valid = read_go;
  assign m_read_set   = pick_set_reg;

  // merge of the batch of the read set, one slot per way at most
  reg [DEPTH-1:0] merge_batch;
  reg [WAYS-1:0] merge_hit;
  reg [LINE_DATA_W-1:0] merged_data;
  reg [WAYS-1:0] merged_bad;

  always @* begin : b_merge
    integer slot;
    integer way;
    reg [DATA_W-1:0] base;
    reg [DATA_W-1:0] mask;
    reg [DATA_W-1:0] value;
    reg [DATA_W-1:0] written;
    reg written_marked;
    reg base_marked;
    reg changes;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      merge_batch[slot] = merge_valid_reg & slot_valid_reg[slot] & slot_batch_reg[slot]
          & (slot_id_reg[slot] == merge_id_reg);
    end
    for (way = 0; way < WAYS; way = way + 1) begin
      merge_hit[way] = 1'b0;
      mask = {DATA_W{1'b0}};
      value = {DATA_W{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (merge_batch[slot] & slot_way_hot_reg[slot][way]) begin
          merge_hit[way] = 1'b1;
          mask = mask | slot_mask_reg[slot];
          value = value | slot_value_reg[slot];
        end
      end

      // an uncorrectable way that the batch does not replace is written back marked
      base = s_read_data[way*DATA_W+:DATA_W];
      written = base & ~mask | value & mask;
      written_marked = &written;
      base_marked = &base;
      changes = merge_hit[way] & ((&mask) | ~s_read_uncorrectable[way] & ~base_marked
          & (base[DATA_W-1:DATA_W-2] != STATE_INVALID));
      if (changes) begin
        merged_data[way*DATA_W+:DATA_W] = written;
        merged_bad[way] = written_marked;
      end else if (s_read_uncorrectable[way]) begin
        merged_data[way*DATA_W+:DATA_W] = {DATA_W{1'b1}};
        merged_bad[way] = 1'b1;
      end else begin
        merged_data[way*DATA_W+:DATA_W] = base;
        merged_bad[way] = base_marked;
      end
    end
  end

  // image slot for the merge
  wire [IMAGES-1:0] image_alloc;

  assign image_alloc = lowest_image(~image_valid_reg) & {IMAGES{merge_valid_reg}};

  // a push merges into the slot of its set and way, or takes a free slot
  reg [DEPTH-1:0] build_match;
  reg [DEPTH-1:0] direct_match;
  reg [DEPTH-1:0] frozen;
  wire build_merges;
  wire direct_merges;
  wire [DEPTH-1:0] build_alloc;
  wire [DEPTH-1:0] direct_alloc;

  always @* begin : b_push_match
    integer slot;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      // the batch taken by this cycle's merge is frozen
      frozen[slot] = merge_batch[slot];
      build_match[slot] = s_build_valid & slot_valid_reg[slot] & ~frozen[slot]
          & (slot_set_reg[slot] == s_build_set) & (slot_way_reg[slot] == s_build_way);
      direct_match[slot] = s_direct_valid & slot_valid_reg[slot] & ~frozen[slot]
          & (slot_set_reg[slot] == s_direct_set) & (slot_way_reg[slot] == s_direct_way);
    end
  end

  assign build_merges  = |build_match;
  assign direct_merges = |direct_match;
  assign build_alloc   = lowest_slot(~slot_valid_reg) & {DEPTH{s_build_valid & ~build_merges}};
  assign direct_alloc  = highest_slot(~slot_valid_reg) & {DEPTH{s_direct_valid & ~direct_merges}};

  // status of a new slot from the read-modify-write of its set, if one is in flight
  function [ID_W+1:0] new_status;
    input [SET_W-1:0] set;
    input [IMAGES-1:0] done;
    integer image;
    reg blocked;
    begin
      blocked = merge_valid_reg & (merge_set_reg == set);
      for (image = 0; image < IMAGES; image = image + 1) begin
        blocked = blocked | image_valid_reg[image] & ~done[image] & (image_set_reg[image] == set);
      end
      if (pick_valid_reg & (pick_set_reg == set)) begin
        new_status = {1'b1, 1'b0, pick_id_reg};
      end else if (first_valid_reg & (first_set_reg == set)) begin
        new_status = {1'b1, 1'b0, first_id_reg};
      end else if (second_valid_reg & (second_set_reg == set)) begin
        new_status = {1'b1, 1'b0, second_id_reg};
      end else begin
        new_status = {1'b0, blocked, {ID_W{1'b0}}};
      end
    end
  endfunction

  wire [ID_W+1:0] build_status;
  wire [ID_W+1:0] direct_status;
  wire [WAYS-1:0] build_way_hot;
  wire [WAYS-1:0] direct_way_hot;

  assign build_status   = new_status(s_build_set, write_done);
  assign direct_status  = new_status(s_direct_set, write_done);
  assign build_way_hot  = {{(WAYS - 1) {1'b0}}, 1'b1} << s_build_way;
  assign direct_way_hot = {{(WAYS - 1) {1'b0}}, 1'b1} << s_direct_way;

  // slot next state
  wire ecc_build;
  wire ecc_direct;
  reg [SET_W-1:0] written_set;
  reg written_valid;

  assign ecc_build  = s_ecc_stage_set == s_build_set;
  assign ecc_direct = s_ecc_stage_set == s_direct_set;

  always @* begin : b_written
    integer image;

    written_valid = |write_done;
    written_set   = {SET_W{1'b0}};
    for (image = 0; image < IMAGES; image = image + 1) begin
      written_set = written_set | (image_set_reg[image] & {SET_W{write_done[image]}});
    end
  end

  always @* begin : b_slot_next
    integer slot;
    reg [2*DATA_W-1:0] build_merged;
    reg [2*DATA_W-1:0] direct_merged;

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      build_merged =
          compose(slot_mask_reg[slot], slot_value_reg[slot], s_build_mask, s_build_value);
      direct_merged =
          compose(slot_mask_reg[slot], slot_value_reg[slot], s_direct_mask, s_direct_value);
      slot_valid_next[slot] = slot_valid_reg[slot] & ~frozen[slot];
      slot_batch_next[slot] = slot_batch_reg[slot];
      slot_blocked_next[slot] = slot_blocked_reg[slot];
      slot_id_next[slot] = slot_id_reg[slot];
      slot_set_next[slot] = slot_set_reg[slot];
      slot_way_next[slot] = slot_way_reg[slot];
      slot_way_hot_next[slot] = slot_way_hot_reg[slot];
      slot_mask_next[slot] = slot_mask_reg[slot];
      slot_value_next[slot] = slot_value_reg[slot];
      slot_forward_next[slot] = s_ecc_stage_valid & slot_valid_reg[slot] & ~frozen[slot]
          & (slot_set_reg[slot] == s_ecc_stage_set);

      // the picked set joins its batch while the read is pending
      if (pick_valid_reg & (slot_set_reg[slot] == pick_set_reg) & ~slot_batch_reg[slot]) begin
        slot_batch_next[slot] = 1'b1;
        slot_id_next[slot] = pick_id_reg;
      end

      // a written image releases the slots that waited for it
      if (written_valid & (slot_set_reg[slot] == written_set)) begin
        slot_blocked_next[slot] = 1'b0;
      end

      if (build_match[slot]) begin
        {slot_mask_next[slot], slot_value_next[slot]} = build_merged;
      end
      if (direct_match[slot]) begin
        {slot_mask_next[slot], slot_value_next[slot]} = direct_merged;
      end

      if (build_alloc[slot]) begin
        slot_valid_next[slot] = 1'b1;
        slot_batch_next[slot] = build_status[ID_W+1];
        slot_blocked_next[slot] = build_status[ID_W];
        slot_id_next[slot] = build_status[ID_W-1:0];
        slot_set_next[slot] = s_build_set;
        slot_way_next[slot] = s_build_way;
        slot_way_hot_next[slot] = build_way_hot;
        slot_mask_next[slot] = s_build_mask;
        slot_value_next[slot] = s_build_value;
        slot_forward_next[slot] = s_ecc_stage_valid & ecc_build;
      end
      if (direct_alloc[slot]) begin
        slot_valid_next[slot] = 1'b1;
        slot_batch_next[slot] = direct_status[ID_W+1];
        slot_blocked_next[slot] = direct_status[ID_W];
        slot_id_next[slot] = direct_status[ID_W-1:0];
        slot_set_next[slot] = s_direct_set;
        slot_way_next[slot] = s_direct_way;
        slot_way_hot_next[slot] = direct_way_hot;
        slot_mask_next[slot] = s_direct_mask;
        slot_value_next[slot] = s_direct_value;
        slot_forward_next[slot] = s_ecc_stage_valid & ecc_direct;
      end

      if (~slot_valid_next[slot]) begin
        slot_batch_next[slot]   = 1'b0;
        slot_blocked_next[slot] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin : b_slot_regs
    integer slot;

    if (rst) begin
      slot_valid_reg   <= {DEPTH{1'b0}};
      slot_batch_reg   <= {DEPTH{1'b0}};
      slot_blocked_reg <= {DEPTH{1'b0}};
      slot_forward_reg <= {DEPTH{1'b0}};
      free_count_reg   <= DEPTH[COUNT_W-1:0];
    end else begin
      slot_valid_reg   <= slot_valid_next;
      slot_batch_reg   <= slot_batch_next;
      slot_blocked_reg <= slot_blocked_next;
      slot_forward_reg <= slot_forward_next;
      free_count_reg   <= slot_count(~slot_valid_next);
    end
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      slot_id_reg[slot] <= slot_id_next[slot];
      slot_set_reg[slot] <= slot_set_next[slot];
      slot_way_reg[slot] <= slot_way_next[slot];
      slot_way_hot_reg[slot] <= slot_way_hot_next[slot];
      slot_mask_reg[slot] <= slot_mask_next[slot];
      slot_value_reg[slot] <= slot_value_next[slot];
    end
  end

  assign m_free_count = free_count_reg;

  // read-modify-write stage registers
  reg [SET_W-1:0] pick_set;

  always @* begin : b_pick_set
    integer slot;

    pick_set = {SET_W{1'b0}};
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      pick_set = pick_set | (slot_set_reg[slot] & {SET_W{pick_grant[slot]}});
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pick_valid_reg <= 1'b0;
      first_valid_reg <= 1'b0;
      second_valid_reg <= 1'b0;
      merge_valid_reg <= 1'b0;
      next_id_reg <= {ID_W{1'b0}};
    end else begin
      if (pick_go) begin
        pick_valid_reg <= 1'b1;
        next_id_reg <= next_id_reg + 1'b1;
      end else if (read_go) begin
        pick_valid_reg <= 1'b0;
      end
      first_valid_reg  <= read_go;
      second_valid_reg <= first_valid_reg;
      merge_valid_reg  <= second_valid_reg;
    end
    if (pick_go) begin
      pick_set_reg <= pick_set;
      pick_id_reg  <= next_id_reg;
    end
    first_set_reg  <= pick_set_reg;
    first_id_reg   <= pick_id_reg;
    second_set_reg <= first_set_reg;
    second_id_reg  <= first_id_reg;
    merge_set_reg  <= second_set_reg;
    merge_id_reg   <= second_id_reg;
  end

  // images
  reg [IMAGES-1:0] image_forward_next;

  always @* begin : b_image_forward
    integer image;

    for (image = 0; image < IMAGES; image = image + 1) begin
      if (image_alloc[image]) begin
        image_forward_next[image] = s_ecc_stage_valid & (merge_set_reg == s_ecc_stage_set);
      end else begin
        image_forward_next[image] = s_ecc_stage_valid & image_valid_reg[image] & ~write_done[image]
            & (image_set_reg[image] == s_ecc_stage_set);
      end
    end
  end

  always @(posedge clk) begin : b_image_regs
    integer image;

    if (rst) begin
      image_valid_reg   <= {IMAGES{1'b0}};
      image_forward_reg <= {IMAGES{1'b0}};
    end else begin
      image_valid_reg   <= (image_valid_reg & ~write_done) | image_alloc;
      image_forward_reg <= image_forward_next;
    end
    for (image = 0; image < IMAGES; image = image + 1) begin
      if (image_alloc[image]) begin
        image_set_reg[image]  <= merge_set_reg;
        image_data_reg[image] <= merged_data;
        image_bad_reg[image]  <= merged_bad;
      end
    end
  end

  // errors seen by the merge read, reported once the corrected set is staged for writing
  always @(posedge clk) begin
    if (rst) begin
      error_valid_reg <= 1'b0;
    end else begin
      error_valid_reg <= merge_valid_reg & (|s_read_corrected | (|s_read_uncorrectable));
    end
    error_set_reg <= merge_set_reg;
    error_corrected_reg <= s_read_corrected;
    error_uncorrectable_reg <= s_read_uncorrectable;
  end

  assign m_error_valid = error_valid_reg;
  assign m_error_set = error_set_reg;
  assign m_error_corrected = error_corrected_reg;
  assign m_error_uncorrectable = error_uncorrectable_reg;

  wire unused_pick_index;
  assign unused_pick_index = ^pick_index;

  // forwarding for the lookup in its forward stage
  reg [WAYS-1:0] forward_valid;
  reg [LINE_DATA_W-1:0] forward_mask;
  reg [LINE_DATA_W-1:0] forward_value;
  reg [LINE_DATA_W-1:0] forward_image;
  reg [WAYS-1:0] forward_bad;

  always @* begin : b_forward
    integer slot;
    integer way;
    integer image;

    for (way = 0; way < WAYS; way = way + 1) begin
      forward_valid[way] = 1'b0;
      forward_mask[way*DATA_W+:DATA_W] = {DATA_W{1'b0}};
      forward_value[way*DATA_W+:DATA_W] = {DATA_W{1'b0}};
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        if (slot_forward_reg[slot] & slot_way_hot_reg[slot][way]) begin
          forward_valid[way] = 1'b1;
          forward_mask[way*DATA_W+:DATA_W] = forward_mask[way*DATA_W+:DATA_W] | slot_mask_reg[slot];
          forward_value[way*DATA_W+:DATA_W] =
              forward_value[way*DATA_W+:DATA_W] | slot_value_reg[slot];
        end
      end
    end
    forward_image = {LINE_DATA_W{1'b0}};
    forward_bad   = {WAYS{1'b0}};
    for (image = 0; image < IMAGES; image = image + 1) begin
      forward_image = forward_image | (image_data_reg[image] & {LINE_DATA_W{image_forward_reg[image]}});
      forward_bad = forward_bad | (image_bad_reg[image] & {WAYS{image_forward_reg[image]}});
    end
  end

  assign m_fwd_valid   = forward_valid;
  assign m_fwd_mask    = forward_mask;
  assign m_fwd_value   = forward_value;
  assign m_image_valid = |image_forward_reg;
  assign m_image_data  = forward_image;
  assign m_image_bad   = forward_bad;

endmodule
