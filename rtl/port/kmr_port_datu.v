`include "kmr_defs.vh"

module kmr_port_datu (
    input clk,
    input rst,
    input init_done,

    input s_cl_dat_valid,
    input [`KMR_CDATU_W-1:0] s_cl_dat_msg,
    output s_cl_dat_credit,

    output [`KMR_SLICES-1:0] p2s_dat_valid,
    input [`KMR_SLICES-1:0] p2s_dat_ready,
    output [`KMR_SLICES*`KMR_CDATU_W-1:0] p2s_dat_msg,

    input [(1<<`KMR_REQID_W)*`KMR_SLICE_W-1:0] s_route_slice,
    output m_err_no_credit
);

  localparam SLICES = `KMR_SLICES;
  localparam SLICE_W = `KMR_SLICE_W;
  localparam ID_W = `KMR_REQID_W;
  localparam SNPID_W = `KMR_SNPID_W;
  localparam MSG_W = `KMR_CDATU_W;
  localparam DATA_W = `KMR_BEAT_W;
  localparam TAIL_W = MSG_W - DATA_W;
  localparam HEADER_W = TAIL_W + SLICE_W;
  localparam CREDITS = `KMR_CL_DAT_CREDITS;
  localparam CREDIT_W = $clog2(CREDITS + 1);

  reg in_valid_reg;
  reg [MSG_W-1:0] in_msg_reg;
  reg credit_out_reg;
  reg credit_seen_reg;
  reg [CREDIT_W-1:0] cluster_credits_reg;
  reg [CREDIT_W-1:0] cluster_credits_next;
  reg cluster_has_reg;

  wire [SNPID_W-1:0] in_id;
  wire [SNPID_W-SLICE_W-ID_W-1:0] unused_id_bits;
  wire [SLICE_W-1:0] in_slice;
  wire push;
  wire pop;
  wire credit_now;
  wire queue_valid;
  wire head_valid;
  wire [HEADER_W-1:0] head;
  wire [DATA_W-1:0] head_data;
  wire [SLICE_W-1:0] head_slice;
  wire unused_data_valid;
  wire unused_header_ready;
  wire unused_data_ready;
  wire [CREDIT_W-1:0] unused_header_count;
  wire [CREDIT_W-1:0] unused_data_count;
  wire unused_header_full;
  wire unused_data_full;
  wire unused_header_empty;
  wire unused_data_empty;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_cl_dat_valid;
    end
    in_msg_reg <= s_cl_dat_msg;
  end

  // writeback beats follow their request, snoop data its snoop id
  assign in_id = in_msg_reg[`KMR_CDATU_ID];
  assign unused_id_bits = in_id[SNPID_W-SLICE_W-1:ID_W];
  assign in_slice = in_msg_reg[`KMR_CDATU_WB] ? s_route_slice[in_id[ID_W-1:0]*SLICE_W+:SLICE_W]
      : in_id[SNPID_W-1-:SLICE_W];

  assign push = in_valid_reg & cluster_has_reg;
  assign m_err_no_credit = in_valid_reg & ~cluster_has_reg;

  // the beat data and its header are kept in two buffers that move together
  kmr_fifo #(
      .WIDTH(HEADER_W),
      .DEPTH(CREDITS),
      .OUTPUT_REG(1)
  ) u_header (
      .clk(clk),
      .rst(rst),
      .s_valid(push),
      .s_ready(unused_header_ready),
      .s_data({in_slice, in_msg_reg[MSG_W-1:DATA_W]}),
      .m_valid(queue_valid),
      .m_ready(pop),
      .m_data(head),
      .count(unused_header_count),
      .full(unused_header_full),
      .empty(unused_header_empty)
  );

  kmr_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(CREDITS),
      .OUTPUT_REG(1)
  ) u_data (
      .clk(clk),
      .rst(rst),
      .s_valid(push),
      .s_ready(unused_data_ready),
      .s_data(in_msg_reg[DATA_W-1:0]),
      .m_valid(unused_data_valid),
      .m_ready(pop),
      .m_data(head_data),
      .count(unused_data_count),
      .full(unused_data_full),
      .empty(unused_data_empty)
  );

  assign head_slice = head[TAIL_W+:SLICE_W];
  assign head_valid = queue_valid & ~rst;
  assign p2s_dat_valid = {{(SLICES - 1) {1'b0}}, head_valid} << head_slice;
  assign p2s_dat_msg = {SLICES{head[TAIL_W-1:0], head_data}};
  assign pop = head_valid & p2s_dat_ready[head_slice];

  // credits
  kmr_credit_rx #(
      .CREDITS(CREDITS)
  ) u_credit (
      .clk(clk),
      .rst(rst),
      .s_enable(init_done),
      .s_free(pop),
      .m_credit_return(credit_now)
  );

  assign s_cl_dat_credit = credit_out_reg & ~rst;

  always @* begin
    cluster_credits_next = cluster_credits_reg + {{(CREDIT_W - 1) {1'b0}}, credit_seen_reg}
        - {{(CREDIT_W - 1) {1'b0}}, push};
  end

  always @(posedge clk) begin
    if (rst) begin
      credit_out_reg <= 1'b0;
      credit_seen_reg <= 1'b0;
      cluster_credits_reg <= {CREDIT_W{1'b0}};
      cluster_has_reg <= 1'b0;
    end else begin
      credit_out_reg <= credit_now;
      credit_seen_reg <= credit_out_reg;
      cluster_credits_reg <= cluster_credits_next;
      cluster_has_reg <= cluster_credits_next != {CREDIT_W{1'b0}};
    end
  end

endmodule
