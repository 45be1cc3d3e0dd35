`include "kmr_defs.vh"

module kmr_hazard_cam #(
    parameter ENTRIES = `KMR_LTT_ENTRIES,
    parameter LINE_W  = `KMR_LINE_W,
    parameter PROBES  = 1
) (
    input clk,
    input rst,

    input s_search_valid,
    input [LINE_W-1:0] s_search_line,
    input s_search_insert,
    input [$clog2(ENTRIES)-1:0] s_search_index,
    output m_search_hit,
    output [$clog2(ENTRIES)-1:0] m_search_pred,

    // the search line is kept for the next cycle, which then reports whether it is still in the
    // cam from an entry that matched it already
    input  s_search_keep,
    output m_line_kept,

    input s_head_valid,
    input [LINE_W-1:0] s_head_line,
    input [$clog2(ENTRIES)-1:0] s_head_index,

    input s_remove_valid,
    input [$clog2(ENTRIES)-1:0] s_remove_index,

    output m_wake_valid,
    output [$clog2(ENTRIES)-1:0] m_wake_index,

    input s_peek_valid,
    input [$clog2(ENTRIES)-1:0] s_peek_index,
    output m_peek_valid,
    output [$clog2(ENTRIES)-1:0] m_peek_index,

    input [PROBES*LINE_W-1:0] s_probe_line,
    output [PROBES-1:0] m_probe_hit
);

  localparam INDEX_W = $clog2(ENTRIES);

  function [INDEX_W-1:0] encode;
    input [ENTRIES-1:0] one_hot;
    integer entry;
    begin
      encode = {INDEX_W{1'b0}};
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (one_hot[entry]) begin
          encode = encode | entry[INDEX_W-1:0];
        end
      end
    end
  endfunction

  function [ENTRIES-1:0] decode;
    input [INDEX_W-1:0] index;
    integer position;
    begin
      decode = {ENTRIES{1'b0}};
      for (position = 0; position < ENTRIES; position = position + 1) begin
        decode[position] = index == position[INDEX_W-1:0];
      end
    end
  endfunction

  // entry state, the lines kept in one vector so that synthesis builds flops and not a memory
  reg [ENTRIES-1:0] valid_reg;
  reg [ENTRIES-1:0] valid_next;
  reg [ENTRIES-1:0] has_prev_reg;
  reg [ENTRIES-1:0] has_prev_next;
  reg [ENTRIES-1:0] tail_reg;
  reg [ENTRIES-1:0] tail_next;
  reg [ENTRIES*LINE_W-1:0] line_reg;
  reg [ENTRIES*LINE_W-1:0] line_next;
  reg [INDEX_W-1:0] prev_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] prev_next[0:ENTRIES-1];
  reg [INDEX_W-1:0] succ_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] succ_next[0:ENTRIES-1];
  reg wake_valid_reg;
  reg wake_valid_next;
  reg [INDEX_W-1:0] wake_index_reg;
  reg [INDEX_W-1:0] wake_index_next;
  reg peek_valid_reg;
  reg [INDEX_W-1:0] peek_index_reg;

  // parallel compare, one instance per line compared, so that synthesis maps each one apart
  wire [ENTRIES-1:0] search_match;
  wire [ENTRIES-1:0] head_match;

  kmr_hazard_cam_match #(
      .ENTRIES(ENTRIES),
      .LINE_W (LINE_W)
  ) u_search_match (
      .s_valid(valid_reg),
      .s_lines(line_reg),
      .s_line (s_search_line),
      .m_match(search_match)
  );

  kmr_hazard_cam_match #(
      .ENTRIES(ENTRIES),
      .LINE_W (LINE_W)
  ) u_head_match (
      .s_valid(valid_reg),
      .s_lines(line_reg),
      .s_line (s_head_line),
      .m_match(head_match)
  );

  // probes ask whether a line has any entry
  genvar probe;
  generate
    for (probe = 0; probe < PROBES; probe = probe + 1) begin : g_probe
      wire [ENTRIES-1:0] probe_match;

      kmr_hazard_cam_match #(
          .ENTRIES(ENTRIES),
          .LINE_W (LINE_W)
      ) u_probe_match (
          .s_valid(valid_reg),
          .s_lines(line_reg),
          .s_line (s_probe_line[probe*LINE_W+:LINE_W]),
          .m_match(probe_match)
      );

      assign m_probe_hit[probe] = |probe_match;
    end
  endgenerate

  wire search_hit;
  wire [ENTRIES-1:0] tail_one_hot;
  wire [INDEX_W-1:0] tail_index;
  wire head_found;
  wire [INDEX_W-1:0] head_index;

  assign search_hit   = |search_match;
  assign tail_one_hot = search_match & tail_reg;
  assign tail_index   = encode(tail_one_hot);
  assign head_found   = |head_match;
  assign head_index   = encode(head_match & ~has_prev_reg);

  // removed entry
  wire removed_has_prev;
  wire removed_tail;
  wire [INDEX_W-1:0] removed_prev;
  wire [INDEX_W-1:0] removed_succ;

  assign removed_has_prev = has_prev_reg[s_remove_index];
  assign removed_tail = tail_reg[s_remove_index];
  assign removed_prev = prev_reg[s_remove_index];
  assign removed_succ = succ_reg[s_remove_index];

  // cases that meet in one cycle
  wire insert;
  wire remove;
  wire head_insert;
  wire same_line;
  wire behind_head_insert;
  wire behind_removed;
  wire insert_is_head;

  assign insert = s_search_valid & s_search_insert;
  assign remove = s_remove_valid;
  assign head_insert = s_head_valid;
  assign same_line = s_head_line == s_search_line;

  // a new line whose eviction entry is written in the same cycle goes behind it
  assign behind_head_insert = insert & head_insert & same_line & ~search_hit;

  // an entry that chains behind a tail ending in the same cycle takes the tail's place
  assign behind_removed = insert & search_hit & remove & (tail_index == s_remove_index);
  assign insert_is_head = ~search_hit & ~behind_head_insert | behind_removed & ~removed_has_prev;

  assign m_search_hit = s_search_valid & (search_hit | head_insert & same_line);
  assign m_search_pred = search_hit ? tail_index : s_head_index;

  // one-hot entries named by the ports and the removed entry's links
  wire [ENTRIES-1:0] remove_hot;
  wire [ENTRIES-1:0] insert_hot;
  wire [ENTRIES-1:0] head_hot;
  wire [ENTRIES-1:0] removed_prev_hot;
  wire [ENTRIES-1:0] removed_succ_hot;

  assign remove_hot = decode(s_remove_index) & {ENTRIES{remove}};
  assign insert_hot = decode(s_search_index) & {ENTRIES{insert}};
  assign head_hot = decode(s_head_index) & {ENTRIES{head_insert}};
  assign removed_prev_hot = decode(removed_prev) & {ENTRIES{remove & removed_has_prev}};
  assign removed_succ_hot = decode(removed_succ) & {ENTRIES{remove & ~removed_tail}};

  always @* begin
    wake_valid_next = remove & ~removed_has_prev & (~removed_tail | behind_removed);
    wake_index_next = removed_tail ? s_search_index : removed_succ;
  end

  // later steps take precedence: links of the searched and evicted lines, unlink of the removed
  // entry, then the new tail and the new head
  always @* begin : b_next
    integer entry;

    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      valid_next[entry] = valid_reg[entry];
      has_prev_next[entry] = has_prev_reg[entry];
      tail_next[entry] = tail_reg[entry];
      line_next[entry*LINE_W+:LINE_W] = line_reg[entry*LINE_W+:LINE_W];
      prev_next[entry] = prev_reg[entry];
      succ_next[entry] = succ_reg[entry];

      // tail of the searched line
      if (insert & search_hit & ~behind_removed & tail_one_hot[entry]) begin
        succ_next[entry] = s_search_index;
        tail_next[entry] = 1'b0;
      end

      // head of the evicted line
      if (head_insert & head_match[entry] & ~has_prev_reg[entry]) begin
        has_prev_next[entry] = 1'b1;
        prev_next[entry] = s_head_index;
      end

      // unlink the removed entry
      if (remove_hot[entry]) begin
        valid_next[entry] = 1'b0;
      end
      if (removed_succ_hot[entry]) begin
        if (removed_has_prev) begin
          prev_next[entry] = removed_prev;
        end else begin
          has_prev_next[entry] = 1'b0;
        end
      end
      if (removed_prev_hot[entry]) begin
        if (!removed_tail) begin
          succ_next[entry] = removed_succ;
        end else if (behind_removed) begin
          succ_next[entry] = s_search_index;
        end else begin
          tail_next[entry] = 1'b1;
        end
      end

      // new tail
      if (insert_hot[entry]) begin
        valid_next[entry] = 1'b1;
        line_next[entry*LINE_W+:LINE_W] = s_search_line;
        has_prev_next[entry] = ~insert_is_head;
        tail_next[entry] = 1'b1;
        if (behind_head_insert) begin
          prev_next[entry] = s_head_index;
        end else if (behind_removed) begin
          prev_next[entry] = removed_prev;
        end else begin
          prev_next[entry] = tail_index;
        end
      end

      // new head
      if (head_hot[entry]) begin
        valid_next[entry] = 1'b1;
        line_next[entry*LINE_W+:LINE_W] = s_head_line;
        has_prev_next[entry] = 1'b0;
        tail_next[entry] = ~head_found & ~behind_head_insert;
        succ_next[entry] = head_found ? head_index : s_search_index;
      end
    end
  end

  always @(posedge clk) begin : b_regs
    integer entry;

    if (rst) begin
      valid_reg <= {ENTRIES{1'b0}};
      has_prev_reg <= {ENTRIES{1'b0}};
      tail_reg <= {ENTRIES{1'b0}};
      wake_valid_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      has_prev_reg <= has_prev_next;
      tail_reg <= tail_next;
      wake_valid_reg <= wake_valid_next;
    end
    wake_index_reg <= wake_index_next;
    line_reg <= line_next;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      prev_reg[entry] <= prev_next[entry];
      succ_reg[entry] <= succ_next[entry];
    end
  end

  assign m_wake_valid = wake_valid_reg;
  assign m_wake_index = wake_index_reg;

  // An entry that stays valid keeps its line, because an entry is written only while it is free,
  // so the matches of the last cycle that are still valid are a subset of this cycle's matches.
  // This keeps the line compare off the path of the caller's issue decision.
  reg [ENTRIES-1:0] kept_match_reg;

  always @(posedge clk) begin
    if (rst) begin
      kept_match_reg <= {ENTRIES{1'b0}};
    end else begin
      kept_match_reg <= search_match & {ENTRIES{s_search_keep}};
    end
  end

  assign m_line_kept = |(kept_match_reg & valid_reg);

  // successor of a peeked entry, when the entry is still in the cam and not its line's tail
  wire peek_found;

  assign peek_found = s_peek_valid & valid_reg[s_peek_index] & ~tail_reg[s_peek_index]
      & ~(remove & (s_remove_index == s_peek_index));

  always @(posedge clk) begin
    if (rst) begin
      peek_valid_reg <= 1'b0;
    end else begin
      peek_valid_reg <= peek_found;
    end
    peek_index_reg <= succ_reg[s_peek_index];
  end

  assign m_peek_valid = peek_valid_reg;
  assign m_peek_index = peek_index_reg;

endmodule
