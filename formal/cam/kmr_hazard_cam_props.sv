module kmr_hazard_cam_props #(
    parameter int ENTRIES = 4,
    parameter int LINE_W  = 4,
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

  logic insert;
  logic [ENTRIES-1:0] older[ENTRIES];
  logic [ENTRIES-1:0] older_next[ENTRIES];
  logic init = 1'b1;

  assign insert = s_search_valid && s_search_insert;

  always @(posedge clk) init <= 1'b0;

  // search line kept from the last cycle
  logic kept;
  logic [LINE_W-1:0] kept_line;

  always @(posedge clk) begin
    kept <= !rst && s_search_keep;
    kept_line <= s_search_line;
  end

  // environment: free indices for inserts, active ones for removal, and no removal on a line
  // whose eviction entry is written in the same cycle
  always @* begin
    if (init) assume (rst);
    if (!rst) begin
      if (insert) assume (!valid_reg[s_search_index]);
      if (s_head_valid) assume (!valid_reg[s_head_index]);
      if (insert && s_head_valid) assume (s_search_index != s_head_index);
      if (s_remove_valid) assume (valid_reg[s_remove_index]);
      if (s_remove_valid && s_head_valid) assume (line_reg[s_remove_index] != s_head_line);
    end
  end

  // arrival order: a new entry is younger than every active one, an eviction entry older
  always @* begin
    for (int entry = 0; entry < ENTRIES; entry++) older_next[entry] = older[entry];
    if (insert) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        older_next[entry][s_search_index] = valid_reg[entry]
            || (s_head_valid && entry == int'(s_head_index));
      end
      older_next[s_search_index] = '0;
    end
    if (s_head_valid) begin
      for (int entry = 0; entry < ENTRIES; entry++) older_next[entry][s_head_index] = 1'b0;
      older_next[s_head_index] = ~(ENTRIES'(1) << s_head_index);
    end
  end

  always @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) older[entry] <= older_next[entry];
  end

  // expected wake: the successor of a removed head, or an entry that took a removed tail's place
  logic expect_wake;
  logic [INDEX_W-1:0] expect_index;
  logic removed_head;
  logic took_place;

  assign removed_head = s_remove_valid && !has_prev_reg[s_remove_index];
  assign took_place = insert && tail_reg[s_remove_index]
      && line_reg[s_remove_index] == s_search_line;

  always @(posedge clk) begin
    if (rst) begin
      expect_wake <= 1'b0;
    end else begin
      expect_wake <= removed_head && (!tail_reg[s_remove_index] || took_place);
    end
    expect_index <= tail_reg[s_remove_index] ? s_search_index : succ_reg[s_remove_index];
  end

  // expected search result
  logic line_active;
  logic [INDEX_W-1:0] line_tail;

  always @* begin
    line_active = 1'b0;
    line_tail   = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (valid_reg[entry] && line_reg[entry] == s_search_line) begin
        line_active = 1'b1;
        if (tail_reg[entry]) line_tail = INDEX_W'(entry);
      end
    end
  end

  always @(posedge clk) begin
    if (!init && !rst) begin
      // search result
      // a kept line reported in the cam is in it, and only a line kept from the last cycle is
      if (m_line_kept && kept_line == s_search_line) assert (line_active);
      if (!kept) assert (!m_line_kept);
      if (s_search_valid) begin
        assert (m_search_hit == (line_active || (s_head_valid && s_head_line == s_search_line)));
        if (line_active) assert (m_search_pred == line_tail);
      end

      // a removed head wakes exactly its successor, and nothing else wakes
      assert (m_wake_valid == expect_wake);
      if (m_wake_valid) assert (m_wake_index == expect_index);

      // the woken entry is the head and the oldest of its line
      if (m_wake_valid) begin
        assert (valid_reg[m_wake_index] && !has_prev_reg[m_wake_index]);
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (valid_reg[entry] && entry != int'(m_wake_index)
              && line_reg[entry] == line_reg[m_wake_index])
            assert (older[m_wake_index][entry]);
        end
      end

      // reachability of the cases that meet in one cycle
      cover (m_wake_valid);
      cover (expect_wake && took_place);
      cover (s_head_valid && insert && s_head_line == s_search_line && line_active);
      cover (s_head_valid && insert && s_head_line == s_search_line && !line_active);
      cover (s_remove_valid && has_prev_reg[s_remove_index] && !tail_reg[s_remove_index]);
      cover (&valid_reg && line_reg[0] == line_reg[1] && line_reg[1] == line_reg[2]
             && line_reg[2] == line_reg[3]);

      for (int entry = 0; entry < ENTRIES; entry++) begin
        // forward link to the next younger entry of the line
        if (valid_reg[entry] && !tail_reg[entry]) begin
          assert (valid_reg[succ_reg[entry]]);
          assert (line_reg[succ_reg[entry]] == line_reg[entry]);
          assert (has_prev_reg[succ_reg[entry]] && prev_reg[succ_reg[entry]] == INDEX_W'(entry));
          assert (older[entry][succ_reg[entry]]);
          for (int other = 0; other < ENTRIES; other++) begin
            if (valid_reg[other] && line_reg[other] == line_reg[entry])
              assert (!(older[entry][other] && older[other][succ_reg[entry]]));
          end
        end

        // backward link
        if (valid_reg[entry] && has_prev_reg[entry]) begin
          assert (valid_reg[prev_reg[entry]]);
          assert (line_reg[prev_reg[entry]] == line_reg[entry]);
          assert (!tail_reg[prev_reg[entry]] && succ_reg[prev_reg[entry]] == INDEX_W'(entry));
        end

        // one head and one tail per line, in a total order
        for (int other = entry + 1; other < ENTRIES; other++) begin
          if (valid_reg[entry] && valid_reg[other] && line_reg[entry] == line_reg[other]) begin
            assert (has_prev_reg[entry] || has_prev_reg[other]);
            assert (!(tail_reg[entry] && tail_reg[other]));
            assert (older[entry][other] != older[other][entry]);
          end
        end
      end
    end
  end


  // a peek answers with the entry behind the peeked one on its line, and while both are still
  // active one cycle later nothing has come between them
  logic peeked_valid;
  logic [INDEX_W-1:0] peeked_index;

  always @(posedge clk) begin
    peeked_valid <= !rst && s_peek_valid;
    peeked_index <= s_peek_index;
  end

  always @(posedge clk) begin
    if (!init && !rst) begin
      if (m_peek_valid) assert (peeked_valid);
      if (m_peek_valid && valid_reg[m_peek_index] && valid_reg[peeked_index]) begin
        assert (line_reg[m_peek_index] == line_reg[peeked_index]);
        assert (!tail_reg[peeked_index] && succ_reg[peeked_index] == m_peek_index);
      end
      cover (m_peek_valid && valid_reg[m_peek_index]);
    end
  end

  // a probe hits exactly when an active entry holds its line
  always @* begin
    if (!rst) begin
      for (int probe = 0; probe < PROBES; probe++) begin
        logic found;
        found = 0;
        for (int entry = 0; entry < ENTRIES; entry++) begin
          if (valid_reg[entry] && line_reg[entry] == s_probe_line[probe*LINE_W+:LINE_W]) found = 1;
        end
        assert (m_probe_hit[probe] == found);
      end
    end
  end

endmodule

bind kmr_hazard_cam kmr_hazard_cam_props #(
    .ENTRIES(ENTRIES),
    .LINE_W (LINE_W),
    .PROBES (PROBES)
) u_props (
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
