// The proof runs on a copy of kmr_remote_wb with m024 applied, so drop_reg here leaves reset at one.
// The unmutated register is followed as drop_gold, with the design's own next-state terms, and the
// two must agree whenever a beat 1 is offered, which is the only time drop_reg is read (in
// write_beat). The assumptions are that reset comes first and that the engine's stream rule holds
// (beat 1 is offered only directly after its beat 0 was taken, as kmr_engine sends it).
module kmr_m024_check (
    input clk,
    input rst,
    input s_wb_valid,
    input s_wb_beat,
    input intake,
    input wb_link_down,
    input drop_reg,
    input drop_next
);

  reg started = 1'b0;
  reg reset_seen = 1'b0;
  reg expect_beat1;
  reg drop_gold;

  always @(posedge clk) begin
    started <= 1'b1;
    reset_seen <= rst;
    if (rst) begin
      expect_beat1 <= 1'b0;
      drop_gold <= 1'b0;
    end else begin
      if (intake) expect_beat1 <= ~s_wb_beat;
      if (intake & ~s_wb_beat) drop_gold <= wb_link_down;
    end
  end

  always @* begin
    if (!started) assume (rst);
`ifndef NO_STREAM_RULE
    if (!rst && s_wb_valid) assume (s_wb_beat == expect_beat1);
`endif

    // the mutant is in place
    if (reset_seen) assert (drop_reg);

    // the model of the register is the design's own
    assert (drop_next == ((intake & ~s_wb_beat) ? wb_link_down : drop_reg));

    if (started && !rst) begin
      assert (!s_wb_valid || !s_wb_beat || drop_gold == drop_reg);
      assert (!expect_beat1 || drop_gold == drop_reg);
    end
  end

endmodule

bind kmr_remote_wb kmr_m024_check u_m024_check (
    .clk(clk),
    .rst(rst),
    .s_wb_valid(s_wb_valid),
    .s_wb_beat(s_wb_beat),
    .intake(intake),
    .wb_link_down(wb_link_down),
    .drop_reg(drop_reg),
    .drop_next(drop_next)
);
