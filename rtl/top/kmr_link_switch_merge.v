module kmr_link_switch_merge #(
    parameter N = 4,
    parameter WIDTH = 64,
    parameter PAIRS = 0
) (
    input clk,
    input rst,

    input [N-1:0] s_valid,
    output [N-1:0] s_ready,
    input [N*WIDTH-1:0] s_data,
    input [N-1:0] s_first,
    input [N-1:0] s_last,
    input [N-1:0] s_unlock,

    output m_valid,
    input m_ready,
    output [WIDTH-1:0] m_data
);

  localparam INDEX_W = N > 1 ? $clog2(N) : 1;

  wire buffer_ready;
  wire [N-1:0] request;
  wire arb_valid;
  wire [N-1:0] grant;
  wire [INDEX_W-1:0] grant_index;
  wire push;
  reg [WIDTH-1:0] push_data;

  // a pair keeps the merge from its first beat to its second
  wire lock_valid;
  wire [N-1:0] lock;

  assign request = s_valid & (lock_valid ? lock : {N{1'b1}});
  assign s_ready = grant & {N{buffer_ready}};
  assign push = arb_valid & buffer_ready;

  kmr_rr_arb #(
      .N(N)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .s_request(request),
      .s_accept(buffer_ready),
      .m_valid(arb_valid),
      .m_grant(grant),
      .m_index(grant_index)
  );

  always @* begin : b_select
    integer source;

    push_data = {WIDTH{1'b0}};
    for (source = 0; source < N; source = source + 1) begin
      push_data = push_data | (s_data[source*WIDTH+:WIDTH] & {WIDTH{grant[source]}});
    end
  end

  generate
    if (PAIRS != 0) begin : g_pairs
      reg lock_valid_reg;
      reg [N-1:0] lock_reg;

      assign lock_valid = lock_valid_reg;
      assign lock = lock_reg;

      always @(posedge clk) begin
        if (rst) begin
          lock_valid_reg <= 1'b0;
          lock_reg <= {N{1'b0}};
        end else if (lock_valid_reg & |(lock_reg & s_unlock)) begin
          lock_valid_reg <= 1'b0;
        end else if (push & |(grant & s_first)) begin
          lock_valid_reg <= 1'b1;
          lock_reg <= grant;
        end else if (push & |(grant & s_last)) begin
          lock_valid_reg <= 1'b0;
        end
      end
    end else begin : g_single
      wire unused_pair_inputs;

      assign lock_valid = 1'b0;
      assign lock = {N{1'b0}};
      assign unused_pair_inputs = ^{s_first, s_last, s_unlock};
    end
  endgenerate

  wire unused_index;
  assign unused_index = ^grant_index;

  kmr_skid #(
      .WIDTH(WIDTH),
      .REGISTERED(1)
  ) u_buffer (
      .clk(clk),
      .rst(rst),
      .s_valid(push),
      .s_ready(buffer_ready),
      .s_data(push_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data)
  );

endmodule
