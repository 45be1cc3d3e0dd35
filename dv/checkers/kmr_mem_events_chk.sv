module kmr_mem_events_chk #(
    parameter int SOURCES = 2,
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 4
) (
    input logic clk,
    input logic rst,
    input logic [SOURCES-1:0] s_valid,
    input logic [SOURCES*WIDTH-1:0] s_data,
    input logic m_valid,
    input logic [WIDTH-1:0] m_data,
    input logic [SOURCES-1:0] queue_full,
    input logic pick_valid,
    input logic [SOURCES-1:0] pick_grant
);

  logic [WIDTH-1:0] waiting[SOURCES][$];
  logic [WIDTH-1:0] leaving;
  logic leaving_valid;
  longint dropped;

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_valid);
  a_one_per_cycle :
  assert property (@(posedge clk) disable iff (rst) $onehot0(pick_grant));
  a_pick_leaves :
  assert property (@(posedge clk) disable iff (rst) pick_valid |=> m_valid);

  // every event not dropped at a full queue leaves once, in order per source
  always @(posedge clk) begin
    if (rst) begin
      for (int source = 0; source < SOURCES; source++) waiting[source].delete();
      leaving_valid <= 0;
      dropped <= 0;
    end else begin
      if (leaving_valid) begin
        assert (m_valid && m_data == leaving)
        else $error("kmr_mem_events_chk: event %h did not leave", leaving);
      end else begin
        assert (!m_valid)
        else $error("kmr_mem_events_chk: event %h from nowhere", m_data);
      end
      leaving_valid <= 0;
      for (int source = 0; source < SOURCES; source++) begin
        if (pick_grant[source]) begin
          assert (waiting[source].size() != 0)
          else $error("kmr_mem_events_chk: source %0d picked while empty", source);
          if (waiting[source].size() != 0) begin
            leaving <= waiting[source].pop_front();
            leaving_valid <= 1;
          end
        end
      end
      for (int source = 0; source < SOURCES; source++) begin
        if (s_valid[source]) begin
          if (queue_full[source]) begin
            dropped <= dropped + 1;
          end else begin
            waiting[source].push_back(s_data[source*WIDTH+:WIDTH]);
          end
        end
        assert (waiting[source].size() <= DEPTH)
        else
          $error("kmr_mem_events_chk: source %0d holds %0d events", source, waiting[source].size());
      end
    end
  end

endmodule

bind kmr_mem_events kmr_mem_events_chk #(
    .SOURCES(SOURCES),
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH)
) u_kmr_mem_events_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_data(m_data),
    .queue_full(queue_full),
    .pick_valid(pick_valid),
    .pick_grant(pick_grant)
);
