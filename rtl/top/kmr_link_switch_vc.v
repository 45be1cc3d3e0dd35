`include "kmr_defs.vh"

module kmr_link_switch_vc #(
    parameter WIDTH   = `KMR_LMSG_W,
    parameter ROUTE   = 0,
    parameter PAIRS   = 0,
    parameter QUEUES  = 0,
    parameter STREAMS = 1
) (
    input clk,
    input rst,

    input [`KMR_LINKS-1:0] s_down,

    // STREAMS per slice, stream k of slice s at s*STREAMS + k; with a stream per link, stream k
    // carries only messages for link k
    input [`KMR_SLICES*STREAMS-1:0] s_tx_valid,
    output [`KMR_SLICES*STREAMS-1:0] s_tx_ready,
    input [`KMR_SLICES*STREAMS*`KMR_LINK_W-1:0] s_tx_link,
    input [`KMR_SLICES*STREAMS*WIDTH-1:0] s_tx_data,

    output [`KMR_SLICES-1:0] m_rx_valid,
    input [`KMR_SLICES-1:0] m_rx_ready,
    output [`KMR_SLICES*`KMR_LINK_W-1:0] m_rx_link,
    output [`KMR_SLICES*WIDTH-1:0] m_rx_data,

    output [`KMR_LINKS-1:0] m_link_valid,
    input [`KMR_LINKS-1:0] m_link_ready,
    output [`KMR_LINKS*WIDTH-1:0] m_link_data,

    input [`KMR_LINKS-1:0] s_link_valid,
    output [`KMR_LINKS-1:0] s_link_ready,
    input [`KMR_LINKS*WIDTH-1:0] s_link_data
);

  localparam SLICES = `KMR_SLICES;
  localparam SLICE_W = `KMR_SLICE_W;
  localparam LINKS = `KMR_LINKS;
  localparam LINK_W = `KMR_LINK_W;
  localparam IN_W = SLICE_W + WIDTH;
  localparam OUT_W = LINK_W + WIDTH;
  localparam TAG_W = `KMR_TAG_W;

  // routes by line hash, message tag and data header tag
  localparam ROUTE_LINE = 0;
  localparam ROUTE_MESSAGE = 1;

  // pair boundaries from the data header at the bottom of a dat transfer
  localparam BEAT_BIT = `KMR_LDAT_BEAT;
  localparam CANCEL_BIT = `KMR_LDAT_CANCEL;

  genvar link;
  genvar slice;
  genvar tx_stream;

  wire [LINKS*SLICES-1:0] tx_taken;

  // transmit skid per stream, which keeps the merge arbitration off the path to s_tx_ready
  localparam TX_W = LINK_W + WIDTH;

  wire [SLICES*STREAMS-1:0] tx_valid;
  reg [SLICES*STREAMS-1:0] tx_ready;
  wire [SLICES*STREAMS*LINK_W-1:0] tx_link;
  wire [SLICES*STREAMS*WIDTH-1:0] tx_data;

  generate
    for (tx_stream = 0; tx_stream < SLICES * STREAMS; tx_stream = tx_stream + 1) begin : g_tx_skid
      kmr_skid #(
          .WIDTH(TX_W)
      ) u_skid (
          .clk(clk),
          .rst(rst),
          .s_valid(s_tx_valid[tx_stream]),
          .s_ready(s_tx_ready[tx_stream]),
          .s_data({s_tx_link[tx_stream*LINK_W+:LINK_W], s_tx_data[tx_stream*WIDTH+:WIDTH]}),
          .m_valid(tx_valid[tx_stream]),
          .m_ready(tx_ready[tx_stream]),
          .m_data({tx_link[tx_stream*LINK_W+:LINK_W], tx_data[tx_stream*WIDTH+:WIDTH]})
      );
    end
  endgenerate

  // transmit, one merge of the four slices per link
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_tx
      localparam [LINK_W-1:0] THIS_LINK = link;
      localparam STREAM = STREAMS > 1 ? link : 0;

      reg [SLICES-1:0] request;
      reg [SLICES-1:0] first;
      reg [SLICES-1:0] last;
      reg [SLICES*WIDTH-1:0] data;
      wire [SLICES-1:0] ready;

      always @* begin : b_request
        integer source;
        integer index;

        for (source = 0; source < SLICES; source = source + 1) begin
          index = source * STREAMS + STREAM;
          request[source] = tx_valid[index] & (tx_link[index*LINK_W+:LINK_W] == THIS_LINK);
          first[source] = ~tx_data[index*WIDTH+BEAT_BIT] & ~tx_data[index*WIDTH+CANCEL_BIT];
          last[source] = tx_data[index*WIDTH+BEAT_BIT];
          data[source*WIDTH+:WIDTH] = tx_data[index*WIDTH+:WIDTH];
        end
      end

      kmr_link_switch_merge #(
          .N(SLICES),
          .WIDTH(WIDTH),
          .PAIRS(PAIRS)
      ) u_merge (
          .clk(clk),
          .rst(rst),
          .s_valid(request),
          .s_ready(ready),
          .s_data(data),
          .s_first(first),
          .s_last(last),
          .s_unlock({SLICES{s_down[link]}}),
          .m_valid(m_link_valid[link]),
          .m_ready(m_link_ready[link]),
          .m_data(m_link_data[link*WIDTH+:WIDTH])
      );

      assign tx_taken[link*SLICES+:SLICES] = ready & request;
    end
  endgenerate

  // each stream asks one link at a time, so at most one merge grants it
  always @* begin : b_tx_ready
    integer source;
    integer stream;
    integer target;

    for (source = 0; source < SLICES; source = source + 1) begin
      for (stream = 0; stream < STREAMS; stream = stream + 1) begin
        tx_ready[source*STREAMS+stream] = 1'b0;
        for (target = 0; target < LINKS; target = target + 1) begin
          if ((STREAMS == 1) || (stream == target)) begin
            tx_ready[source*STREAMS+stream] = tx_ready[source*STREAMS+stream]
                | tx_taken[target*SLICES+source];
          end
        end
      end
    end
  end

  // receive, a registered stage per link that routes
  wire [LINKS-1:0] in_valid;
  wire [LINKS-1:0] in_ready;
  wire [LINKS*IN_W-1:0] in_data;

  // the heads offered to each slice, per link and slice
  wire [LINKS*SLICES-1:0] head_valid;
  wire [LINKS*SLICES-1:0] head_ready;
  wire [LINKS*SLICES*WIDTH-1:0] head_data;

  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_rx_in
      wire [  WIDTH-1:0] data;
      wire [SLICE_W-1:0] route;

      assign data = s_link_data[link*WIDTH+:WIDTH];
      if (ROUTE == ROUTE_LINE) begin : g_line
        assign route = `KMR_SLICE_OF(data);
      end else if (ROUTE == ROUTE_MESSAGE) begin : g_message
        wire [TAG_W-1:0] tag;
        wire unused_entry;
        assign tag = data[`KMR_LMSG_TAG];
        assign route = tag[TAG_W-1-:SLICE_W];
        assign unused_entry = ^tag[TAG_W-SLICE_W-1:0];
      end else begin : g_header
        wire [TAG_W-1:0] tag;
        wire unused_entry;
        assign tag = data[`KMR_LDAT_TAG];
        assign route = tag[TAG_W-1-:SLICE_W];
        assign unused_entry = ^tag[TAG_W-SLICE_W-1:0];
      end

      kmr_skid #(
          .WIDTH(IN_W),
          .REGISTERED(1)
      ) u_in (
          .clk(clk),
          .rst(rst),
          .s_valid(s_link_valid[link]),
          .s_ready(s_link_ready[link]),
          .s_data({route, data}),
          .m_valid(in_valid[link]),
          .m_ready(in_ready[link]),
          .m_data(in_data[link*IN_W+:IN_W])
      );

      if (QUEUES != 0) begin : g_queues
        wire queue_ready;

        // one queue per slice, so a slice that holds back leaves the others flowing
        kmr_link_switch_queue #(
            .WIDTH(WIDTH)
        ) u_queue (
            .clk(clk),
            .rst(rst),
            .s_down(s_down[link]),
            .s_valid(in_valid[link]),
            .s_ready(queue_ready),
            .s_slice(in_data[link*IN_W+WIDTH+:SLICE_W]),
            .s_data(in_data[link*IN_W+:WIDTH]),
            .m_valid(head_valid[link*SLICES+:SLICES]),
            .m_ready(head_ready[link*SLICES+:SLICES]),
            .m_data(head_data[link*SLICES*WIDTH+:SLICES*WIDTH])
        );

        assign in_ready[link] = queue_ready | s_down[link];
      end else begin : g_shared
        // the stage head goes to its slice and leaves when taken or when its link is down
        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          localparam [SLICE_W-1:0] THIS_SLICE = slice;

          assign head_valid[link*SLICES+slice] = in_valid[link]
              & (in_data[link*IN_W+WIDTH+:SLICE_W] == THIS_SLICE);
          assign head_data[(link*SLICES+slice)*WIDTH+:WIDTH] = in_data[link*IN_W+:WIDTH];
        end

        assign in_ready[link] = |head_ready[link*SLICES+:SLICES] | s_down[link];
      end
    end
  endgenerate

  // receive, one merge of the three links per slice that drops messages of a down link
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_rx
      reg [LINKS-1:0] request;
      reg [LINKS-1:0] first;
      reg [LINKS-1:0] last;
      reg [LINKS*OUT_W-1:0] candidates;
      wire [LINKS-1:0] ready;
      wire out_valid;
      wire [OUT_W-1:0] out_data;
      wire [LINK_W-1:0] out_link;
      wire out_dropped;

      always @* begin : b_request
        integer source;
        reg [WIDTH-1:0] head;

        for (source = 0; source < LINKS; source = source + 1) begin
          head = head_data[(source*SLICES+slice)*WIDTH+:WIDTH];
          request[source] = head_valid[source*SLICES+slice] & ~s_down[source];
          first[source] = ~head[BEAT_BIT] & ~head[CANCEL_BIT];
          last[source] = head[BEAT_BIT];
          candidates[source*OUT_W+:OUT_W] = {source[LINK_W-1:0], head};
        end
      end

      kmr_link_switch_merge #(
          .N(LINKS),
          .WIDTH(OUT_W),
          .PAIRS(PAIRS)
      ) u_merge (
          .clk(clk),
          .rst(rst),
          .s_valid(request),
          .s_ready(ready),
          .s_data(candidates),
          .s_first(first),
          .s_last(last),
          .s_unlock(s_down),
          .m_valid(out_valid),
          .m_ready(m_rx_ready[slice] | out_dropped),
          .m_data(out_data)
      );

      for (link = 0; link < LINKS; link = link + 1) begin : g_taken
        assign head_ready[link*SLICES+slice] = ready[link] & request[link];
      end

      assign out_link = out_data[OUT_W-1-:LINK_W];
      assign out_dropped = s_down[out_link];
      assign m_rx_valid[slice] = out_valid & ~out_dropped;
      assign m_rx_link[slice*LINK_W+:LINK_W] = out_link;
      assign m_rx_data[slice*WIDTH+:WIDTH] = out_data[WIDTH-1:0];
    end
  endgenerate

endmodule
