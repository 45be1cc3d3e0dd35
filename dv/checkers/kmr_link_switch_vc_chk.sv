`include "kmr_defs.vh"

module kmr_link_switch_vc_chk #(
    parameter int WIDTH   = `KMR_LMSG_W,
    parameter int ROUTE   = 0,
    parameter int PAIRS   = 0,
    parameter int QUEUES  = 0,
    parameter int STREAMS = 1
) (
    input logic clk,
    input logic rst,
    input logic [`KMR_LINKS-1:0] s_down,
    input logic [`KMR_SLICES*STREAMS-1:0] s_tx_valid,
    input logic [`KMR_SLICES*STREAMS-1:0] s_tx_ready,
    input logic [`KMR_SLICES*STREAMS*`KMR_LINK_W-1:0] s_tx_link,
    input logic [`KMR_SLICES*STREAMS*WIDTH-1:0] s_tx_data,
    input logic [`KMR_SLICES-1:0] m_rx_valid,
    input logic [`KMR_SLICES-1:0] m_rx_ready,
    input logic [`KMR_SLICES*`KMR_LINK_W-1:0] m_rx_link,
    input logic [`KMR_SLICES*WIDTH-1:0] m_rx_data,
    input logic [`KMR_LINKS-1:0] m_link_valid,
    input logic [`KMR_LINKS-1:0] m_link_ready,
    input logic [`KMR_LINKS*WIDTH-1:0] m_link_data,
    input logic [`KMR_LINKS-1:0] s_link_valid,
    input logic [`KMR_LINKS-1:0] s_link_ready,
    input logic [`KMR_LINKS*WIDTH-1:0] s_link_data
);

  localparam int SLICES = `KMR_SLICES;
  localparam int LINKS = `KMR_LINKS;
  localparam int LINK_W = `KMR_LINK_W;
  localparam int TX = SLICES * STREAMS;

  // slice a message from a link goes to: by line, by message tag or by data header tag
  function automatic int slice_of(input logic [WIDTH-1:0] data);
    logic [`KMR_LINE_W-1:0] line = data[`KMR_LINE_W-1:0];
    if (ROUTE == 0) return int'(`KMR_SLICE_OF(line));
    if (ROUTE == 1) return int'(data[`KMR_LMSG_TAG] >> 6);
    return int'(data[`KMR_LDAT_TAG] >> 6);
  endfunction

  // messages taken and not yet passed on, per slice and link in each direction
  logic [WIDTH-1:0] outbound[SLICES][LINKS][$];
  logic [WIDTH-1:0] inbound[LINKS][SLICES][$];
  logic tx_error;
  logic rx_error;

  always_ff @(posedge clk) begin
    int link;
    int slice;
    int found;
    logic [WIDTH-1:0] data;

    if (rst) begin
      for (int s = 0; s < SLICES; s++) begin
        for (int l = 0; l < LINKS; l++) begin
          outbound[s][l].delete();
          inbound[l][s].delete();
        end
      end
      tx_error <= 1'b0;
      rx_error <= 1'b0;
    end else begin
      tx_error <= 1'b0;
      rx_error <= 1'b0;

      // a link takes one message from the head of one slice's messages for it
      for (int l = 0; l < LINKS; l++) begin
        if (m_link_valid[l] && m_link_ready[l]) begin
          data  = m_link_data[l*WIDTH+:WIDTH];
          found = -1;
          for (int s = SLICES - 1; s >= 0; s--) begin
            if (outbound[s][l].size() != 0 && outbound[s][l][0] == data) found = s;
          end
          if (found < 0) tx_error <= 1'b1;
          else void'(outbound[found][l].pop_front());
        end
      end
      for (int s = 0; s < TX; s++) begin
        if (s_tx_valid[s] && s_tx_ready[s]) begin
          link = int'(s_tx_link[s*LINK_W+:LINK_W]);
          if (link < LINKS && (STREAMS == 1 || link == s % STREAMS)) begin
            outbound[s/STREAMS][link].push_back(s_tx_data[s*WIDTH+:WIDTH]);
          end else begin
            tx_error <= 1'b1;
          end
        end
      end

      // a slice receives the messages of each link in order, and a down link loses what it holds
      for (int s = 0; s < SLICES; s++) begin
        if (m_rx_valid[s] && m_rx_ready[s]) begin
          link = int'(m_rx_link[s*LINK_W+:LINK_W]);
          if (link >= LINKS || inbound[link][s].size() == 0
              || inbound[link][s][0] != m_rx_data[s*WIDTH+:WIDTH]) begin
            rx_error <= 1'b1;
          end else begin
            void'(inbound[link][s].pop_front());
          end
        end
      end
      for (int l = 0; l < LINKS; l++) begin
        if (s_down[l]) begin
          for (int s = 0; s < SLICES; s++) inbound[l][s].delete();
        end else if (s_link_valid[l] && s_link_ready[l]) begin
          slice = slice_of(s_link_data[l*WIDTH+:WIDTH]);
          inbound[l][slice].push_back(s_link_data[l*WIDTH+:WIDTH]);
        end
      end
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> s_tx_ready == 0 && s_link_ready == 0);
  a_tx_once_in_order :
  assert property (@(posedge clk) disable iff (rst) !tx_error);
  a_rx_once_in_order :
  assert property (@(posedge clk) disable iff (rst) !rx_error);

  // a down link is drained and its messages dropped
  for (genvar link = 0; link < LINKS; link++) begin : g_link
    a_down_sinks :
    assert property (@(posedge clk) disable iff (rst) s_down[link] ##1 s_down[link] |-> s_link_ready[link]);
  end

  for (genvar stream = 0; stream < TX; stream++) begin : g_stream
    a_tx_held :
    assert property (@(posedge clk) disable iff (rst)
        s_tx_valid[stream] && !s_tx_ready[stream]
        |=> (s_tx_valid[stream] && $stable(
        s_tx_data[stream*WIDTH+:WIDTH]
    ) && $stable(
        s_tx_link[stream*LINK_W+:LINK_W]
    )) || s_down[$past(
        s_tx_link[stream*LINK_W+:LINK_W]
    )]);
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_rx_held :
    assert property (@(posedge clk) disable iff (rst)
        m_rx_valid[slice] && !m_rx_ready[slice]
        |=> (m_rx_valid[slice] && $stable(
        m_rx_data[slice*WIDTH+:WIDTH]
    ) && $stable(
        m_rx_link[slice*LINK_W+:LINK_W]
    )) || s_down[$past(
        m_rx_link[slice*LINK_W+:LINK_W]
    )]);
  end

  if (STREAMS == 1) begin : g_one_stream
    c_all_slices_one_link :
    cover property (@(posedge clk) disable iff (rst)
        s_tx_valid == '1 && s_tx_link == {SLICES{s_tx_link[LINK_W-1:0]}});
  end else begin : g_link_streams
    c_stream_passes_stalled :
    cover property (@(posedge clk) disable iff (rst)
        (s_tx_valid & ~s_tx_ready) != 0 && (s_tx_valid & s_tx_ready) != 0);
  end
  c_rx_stalled :
  cover property (@(posedge clk) disable iff (rst) (m_rx_valid & ~m_rx_ready) != 0);
  c_link_stalled :
  cover property (@(posedge clk) disable iff (rst) (m_link_valid & ~m_link_ready) != 0);
  c_dropped :
  cover property (@(posedge clk) disable iff (rst) (s_down & s_link_valid) != 0);

endmodule

bind kmr_link_switch_vc kmr_link_switch_vc_chk #(
    .WIDTH  (WIDTH),
    .ROUTE  (ROUTE),
    .PAIRS  (PAIRS),
    .QUEUES (QUEUES),
    .STREAMS(STREAMS)
) u_kmr_link_switch_vc_chk (
    .clk(clk),
    .rst(rst),
    .s_down(s_down),
    .s_tx_valid(s_tx_valid),
    .s_tx_ready(s_tx_ready),
    .s_tx_link(s_tx_link),
    .s_tx_data(s_tx_data),
    .m_rx_valid(m_rx_valid),
    .m_rx_ready(m_rx_ready),
    .m_rx_link(m_rx_link),
    .m_rx_data(m_rx_data),
    .m_link_valid(m_link_valid),
    .m_link_ready(m_link_ready),
    .m_link_data(m_link_data),
    .s_link_valid(s_link_valid),
    .s_link_ready(s_link_ready),
    .s_link_data(s_link_data)
);
