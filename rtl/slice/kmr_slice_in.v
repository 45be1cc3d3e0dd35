`include "kmr_defs.vh"

module kmr_slice_in #(
    parameter WIDTH = `KMR_LMSG_W,
    parameter DESTS = 1,
    parameter OP_LSB = 56,
    parameter [`KMR_LOP_W-1:0] FIRST_OP = 4'd0
) (
    input clk,
    input rst,

    // from the link switch
    input s_link_valid,
    output s_link_ready,
    input [`KMR_LINK_W-1:0] s_link_link,
    input [WIDTH-1:0] s_link_data,

    // from the loopback
    input s_loop_valid,
    output s_loop_ready,
    input [WIDTH-1:0] s_loop_data,

    // destination 0 takes opcode FIRST_OP, destination 1 every other one
    output [DESTS-1:0] m_valid,
    input [DESTS-1:0] m_ready,
    output [DESTS*`KMR_LINK_W-1:0] m_link,
    output [DESTS*WIDTH-1:0] m_data
);

  localparam LINK_W = `KMR_LINK_W;
  localparam OUT_W = LINK_W + WIDTH;
  localparam OP_W = `KMR_LOP_W;

  wire [1:0] source_valid;
  wire [2*OUT_W-1:0] source_data;
  wire [1:0] source_dest;
  wire [2*DESTS-1:0] source_taken;

  assign source_valid = {s_loop_valid, s_link_valid};
  assign source_data  = {`KMR_LINK_LOCAL, s_loop_data, s_link_link, s_link_data};

  generate
    if (DESTS > 1) begin : g_split
      assign source_dest[0] = s_link_data[OP_LSB+:OP_W] != FIRST_OP;
      assign source_dest[1] = s_loop_data[OP_LSB+:OP_W] != FIRST_OP;
    end else begin : g_single
      assign source_dest = 2'b00;
    end
  endgenerate

  genvar dest;
  generate
    for (dest = 0; dest < DESTS; dest = dest + 1) begin : g_dest
      localparam [0:0] THIS_DEST = dest;

      wire [1:0] request;
      wire arb_valid;
      wire [1:0] grant;
      wire grant_index;
      wire buffer_ready;

      assign request[0] = source_valid[0] & (source_dest[0] == THIS_DEST);
      assign request[1] = source_valid[1] & (source_dest[1] == THIS_DEST);

      kmr_rr_arb #(
          .N(2)
      ) u_arb (
          .clk(clk),
          .rst(rst),
          .s_request(request),
          .s_accept(buffer_ready),
          .m_valid(arb_valid),
          .m_grant(grant),
          .m_index(grant_index)
      );

      assign source_taken[dest*2+:2] = grant & {2{buffer_ready}};

      kmr_skid #(
          .WIDTH(OUT_W),
          .REGISTERED(1)
      ) u_buffer (
          .clk(clk),
          .rst(rst),
          .s_valid(arb_valid),
          .s_ready(buffer_ready),
          .s_data(source_data[grant_index*OUT_W+:OUT_W]),
          .m_valid(m_valid[dest]),
          .m_ready(m_ready[dest]),
          .m_data({m_link[dest*LINK_W+:LINK_W], m_data[dest*WIDTH+:WIDTH]})
      );
    end
  endgenerate

  // each source names one destination, so at most one takes it
  reg [1:0] taken;

  always @* begin : b_taken
    integer index;

    taken = 2'b00;
    for (index = 0; index < DESTS; index = index + 1) begin
      taken = taken | source_taken[index*2+:2];
    end
  end

  assign s_link_ready = taken[0];
  assign s_loop_ready = taken[1];

endmodule
