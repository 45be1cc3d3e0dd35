// m024 sets the reset value of drop_reg to one. drop_reg is read only while s_wb_beat is high (in
// write_beat) and is reloaded by every beat 0 taken, so the mutant's register is followed here as
// drop_mutant, with the design's own next-state terms. The proof shows that both agree whenever a
// beat 1 is offered, under two assumptions: reset comes first, and the engine's stream rule holds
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
  reg expect_beat1;
  reg drop_mutant;

  always @(posedge clk) begin
    started <= 1'b1;
    if (rst) begin
      expect_beat1 <= 1'b0;
      drop_mutant <= 1'b1;
    end else begin
      if (intake) expect_beat1 <= ~s_wb_beat;
      if (intake & ~s_wb_beat) drop_mutant <= wb_link_down;
    end
  end

  always @* begin
    if (!started) assume (rst);
`ifndef NO_STREAM_RULE
    if (!rst && s_wb_valid) assume (s_wb_beat == expect_beat1);
`endif

    // the model of the register is the design's own
    assert (drop_next == ((intake & ~s_wb_beat) ? wb_link_down : drop_reg));

    if (started && !rst) begin
      assert (!s_wb_valid || !s_wb_beat || drop_mutant == drop_reg);
      assert (!expect_beat1 || drop_mutant == drop_reg);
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
