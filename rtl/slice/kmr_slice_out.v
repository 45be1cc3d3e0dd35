`include "kmr_defs.vh"

module kmr_slice_out #(
    parameter N = 3,
    parameter WIDTH = `KMR_LMSG_W,
    parameter PAIRS = 0
) (
    input clk,
    input rst,

    input [N-1:0] s_valid,
    output [N-1:0] s_ready,
    input [N*`KMR_LINK_W-1:0] s_link,
    input [N*WIDTH-1:0] s_data,

    // links 0-2 toward the link switch
    output m_link_valid,
    input m_link_ready,
    output [`KMR_LINK_W-1:0] m_link_link,
    output [WIDTH-1:0] m_link_data,

    // link 3, back into the slice
    output m_loop_valid,
    input m_loop_ready,
    output [WIDTH-1:0] m_loop_data
);

  localparam LINK_W = `KMR_LINK_W;
  localparam INDEX_W = N > 1 ? $clog2(N) : 1;
  localparam LINK_DATA_W = LINK_W + WIDTH;

  // a dat transfer carries its header at the bottom
  localparam BEAT_BIT = `KMR_LDAT_BEAT;
  localparam CANCEL_BIT = `KMR_LDAT_CANCEL;

  wire [N-1:0] to_loop;
  wire [N-1:0] allowed;
  wire [N-1:0] link_request;
  wire [N-1:0] loop_request;
  wire link_arb_valid;
  wire [N-1:0] link_grant;
  wire [INDEX_W-1:0] link_index;
  wire loop_arb_valid;
  wire [N-1:0] loop_grant;
  wire [INDEX_W-1:0] loop_index;
  wire link_buffer_ready;
  wire loop_buffer_ready;
  reg [LINK_DATA_W-1:0] link_push_data;
  reg [WIDTH-1:0] loop_push_data;

  genvar source;
  generate
    for (source = 0; source < N; source = source + 1) begin : g_source
      assign to_loop[source] = s_link[source*LINK_W+:LINK_W] == `KMR_LINK_LOCAL;
    end
  endgenerate

  assign link_request = s_valid & ~to_loop & allowed;
  assign loop_request = s_valid & to_loop;

  kmr_rr_arb #(
      .N(N)
  ) u_link_arb (
      .clk(clk),
      .rst(rst),
      .s_request(link_request),
      .s_accept(link_buffer_ready),
      .m_valid(link_arb_valid),
      .m_grant(link_grant),
      .m_index(link_index)
  );

  kmr_rr_arb #(
      .N(N)
  ) u_loop_arb (
      .clk(clk),
      .rst(rst),
      .s_request(loop_request),
      .s_accept(loop_buffer_ready),
      .m_valid(loop_arb_valid),
      .m_grant(loop_grant),
      .m_index(loop_index)
  );

  // the loopback never waits on a link, each side has its own arbiter and buffer
  assign s_ready = (link_grant & {N{link_buffer_ready}}) | (loop_grant & {N{loop_buffer_ready}});

  always @* begin : b_select
    integer index;

    link_push_data = {LINK_DATA_W{1'b0}};
    loop_push_data = {WIDTH{1'b0}};
    for (index = 0; index < N; index = index + 1) begin
      link_push_data = link_push_data | ({s_link[index*LINK_W+:LINK_W], s_data[index*WIDTH+:WIDTH]}
          & {LINK_DATA_W{link_grant[index]}});
      loop_push_data = loop_push_data | (s_data[index*WIDTH+:WIDTH] & {WIDTH{loop_grant[index]}});
    end
  end

  // The switch locks a link for a slice from beat 0 to beat 1, so the slice's own stream must carry
  // every pair back to back whatever its link. A locked source that offers anything but its beat 1
  // stalls here rather than open a second pair.
  generate
    if (PAIRS != 0) begin : g_pairs
      reg lock_valid_reg;
      reg [INDEX_W-1:0] lock_source_reg;
      reg [LINK_W-1:0] lock_link_reg;
      wire [LINK_W-1:0] push_link;
      wire push;

      assign push_link = link_push_data[WIDTH+:LINK_W];
      assign push = link_arb_valid & link_buffer_ready;

      for (source = 0; source < N; source = source + 1) begin : g_allowed
        assign allowed[source] = ~lock_valid_reg | ((lock_source_reg == source[INDEX_W-1:0])
            & (s_link[source*LINK_W+:LINK_W] == lock_link_reg) & s_data[source*WIDTH+BEAT_BIT]);
      end

      always @(posedge clk) begin
        if (rst) begin
          lock_valid_reg <= 1'b0;
        end else if (push) begin
          lock_valid_reg <= ~link_push_data[BEAT_BIT] & ~link_push_data[CANCEL_BIT];
        end
        if (push) begin
          lock_source_reg <= link_index;
          lock_link_reg   <= push_link;
        end
      end
    end else begin : g_single
      assign allowed = {N{1'b1}};
    end
  endgenerate

  wire unused_loop_index;
  assign unused_loop_index = ^{loop_index, link_index};

  kmr_skid #(
      .WIDTH(LINK_DATA_W),
      .REGISTERED(1)
  ) u_link_buffer (
      .clk(clk),
      .rst(rst),
      .s_valid(link_arb_valid),
      .s_ready(link_buffer_ready),
      .s_data(link_push_data),
      .m_valid(m_link_valid),
      .m_ready(m_link_ready),
      .m_data({m_link_link, m_link_data})
  );

  kmr_skid #(
      .WIDTH(WIDTH),
      .REGISTERED(1)
  ) u_loop_buffer (
      .clk(clk),
      .rst(rst),
      .s_valid(loop_arb_valid),
      .s_ready(loop_buffer_ready),
      .s_data(loop_push_data),
      .m_valid(m_loop_valid),
      .m_ready(m_loop_ready),
      .m_data(m_loop_data)
  );

endmodule
