module kmr_top_ras_merge_chk #(
    parameter int SOURCES   = 4,
    parameter int PENDING_W = 16
) (
    input logic clk,
    input logic rst,
    input logic [SOURCES-1:0] s_valid,
    input logic [SOURCES-1:0] pick,
    input logic [SOURCES-1:0] waiting,
    input logic [SOURCES*PENDING_W-1:0] pending,
    input logic m_valid
);

  a_one_pick :
  assert property (@(posedge clk) disable iff (rst) $onehot0(pick));
  a_valid_when_waiting :
  assert property (@(posedge clk) disable iff (rst) m_valid == (waiting != '0));
  a_pick_lowest :
  assert property (@(posedge clk) disable iff (rst) ((pick - 1'b1) & waiting) == '0);

  genvar source;
  generate
    for (source = 0; source < SOURCES; source++) begin : g_source
      // an event is dropped only when its source already holds the most that COUNT can show
      a_no_event_lost :
      assert property (@(posedge clk) disable iff (rst)
          s_valid[source] && !pick[source] |-> pending[source*PENDING_W+:PENDING_W] != '1);
      a_waiting_flag :
      assert property (@(posedge clk) disable iff (rst)
          waiting[source] == (pending[source*PENDING_W+:PENDING_W] != '0));
    end
  endgenerate

endmodule

bind kmr_top_ras_merge kmr_top_ras_merge_chk #(
    .SOURCES  (SOURCES),
    .PENDING_W(PENDING_W)
) u_kmr_top_ras_merge_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .pick(pick),
    .waiting(waiting_reg),
    .pending(pending_reg),
    .m_valid(m_valid)
);
