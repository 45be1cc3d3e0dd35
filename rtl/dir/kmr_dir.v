`include "kmr_defs.vh"

module kmr_dir (
    input clk,
    input rst,

    input [`KMR_SOCKET_W-1:0] socket_id,
    input [`KMR_SLICE_W-1:0] slice_id,
    output m_init_done,

    input s_lookup_valid,
    output s_lookup_ready,
    input s_lookup_release,
    input [`KMR_LINE_W-1:0] s_lookup_line,

    input s_walk_valid,
    output s_walk_ready,
    input [`KMR_DIR_SET_W-1:0] s_walk_set,

    input s_scrub_valid,
    output s_scrub_ready,
    input [`KMR_DIR_SET_W-1:0] s_scrub_set,

    output m_busy_valid,
    output [`KMR_DIR_SET_W-1:0] m_busy_set,
    input [`KMR_DIR_WAYS-1:0] s_busy_ways,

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

    input s_update_valid,
    output s_update_ready,
    input [`KMR_DIR_SET_W-1:0] s_update_set,
    input [`KMR_DIR_WAY_W-1:0] s_update_way,
    input [`KMR_DIR_DATA_W-1:0] s_update_entry,

    output m_err_ce_valid,
    output [`KMR_DIR_ERR_W-1:0] m_err_ce_count,
    output [`KMR_DIR_WAY_W-1:0] m_err_ce_way,
    output [`KMR_LINE_W-1:0] m_err_ce_line,
    output m_err_ue_valid,
    output [`KMR_DIR_ERR_W-1:0] m_err_ue_count,
    output [`KMR_DIR_WAY_W-1:0] m_err_ue_way,
    output [`KMR_LINE_W-1:0] m_err_ue_line,

    input s_inject_arm,
    input [5:0] s_inject_bit,
    input s_inject_double,
    output m_inject_done
);

  localparam WAYS = `KMR_DIR_WAYS;
  localparam DATA_W = `KMR_DIR_DATA_W;
  localparam ENTRY_W = `KMR_DIR_ENTRY_W;
  localparam SET_W = `KMR_DIR_SET_W;
  localparam ROW_W = SET_W - 1;
  localparam ROWS = `KMR_DIR_SLICE_SETS / 2;
  localparam LINE_W = `KMR_LINE_W;
  localparam STAGE = 4;
  localparam HOLD_W = 2;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] SCRUB_WAIT = 4'd14;

  localparam [1:0] OP_LOOKUP = 2'd0;
  localparam [1:0] OP_RELEASE = 2'd1;
  localparam [1:0] OP_WALK = 2'd2;
  localparam [1:0] OP_SCRUB = 2'd3;

  // a macro per way and set half, so a write needs no read-modify-write and drains beside a read

  // initialization sweep, all ways and both halves at once
  reg init_active_reg;
  reg init_done_reg;
  reg init_done_next;
  reg [ROW_W-1:0] init_row_reg;

  always @* begin
    init_done_next = init_done_reg | (init_active_reg & (&init_row_reg));
  end

  always @(posedge clk) begin
    if (rst) begin
      init_active_reg <= 1'b1;
      init_done_reg <= 1'b0;
      init_row_reg <= {ROW_W{1'b0}};
    end else begin
      init_active_reg <= init_active_reg & ~(&init_row_reg);
      init_done_reg   <= init_done_next;
      if (init_active_reg) begin
        init_row_reg <= init_row_reg + 1'b1;
      end
    end
  end

  assign m_init_done = init_done_reg & ~rst;

  // Issue order: a read that must find an injected error before its way is written again, then a
  // lookup, then a clean-up walk, then a scrub read. A walk or scrub read that cannot go at once
  // waits in a register of its own, and takes the next slot once it is due and a lookup has gone
  // ahead of it. A clean-up walk is due at once, and a scrub read after 14 cycles. Both also wait
  // while an armed write is offered, so that they read the way after the error is in it.
  reg open_reg;
  reg open_next;
  reg walk_turn_reg;
  reg walk_held_reg;
  reg [SET_W-1:0] walk_held_set_reg;
  reg scrub_held_reg;
  reg [SET_W-1:0] scrub_held_set_reg;
  reg [AGE_W-1:0] scrub_age_reg;
  reg [HOLD_W-1:0] hold_reg;
  reg [HOLD_W-1:0] hold_next;

  wire urgent;
  wire armed;
  wire hold_offer;
  wire hold_marked;
  wire check_valid;
  wire [SET_W-1:0] check_set;
  wire may_repair;
  wire issue_open;
  wire lookup_accept;
  wire walk_accept;
  wire scrub_accept;
  wire walk_offer;
  wire scrub_offer;
  wire walk_due;
  wire walk_go;
  wire walk_issue;
  wire scrub_issue;
  wire [SET_W-1:0] walk_set;
  wire check_issue;
  wire issue_valid;
  wire [SET_W-1:0] issue_set;
  wire [1:0] issue_op;

  assign issue_open = open_reg & ~urgent & ~rst;
  assign s_lookup_ready = issue_open & ~hold_offer & ~hold_marked & ~check_valid & ~walk_turn_reg;
  assign s_walk_ready = init_done_reg & ~walk_held_reg & ~rst;
  assign s_scrub_ready = init_done_reg & ~scrub_held_reg & ~rst;
  assign lookup_accept = s_lookup_valid & s_lookup_ready;
  assign walk_accept = s_walk_valid & s_walk_ready;
  assign scrub_accept = s_scrub_valid & s_scrub_ready;
  assign check_issue = issue_open & ~hold_marked & check_valid;
  assign walk_offer = walk_held_reg | walk_accept;
  assign scrub_offer = scrub_held_reg | scrub_accept;
  assign walk_go = issue_open & ~hold_offer & ~hold_marked & ~check_valid & (walk_offer | scrub_offer)
      & (walk_turn_reg | ~s_lookup_valid) & ~(armed & s_update_valid);
  assign walk_issue = walk_go & walk_offer;
  assign scrub_issue = walk_go & ~walk_offer;
  assign walk_set = walk_offer ? (walk_held_reg ? walk_held_set_reg : s_walk_set)
      : (scrub_held_reg ? scrub_held_set_reg : s_scrub_set);
  assign walk_due = walk_offer | (scrub_held_reg & (scrub_age_reg == SCRUB_WAIT));
  assign issue_valid = check_issue | lookup_accept | walk_go;
  assign issue_set = check_issue ? check_set : (walk_go ? walk_set :
      `KMR_DIR_SET_OF(s_lookup_line)
      );
  assign issue_op = (check_issue | scrub_issue) ? OP_SCRUB
      : (walk_issue ? OP_WALK : (s_lookup_release ? OP_RELEASE : OP_LOOKUP));

  always @(posedge clk) begin
    if (rst) begin
      walk_held_reg  <= 1'b0;
      scrub_held_reg <= 1'b0;
      walk_turn_reg  <= 1'b0;
      scrub_age_reg  <= {AGE_W{1'b0}};
    end else begin
      walk_held_reg <= walk_offer & ~walk_issue;
      scrub_held_reg <= scrub_offer & ~scrub_issue;
      walk_turn_reg  <= ((walk_offer & ~walk_issue) | (scrub_offer & ~scrub_issue))
          & ((walk_turn_reg & ~walk_go) | (walk_due & lookup_accept));
      if (~scrub_held_reg) begin
        scrub_age_reg <= {AGE_W{1'b0}};
      end else if (scrub_age_reg != SCRUB_WAIT) begin
        scrub_age_reg <= scrub_age_reg + 1'b1;
      end
    end
    if (~walk_held_reg) begin
      walk_held_set_reg <= s_walk_set;
    end
    if (~scrub_held_reg) begin
      scrub_held_set_reg <= s_scrub_set;
    end
  end

  // an access that may repair closes issue for three cycles, so its write finds the ram idle
  always @* begin
    hold_next = hold_reg - (hold_reg != {HOLD_W{1'b0}});
    if (may_repair) begin
      hold_next = {HOLD_W{1'b1}};
    end
    open_next = init_done_next & (hold_next == {HOLD_W{1'b0}});
  end

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
      hold_reg <= {HOLD_W{1'b0}};
    end else begin
      open_reg <= open_next;
      hold_reg <= hold_next;
    end
  end

  // write side
  wire [STAGE-1:0] stage_valid;
  wire [STAGE*SET_W-1:0] stage_set;
  wire [STAGE*`KMR_DIR_WAY_W-1:0] stage_way;
  wire [STAGE*DATA_W-1:0] stage_data;
  wire [2*WAYS-1:0] write_ways;
  wire [2*ROW_W-1:0] write_row;
  wire [2*WAYS*ENTRY_W-1:0] write_code;
  wire repair_valid;
  wire [SET_W-1:0] repair_set;
  wire [WAYS-1:0] repair_mask;
  wire [WAYS*DATA_W-1:0] repair_data;
  wire report_valid;
  wire [SET_W-1:0] report_set;
  wire [WAYS-1:0] report_ways;

  // read stage
  reg read_valid_reg;
  reg [1:0] read_op_reg;
  reg [SET_W-1:0] read_set_reg;
  reg [LINE_W-1:0] read_line_reg;

  kmr_dir_write #(
      .STAGE(STAGE)
  ) u_write (
      .clk(clk),
      .rst(rst),
      .s_init_active(init_active_reg),
      .s_enable_next(init_done_next),
      .s_update_valid(s_update_valid),
      .s_update_ready(s_update_ready),
      .s_update_set(s_update_set),
      .s_update_way(s_update_way),
      .s_update_entry(s_update_entry),
      .s_issue_valid(issue_valid),
      .s_issue_set(issue_set),
      .s_read_valid(read_valid_reg),
      .s_read_set(read_set_reg),
      .s_repair_valid(repair_valid),
      .s_repair_set(repair_set),
      .s_repair_mask(repair_mask),
      .s_repair_data(repair_data),
      .s_report_valid(report_valid),
      .s_report_set(report_set),
      .s_report_ways(report_ways),
      .m_check_valid(check_valid),
      .m_check_set(check_set),
      .s_check_issue(check_issue),
      .s_inject_arm(s_inject_arm),
      .s_inject_bit(s_inject_bit),
      .s_inject_double(s_inject_double),
      .m_inject_done(m_inject_done),
      .m_stage_valid(stage_valid),
      .m_stage_set(stage_set),
      .m_stage_way(stage_way),
      .m_stage_data(stage_data),
      .m_write_ways(write_ways),
      .m_write_row(write_row),
      .m_write_code(write_code),
      .m_urgent(urgent),
      .m_armed(armed),
      .m_hold_offer(hold_offer),
      .m_hold_marked(hold_marked)
  );

  // rams, way w of half h at [(h*WAYS+w)*ENTRY_W]
  wire [ENTRY_W-1:0] blank_code;
  wire [2*WAYS*ENTRY_W-1:0] ram_code;

  kmr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_blank (
      .s_data({DATA_W{1'b0}}),
      .m_codeword(blank_code)
  );

  genvar half;
  genvar way;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      wire read;
      wire [ROW_W-1:0] row;

      assign read = issue_valid & (issue_set[SET_W-1] == half);
      assign row = init_active_reg ? init_row_reg
          : (read ? issue_set[ROW_W-1:0] : write_row[half*ROW_W+:ROW_W]);

      for (way = 0; way < WAYS; way = way + 1) begin : g_way
        wire write;
        wire [ENTRY_W-1:0] code;

        assign write = init_active_reg | write_ways[half*WAYS+way];
        assign code  = init_active_reg ? blank_code : write_code[(half*WAYS+way)*ENTRY_W+:ENTRY_W];

        kmr_ram_sp #(
            .DEPTH(ROWS),
            .WIDTH(ENTRY_W)
        ) u_ram (
            .clk(clk),
            .rst(rst),
            .s_read(read),
            .s_write(write),
            .s_address(row),
            .s_write_data(code),
            .m_read_data(ram_code[(half*WAYS+way)*ENTRY_W+:ENTRY_W])
        );
      end
    end
  endgenerate

  // read the addressed half
  reg decode_valid_reg;
  reg [1:0] decode_op_reg;
  reg [SET_W-1:0] decode_set_reg;
  reg [LINE_W-1:0] decode_line_reg;
  reg [WAYS*ENTRY_W-1:0] decode_code_reg;

  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg   <= 1'b0;
      decode_valid_reg <= 1'b0;
    end else begin
      read_valid_reg   <= issue_valid;
      decode_valid_reg <= read_valid_reg;
    end
    read_op_reg <= issue_op;
    read_set_reg <= issue_set;
    read_line_reg <= s_lookup_line;
    decode_op_reg <= read_op_reg;
    decode_set_reg <= read_set_reg;
    decode_line_reg <= read_line_reg;
    decode_code_reg <= read_set_reg[SET_W-1] ? ram_code[WAYS*ENTRY_W+:WAYS*ENTRY_W]
        : ram_code[0+:WAYS*ENTRY_W];
  end

  // decode
  wire [WAYS*DATA_W-1:0] decoded_data;
  wire [WAYS-1:0] decoded_corrected;
  wire [WAYS-1:0] decoded_uncorrectable;

  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_decode
      kmr_secded_dec #(
          .DATA_W(DATA_W)
      ) u_decode (
          .s_codeword(decode_code_reg[way*ENTRY_W+:ENTRY_W]),
          .m_data(decoded_data[way*DATA_W+:DATA_W]),
          .m_corrected(decoded_corrected[way]),
          .m_uncorrectable(decoded_uncorrectable[way])
      );
    end
  endgenerate

  // forward stage
  reg forward_valid_reg;
  reg [1:0] forward_op_reg;
  reg [SET_W-1:0] forward_set_reg;
  reg [LINE_W-1:0] forward_line_reg;
  reg [WAYS*DATA_W-1:0] forward_data_reg;
  reg [WAYS-1:0] forward_corrected_reg;
  reg [WAYS-1:0] forward_uncorrectable_reg;

  always @(posedge clk) begin
    if (rst) begin
      forward_valid_reg <= 1'b0;
    end else begin
      forward_valid_reg <= decode_valid_reg;
    end
    forward_op_reg <= decode_op_reg;
    forward_set_reg <= decode_set_reg;
    forward_line_reg <= decode_line_reg;
    forward_data_reg <= decoded_data;
    forward_corrected_reg <= decoded_corrected;
    forward_uncorrectable_reg <= decoded_uncorrectable;
  end

  kmr_dir_resolve #(
      .STAGE(STAGE)
  ) u_resolve (
      .clk(clk),
      .rst(rst),
      .socket_id(socket_id),
      .slice_id(slice_id),
      .s_valid(forward_valid_reg),
      .s_op(forward_op_reg),
      .s_set(forward_set_reg),
      .s_line(forward_line_reg),
      .s_data(forward_data_reg),
      .s_corrected(forward_corrected_reg),
      .s_uncorrectable(forward_uncorrectable_reg),
      .s_stage_valid(stage_valid),
      .s_stage_set(stage_set),
      .s_stage_way(stage_way),
      .s_stage_data(stage_data),
      .s_update_accept(s_update_valid & s_update_ready),
      .s_update_set(s_update_set),
      .s_update_way(s_update_way),
      .s_update_entry(s_update_entry),
      .m_may_repair(may_repair),
      .m_busy_valid(m_busy_valid),
      .m_busy_set(m_busy_set),
      .s_busy_ways(s_busy_ways),
      .m_repair_valid(repair_valid),
      .m_repair_set(repair_set),
      .m_repair_mask(repair_mask),
      .m_repair_data(repair_data),
      .m_report_valid(report_valid),
      .m_report_set(report_set),
      .m_report_ways(report_ways),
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
