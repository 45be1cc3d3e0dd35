module kmr_hazard_cam_chk #(
    parameter int ENTRIES = 96,
    parameter int LINE_W  = 40,
    parameter int PROBES  = 1
) (
    input logic clk,
    input logic rst,

    input logic s_search_valid,
    input logic [LINE_W-1:0] s_search_line,
    input logic s_search_insert,
    input logic [$clog2(ENTRIES)-1:0] s_search_index,
    input logic m_search_hit,
    input logic s_search_keep,
    input logic m_line_kept,
    input logic [$clog2(ENTRIES)-1:0] m_search_pred,
    input logic s_head_valid,
    input logic [LINE_W-1:0] s_head_line,
    input logic [$clog2(ENTRIES)-1:0] s_head_index,
    input logic s_remove_valid,
    input logic [$clog2(ENTRIES)-1:0] s_remove_index,
    input logic m_wake_valid,
    input logic [$clog2(ENTRIES)-1:0] m_wake_index,
    input logic [PROBES*LINE_W-1:0] s_probe_line,
    input logic [PROBES-1:0] m_probe_hit,
    input logic s_peek_valid,
    input logic [$clog2(ENTRIES)-1:0] s_peek_index,
    input logic m_peek_valid,
    input logic [$clog2(ENTRIES)-1:0] m_peek_index,

    input logic [ENTRIES-1:0] valid_reg,
    input logic [ENTRIES-1:0] has_prev_reg,
    input logic [ENTRIES-1:0] tail_reg,
    input logic [ENTRIES*LINE_W-1:0] line_flat,
    input logic [$clog2(ENTRIES)-1:0] prev_reg[ENTRIES],
    input logic [$clog2(ENTRIES)-1:0] succ_reg[ENTRIES]
);

  localparam int INDEX_W = $clog2(ENTRIES);

  // entry lines as an array
  logic [LINE_W-1:0] line_reg[ENTRIES];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) line_reg[entry] = line_flat[entry*LINE_W+:LINE_W];
  end

  wire insert = s_search_valid && s_search_insert;

  // caller: inserts into free entries, removal of active ones, no removal on a line whose
  // eviction entry is written in the same cycle
  a_insert_index :
  assert property (@(posedge clk) disable iff (rst)
      insert |-> int'(s_search_index) < ENTRIES && !valid_reg[s_search_index]);
  a_head_index :
  assert property (@(posedge clk) disable iff (rst)
      s_head_valid |-> int'(s_head_index) < ENTRIES && !valid_reg[s_head_index]);
  a_two_inserts :
  assert property (@(posedge clk) disable iff (rst)
      insert && s_head_valid |-> s_search_index != s_head_index);
  a_remove_index :
  assert property (@(posedge clk) disable iff (rst)
      s_remove_valid |-> int'(s_remove_index) < ENTRIES && valid_reg[s_remove_index]);
  a_remove_head_line :
  assert property (@(posedge clk) disable iff (rst)
      s_remove_valid && s_head_valid |-> line_reg[s_remove_index] != s_head_line);

  // arrival order of the active entries, an eviction entry ahead of everything on its line
  logic [ENTRIES-1:0] older[ENTRIES];

  always @(posedge clk) begin
    if (insert) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        older[entry][s_search_index] <= valid_reg[entry]
            || (s_head_valid && entry == int'(s_head_index));
      end
      older[s_search_index] <= '0;
    end
    if (s_head_valid) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (!(insert && entry == int'(s_search_index))) older[entry][s_head_index] <= 1'b0;
      end
      older[s_head_index] <= ~(ENTRIES'(1) << s_head_index);
    end
  end

  // structure of every chain
  logic bad_forward;
  logic bad_backward;
  logic bad_skip;
  logic two_heads;
  logic two_tails;
  logic bad_order;

  always_comb begin
    bad_forward = 0;
    bad_backward = 0;
    bad_skip = 0;
    two_heads = 0;
    two_tails = 0;
    bad_order = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (valid_reg[entry] && !tail_reg[entry]) begin
        automatic int next = int'(succ_reg[entry]);
        if (next >= ENTRIES || !valid_reg[next] || line_reg[next] != line_reg[entry]
            || !has_prev_reg[next] || int'(prev_reg[next]) != entry || !older[entry][next])
          bad_forward = 1;
        else
          for (int other = 0; other < ENTRIES; other++) begin
            if (valid_reg[other] && line_reg[other] == line_reg[entry]
                && older[entry][other] && older[other][next])
              bad_skip = 1;
          end
      end
      if (valid_reg[entry] && has_prev_reg[entry]) begin
        automatic int previous = int'(prev_reg[entry]);
        if (previous >= ENTRIES || !valid_reg[previous] || line_reg[previous] != line_reg[entry]
            || tail_reg[previous] || int'(succ_reg[previous]) != entry)
          bad_backward = 1;
      end
      for (int other = entry + 1; other < ENTRIES; other++) begin
        if (valid_reg[entry] && valid_reg[other] && line_reg[entry] == line_reg[other]) begin
          if (!has_prev_reg[entry] && !has_prev_reg[other]) two_heads = 1;
          if (tail_reg[entry] && tail_reg[other]) two_tails = 1;
          if (older[entry][other] == older[other][entry]) bad_order = 1;
        end
      end
    end
  end

  a_forward_link :
  assert property (@(posedge clk) disable iff (rst) !bad_forward);
  a_backward_link :
  assert property (@(posedge clk) disable iff (rst) !bad_backward);
  a_successor_is_next :
  assert property (@(posedge clk) disable iff (rst) !bad_skip);
  a_one_head :
  assert property (@(posedge clk) disable iff (rst) !two_heads);
  a_one_tail :
  assert property (@(posedge clk) disable iff (rst) !two_tails);
  a_total_order :
  assert property (@(posedge clk) disable iff (rst) !bad_order);

  // search result
  logic line_active;
  logic [INDEX_W-1:0] line_tail;

  always_comb begin
    line_active = 0;
    line_tail   = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (valid_reg[entry] && line_reg[entry] == s_search_line) begin
        line_active = 1;
        if (tail_reg[entry]) line_tail = INDEX_W'(entry);
      end
    end
  end

  a_search_hit :
  assert property (@(posedge clk) disable iff (rst) s_search_valid |->
      m_search_hit == (line_active || s_head_valid && s_head_line == s_search_line));
  a_line_kept :
  assert property (@(posedge clk) disable iff (rst)
      m_line_kept && $past(s_search_keep) && s_search_line == $past(s_search_line) |-> line_active);
  a_line_kept_only :
  assert property (@(posedge clk) disable iff (rst) !$past(s_search_keep) |-> !m_line_kept);
  a_search_pred :
  assert property (@(posedge clk) disable iff (rst)
      s_search_valid && line_active |-> m_search_pred == line_tail);

  // wake: exactly the successor of a removed head, or the entry that took a removed tail's place
  logic removed_head;
  logic removed_tail;
  logic [INDEX_W-1:0] removed_succ;
  logic took_place;

  always_comb begin
    removed_head = s_remove_valid && !has_prev_reg[s_remove_index];
    removed_tail = tail_reg[s_remove_index];
    removed_succ = succ_reg[s_remove_index];
    took_place   = insert && removed_tail && line_reg[s_remove_index] == s_search_line;
  end

  a_wake_successor :
  assert property (@(posedge clk) disable iff (rst)
      removed_head && !removed_tail |=> m_wake_valid && m_wake_index == $past(
      removed_succ
  ));
  a_wake_took_place :
  assert property (@(posedge clk) disable iff (rst)
      removed_head && took_place |=> m_wake_valid && m_wake_index == $past(
      s_search_index
  ));
  a_wake_only_head_removal :
  assert property (@(posedge clk) disable iff (rst) m_wake_valid |-> $past(
      removed_head && (!removed_tail || took_place)
  ));

  // the woken entry is the head and the oldest of its line
  logic woken_not_oldest;

  always_comb begin
    woken_not_oldest = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (m_wake_valid && valid_reg[entry] && entry != int'(m_wake_index)
          && line_reg[entry] == line_reg[m_wake_index] && !older[m_wake_index][entry])
        woken_not_oldest = 1;
    end
  end

  a_woken_is_head :
  assert property (@(posedge clk) disable iff (rst)
      m_wake_valid |-> valid_reg[m_wake_index] && !has_prev_reg[m_wake_index]);
  a_woken_in_order :
  assert property (@(posedge clk) disable iff (rst) !woken_not_oldest);

  c_wake :
  cover property (@(posedge clk) disable iff (rst) m_wake_valid);
  c_took_place :
  cover property (@(posedge clk) disable iff (rst) removed_head && took_place);
  c_head_before_chain :
  cover property (@(posedge clk) disable iff (rst) s_head_valid && insert
      && s_head_line == s_search_line && line_active);
  c_middle_removal :
  cover property (@(posedge clk) disable iff (rst)
      s_remove_valid && has_prev_reg[s_remove_index] && !tail_reg[s_remove_index]);


  // a probe hits exactly when an active entry holds its line
  logic [PROBES-1:0] probe_found;

  always_comb begin
    for (int probe = 0; probe < PROBES; probe++) begin
      probe_found[probe] = 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (valid_reg[entry] && line_reg[entry] == s_probe_line[probe*LINE_W+:LINE_W])
          probe_found[probe] = 1;
      end
    end
  end

  a_probe :
  assert property (@(posedge clk) disable iff (rst) m_probe_hit == probe_found);

  // A peek answers with the entry behind the peeked one on its line, and while both are still
  // active one cycle later nothing has come between them.
  logic peeked_valid;
  logic [INDEX_W-1:0] peeked_index;

  always @(posedge clk) begin
    peeked_valid <= !rst && s_peek_valid;
    peeked_index <= s_peek_index;
  end

  a_peek_successor :
  assert property (@(posedge clk) disable iff (rst)
      m_peek_valid && valid_reg[m_peek_index] && valid_reg[peeked_index] |->
      peeked_valid && line_reg[m_peek_index] == line_reg[peeked_index] && !tail_reg[peeked_index]
      && succ_reg[peeked_index] == m_peek_index);

endmodule

bind kmr_hazard_cam kmr_hazard_cam_chk #(
    .ENTRIES(ENTRIES),
    .LINE_W (LINE_W),
    .PROBES (PROBES)
) u_kmr_hazard_cam_chk (
    .clk(clk),
    .rst(rst),
    .s_search_valid(s_search_valid),
    .s_search_line(s_search_line),
    .s_search_insert(s_search_insert),
    .s_search_index(s_search_index),
    .m_search_hit(m_search_hit),
    .s_search_keep(s_search_keep),
    .m_line_kept(m_line_kept),
    .m_search_pred(m_search_pred),
    .s_head_valid(s_head_valid),
    .s_head_line(s_head_line),
    .s_head_index(s_head_index),
    .s_remove_valid(s_remove_valid),
    .s_remove_index(s_remove_index),
    .m_wake_valid(m_wake_valid),
    .m_wake_index(m_wake_index),
    .s_probe_line(s_probe_line),
    .m_probe_hit(m_probe_hit),
    .s_peek_valid(s_peek_valid),
    .s_peek_index(s_peek_index),
    .m_peek_valid(m_peek_valid),
    .m_peek_index(m_peek_index),
    .valid_reg(valid_reg),
    .has_prev_reg(has_prev_reg),
    .tail_reg(tail_reg),
    .line_flat(line_reg),
    .prev_reg(prev_reg),
    .succ_reg(succ_reg)
);
