`include "kmr_defs.vh"

module kmr_home_walk (
    input clk,
    input rst,
    input [`KMR_SLICE_W-1:0] slice_id,
    input [`KMR_SOCKET_W-1:0] socket_id,
    input [15:0] cfg_hold,
    input [`KMR_LINKS-1:0] link_down,

    // scrub sets from the engine, each one above the last
    input s_scrub_valid,
    input [`KMR_DIR_SET_W-1:0] s_scrub_set,

    // directory walk port and results
    output m_walk_valid,
    input s_walk_ready,
    output [`KMR_DIR_SET_W-1:0] m_walk_set,
    output m_scrub_valid,
    input s_scrub_ready,
    output [`KMR_DIR_SET_W-1:0] m_scrub_set,
    input s_result_valid,
    input [1:0] s_result_op,
    input [`KMR_DIR_WAYS*`KMR_DIR_DATA_W-1:0] s_result_entries,

    // clean-up of one line in a reserved entry of the table, which victims wait for
    output [`KMR_LINE_W-1:0] m_clean_line,
    input s_reserved_free,
    input s_victim_alloc,
    input s_clean_busy,
    output m_clean_alloc,
    output m_clean_wait,

    // links whose hold has passed, and links whose clean-up has ended
    output [`KMR_LINKS-1:0] m_cleaning,
    output [`KMR_LINKS-1:0] m_cleanup_done
);

  localparam LINKS = `KMR_LINKS;
  localparam WAYS = `KMR_DIR_WAYS;
  localparam SET_W = `KMR_DIR_SET_W;
  localparam DATA_W = `KMR_DIR_DATA_W;
  localparam TAG_W = `KMR_DIR_TAG_W;
  // entry fields, as KMR_DIR_E_STATE and KMR_DIR_E_SHARERS
  localparam STATE_LSB = DATA_W - 2;
  localparam SHARERS_LSB = TAG_W;
  localparam LINE_W = `KMR_LINE_W;
  localparam HOLD_W = 16 + 12;
  localparam [1:0] OP_WALK = 2'd2;
  localparam [SET_W-1:0] LAST_SET = {SET_W{1'b1}};

  `include "kmr_dir_line.vh"

  // hold of each lost link, counted from its loss
  reg [HOLD_W-1:0] hold_count_reg[0:LINKS-1];
  reg [LINKS-1:0] cleaning_reg;
  wire [HOLD_W-1:0] hold_limit = {cfg_hold, 12'd0};

  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_hold
      always @(posedge clk) begin
        if (rst | ~link_down[link]) begin
          hold_count_reg[link] <= {HOLD_W{1'b0}};
          cleaning_reg[link]   <= 1'b0;
        end else if (~cleaning_reg[link]) begin
          hold_count_reg[link] <= hold_count_reg[link] + 1'b1;
          cleaning_reg[link]   <= hold_count_reg[link] >= hold_limit;
        end
      end
    end
  endgenerate

  // A pass walks every set of the slice for the links whose hold had passed when it began. A
  // clean-up joins the tail of its line's chain and reads the entry again when its turn comes, so
  // the walk never overtakes a transaction that still changes the line. The set is read again once
  // the clean-up has ended, until no way of the pass is left in it.
  reg running_reg;
  reg issue_reg;
  reg wait_reg;
  reg candidate_reg;
  reg clean_wait_reg;
  reg [SET_W-1:0] set_reg;
  reg [LINKS-1:0] pass_reg;
  reg [LINKS-1:0] done_reg;
  reg [LINE_W-1:0] clean_line_reg;
  reg scrub_valid_reg;
  reg [SET_W-1:0] scrub_set_reg;
  reg [SET_W-1:0] scrub_backlog_reg;

  // The directory holds a scrub set until no lookup wants it, so scrub reads yield to lookups there.
  // Only the clean-up walk reads with the walk operation, and it has one read out at a time.
  wire scrub_take = scrub_valid_reg & s_scrub_ready;
  wire walk_mine = issue_reg & s_walk_ready;
  wire start = ~running_reg & |(cleaning_reg & ~done_reg);
  wire result_mine = s_result_valid & (s_result_op == OP_WALK);

  // ways that still name a link of this pass
  reg [WAYS-1:0] need;
  reg [WAYS-1:0] first;

  always @* begin : b_need
    integer way;

    for (way = 0; way < WAYS; way = way + 1) begin
      need[way] = (s_result_entries[way*DATA_W+STATE_LSB+:2] == `KMR_DIR_ST_VALID)
          & |(s_result_entries[way*DATA_W+SHARERS_LSB+:LINKS] & pass_reg);
    end
    first = need & ~(need - 1'b1);
  end

  reg [TAG_W-1:0] first_tag;

  always @* begin : b_first
    integer way;

    first_tag = {TAG_W{1'b0}};
    for (way = 0; way < WAYS; way = way + 1) begin
      first_tag = first_tag | (s_result_entries[way*DATA_W+:TAG_W] & {TAG_W{first[way]}});
    end
  end

  wire allocate = candidate_reg & s_reserved_free & ~s_victim_alloc;

  always @(posedge clk) begin
    if (rst) begin
      running_reg <= 1'b0;
      issue_reg <= 1'b0;
      wait_reg <= 1'b0;
      candidate_reg <= 1'b0;
      clean_wait_reg <= 1'b0;
      pass_reg <= {LINKS{1'b0}};
      done_reg <= {LINKS{1'b0}};
      scrub_valid_reg <= 1'b0;
      scrub_backlog_reg <= {SET_W{1'b0}};
    end else begin

      if (start) begin
        running_reg <= 1'b1;
        issue_reg <= 1'b1;
        pass_reg <= cleaning_reg & ~done_reg;
      end
      if (walk_mine) begin
        issue_reg <= 1'b0;
        wait_reg  <= 1'b1;
      end

      // the set is done, or one line of it is cleaned and the set read again after the clean-up
      if (wait_reg & result_mine) begin
        wait_reg <= 1'b0;
        if (~|need) begin
          if (set_reg == LAST_SET) begin
            running_reg <= 1'b0;
            done_reg <= done_reg | pass_reg;
          end else begin
            issue_reg <= 1'b1;
          end
        end else begin
          candidate_reg <= 1'b1;
        end
      end
      if (allocate) begin
        candidate_reg  <= 1'b0;
        clean_wait_reg <= 1'b1;
      end
      if (clean_wait_reg & ~s_clean_busy) begin
        clean_wait_reg <= 1'b0;
        issue_reg <= 1'b1;
      end

      // Scrub sets wait behind the clean-up walk and the lookups. The engine steps its set by one,
      // so a set that arrives while others wait is counted and read after them, and none is lost
      // when SCRUB is shorter than the directory's turn. The count stops once it covers every set.
      if (~scrub_valid_reg) begin
        scrub_valid_reg   <= s_scrub_valid;
        scrub_backlog_reg <= {SET_W{1'b0}};
      end else if (scrub_take & ~s_scrub_valid) begin
        if (scrub_backlog_reg == {SET_W{1'b0}}) begin
          scrub_valid_reg <= 1'b0;
        end else begin
          scrub_backlog_reg <= scrub_backlog_reg - 1'b1;
        end
      end else if (~scrub_take & s_scrub_valid & ~&scrub_backlog_reg) begin
        scrub_backlog_reg <= scrub_backlog_reg + 1'b1;
      end
    end

    if (start) begin
      set_reg <= {SET_W{1'b0}};
    end else if (wait_reg & result_mine & ~|need & (set_reg != LAST_SET)) begin
      set_reg <= set_reg + 1'b1;
    end
    if (s_scrub_valid & ~scrub_valid_reg) begin
      scrub_set_reg <= s_scrub_set;
    end else if (scrub_take) begin
      scrub_set_reg <= scrub_set_reg + 1'b1;
    end
    if (wait_reg & result_mine) begin
      clean_line_reg <= entry_line(first_tag, set_reg, socket_id, slice_id);
    end
  end

  assign m_walk_valid = issue_reg;
  assign m_walk_set = set_reg;
  assign m_scrub_valid = scrub_valid_reg;
  assign m_scrub_set = scrub_set_reg;
  assign m_clean_line = clean_line_reg;
  assign m_clean_alloc = allocate;
  assign m_clean_wait = candidate_reg;
  assign m_cleaning = cleaning_reg;
  assign m_cleanup_done = done_reg;

endmodule
