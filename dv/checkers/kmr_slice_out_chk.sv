module kmr_slice_out_chk #(
    parameter int N = 3,
    parameter int WIDTH = 64,
    parameter int PAIRS = 0
) (
    input logic clk,
    input logic rst,
    input logic [N-1:0] s_valid,
    input logic [N-1:0] s_ready,
    input logic [N*2-1:0] s_link,
    input logic [N*WIDTH-1:0] s_data,
    input logic m_link_valid,
    input logic m_link_ready,
    input logic [1:0] m_link_link,
    input logic [WIDTH-1:0] m_link_data,
    input logic m_loop_valid,
    input logic m_loop_ready,
    input logic [WIDTH-1:0] m_loop_data
);

  localparam int BEAT_BIT = 24;
  localparam int CANCEL_BIT = 23;
  localparam int LOCAL = 3;

  // the registers hold their reset values from the second cycle of reset on
  logic in_reset = 1'b0;

  always_ff @(posedge clk) in_reset <= rst;

  a_quiet_in_reset :
  assert property (@(posedge clk) rst && in_reset |-> s_ready == '0 && !m_link_valid && !m_loop_valid);
  a_link_side_links :
  assert property (@(posedge clk) disable iff (rst) m_link_valid |-> m_link_link != 2'd3);
  a_link_held :
  assert property (@(posedge clk) disable iff (rst) m_link_valid && !m_link_ready |=> m_link_valid
      && $stable({m_link_link, m_link_data}));
  a_loop_held :
  assert property (@(posedge clk) disable iff (rst) m_loop_valid && !m_loop_ready |=> m_loop_valid
      && $stable(m_loop_data));

  // every transfer taken leaves once, in the order taken on its side
  logic [WIDTH+1:0] link_expected[$];
  logic [WIDTH-1:0] loop_expected[$];
  logic [WIDTH+1:0] link_head;
  logic [WIDTH-1:0] loop_head;

  // a source never starts a second link message before the beat 1 of the first, on any link,
  // because two sources that each hold one link's pair lock could otherwise wait for each other
  logic [N-1:0] source_open;
  logic [1:0] source_link[N];
  logic out_open;
  logic [1:0] out_link;

  always_ff @(posedge clk) begin
    if (rst) begin
      link_expected.delete();
      loop_expected.delete();
      source_open <= '0;
      out_open <= '0;
    end else begin
      if (m_link_valid && m_link_ready) begin
        assert (link_expected.size() != 0)
        else $error("kmr_slice_out_chk: link transfer that no source sent");
        if (link_expected.size() != 0) begin
          link_head = link_expected.pop_front();
          assert (link_head == {m_link_link, m_link_data})
          else $error("kmr_slice_out_chk: link transfer changed or reordered");
        end
        if (PAIRS != 0) begin
          if (out_open) begin
            assert (m_link_data[BEAT_BIT] && m_link_link == out_link)
            else $error("kmr_slice_out_chk: link %0d got a transfer inside a pair of link %0d",
                        m_link_link, out_link);
          end
          out_open <= !m_link_data[BEAT_BIT] && !m_link_data[CANCEL_BIT];
          out_link <= m_link_link;
        end
      end
      if (m_loop_valid && m_loop_ready) begin
        assert (loop_expected.size() != 0)
        else $error("kmr_slice_out_chk: loopback transfer that no source sent");
        if (loop_expected.size() != 0) begin
          loop_head = loop_expected.pop_front();
          assert (loop_head == m_loop_data)
          else $error("kmr_slice_out_chk: loopback transfer changed or reordered");
        end
      end
      for (int source = 0; source < N; source++) begin
        // the merge holds such an offer for ever, so name it rather than wait for the hang
        if (PAIRS != 0 && source_open[source] && s_valid[source] &&
            s_link[source*2+:2] != 2'(LOCAL)) begin
          assert (s_data[source*WIDTH+BEAT_BIT] && s_link[source*2+:2] == source_link[source])
          else $error("kmr_slice_out_chk: source %0d offers a link message inside its open pair", source);
        end
        if (s_valid[source] && s_ready[source]) begin
          if (s_link[source*2+:2] == 2'(LOCAL)) begin
            loop_expected.push_back(s_data[source*WIDTH+:WIDTH]);
          end else begin
            link_expected.push_back({s_link[source*2+:2], s_data[source*WIDTH+:WIDTH]});
            if (PAIRS != 0) begin
              if (source_open[source]) begin
                assert (s_data[source*WIDTH+BEAT_BIT] && s_link[source*2+:2] == source_link[source])
                else $error("kmr_slice_out_chk: source %0d interleaves two link messages", source);
              end
              source_open[source] <= !s_data[source*WIDTH+BEAT_BIT] && !s_data[source*WIDTH+CANCEL_BIT];
              source_link[source] <= s_link[source*2+:2];
            end
          end
        end
      end
    end
  end

  c_loop_while_link_stalled :
  cover property (@(posedge clk) disable iff (rst) m_link_valid && !m_link_ready && m_loop_valid && m_loop_ready);

endmodule

bind kmr_slice_out kmr_slice_out_chk #(
    .N(N),
    .WIDTH(WIDTH),
    .PAIRS(PAIRS)
) u_kmr_slice_out_chk (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_link(s_link),
    .s_data(s_data),
    .m_link_valid(m_link_valid),
    .m_link_ready(m_link_ready),
    .m_link_link(m_link_link),
    .m_link_data(m_link_data),
    .m_loop_valid(m_loop_valid),
    .m_loop_ready(m_loop_ready),
    .m_loop_data(m_loop_data)
);
