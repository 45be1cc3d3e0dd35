`include "kmr_defs.vh"

module kmr_port_down #(
    parameter MSG_W = 64,
    parameter PAIRED = 0,
    parameter BEAT_BIT = 0
) (
    input clk,
    input rst,

    input [`KMR_SLICES-1:0] s2p_valid,
    output [`KMR_SLICES-1:0] s2p_ready,
    input [`KMR_SLICES*MSG_W-1:0] s2p_msg,

    output m_cl_valid,
    output [MSG_W-1:0] m_cl_msg,
    input m_cl_credit,

    output m_err_overflow
);

  localparam SLICES = `KMR_SLICES;
  localparam SLICE_W = `KMR_SLICE_W;
  localparam MAX = `KMR_CL_DOWN_CREDITS_MAX;
  localparam COUNT_W = $clog2(MAX + 1);
  localparam [COUNT_W-1:0] MAX_COUNT = MAX[COUNT_W-1:0];
  localparam [COUNT_W-1:0] TWO_COUNT = 2;

  reg credit_in_reg;
  reg out_valid_reg;
  reg [MSG_W-1:0] out_msg_reg;

  wire [COUNT_W-1:0] count;
  wire has_credit;
  wire can_start;
  wire overflow;
  wire locked;
  wire [SLICES-1:0] lock_grant;
  wire [SLICE_W-1:0] lock_index;
  wire [SLICES-1:0] arb_request;
  wire unused_arb_valid;
  wire [SLICES-1:0] arb_grant;
  wire [SLICE_W-1:0] arb_index;
  wire [SLICES-1:0] grant;
  wire [SLICE_W-1:0] index;
  wire [MSG_W-1:0] selected;
  wire send;

  // credits
  always @(posedge clk) begin
    if (rst) begin
      credit_in_reg <= 1'b0;
    end else begin
      credit_in_reg <= m_cl_credit;
    end
  end

  // a credit that finds the counter full is dropped and reported, even when a send frees a slot now,
  // because the cluster returns a credit only after the send that it answers has left
  assign overflow = credit_in_reg & (count == MAX_COUNT);
  assign m_err_overflow = overflow;

  kmr_credit_tx #(
      .MAX(MAX)
  ) u_credit (
      .clk(clk),
      .rst(rst),
      .s_credit_return(credit_in_reg & ~overflow),
      .s_send(send),
      .has_credit(has_credit),
      .count(count)
  );

  // round robin over the slices, held for the second beat of a line
  assign arb_request = s2p_valid & {SLICES{can_start & ~locked}};

  kmr_rr_arb #(
      .N(SLICES)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .s_request(arb_request),
      .s_accept(1'b1),
      .m_valid(unused_arb_valid),
      .m_grant(arb_grant),
      .m_index(arb_index)
  );

  assign grant = locked ? lock_grant & s2p_valid & {SLICES{has_credit}} : arb_grant;
  assign index = locked ? lock_index : arb_index;
  assign selected = s2p_msg[index*MSG_W+:MSG_W];
  assign send = |grant;
  assign s2p_ready = grant & {SLICES{~rst}};

  generate
    if (PAIRED != 0) begin : g_paired
      reg lock_reg;
      reg lock_next;
      reg [SLICE_W-1:0] lock_index_reg;
      reg pair_seen_reg;

      // a line starts only with two credits in hand, so that its beats leave back to back, but a cluster
      // that has never returned two may own a single credit, which is used when no other is on its way
      assign can_start = has_credit & ((count >= TWO_COUNT) | (~pair_seen_reg & ~credit_in_reg));
      assign locked = lock_reg;
      assign lock_index = lock_index_reg;
      assign lock_grant = {{(SLICES - 1) {1'b0}}, 1'b1} << lock_index_reg;

      always @* begin
        lock_next = lock_reg;
        if (send) begin
          lock_next = ~lock_reg & ~selected[BEAT_BIT];
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          lock_reg <= 1'b0;
          pair_seen_reg <= 1'b0;
        end else begin
          lock_reg <= lock_next;
          pair_seen_reg <= pair_seen_reg | (count >= TWO_COUNT);
        end
        if (send & ~lock_reg) begin
          lock_index_reg <= arb_index;
        end
      end
    end else begin : g_single
      assign can_start = has_credit;
      assign locked = 1'b0;
      assign lock_index = {SLICE_W{1'b0}};
      assign lock_grant = {SLICES{1'b0}};
    end
  endgenerate

  // output register
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= send;
    end
    if (send) begin
      out_msg_reg <= selected;
    end
  end

  // outputs read as idle in reset, also in its first cycle
  assign m_cl_valid = out_valid_reg & ~rst;
  assign m_cl_msg   = out_msg_reg;

endmodule
