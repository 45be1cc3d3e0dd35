`include "kmr_defs.vh"

module kmr_port_rspu (
    input clk,
    input rst,
    input init_done,

    input s_cl_rsp_valid,
    input [`KMR_CRSPU_W-1:0] s_cl_rsp_msg,
    output s_cl_rsp_credit,

    output [`KMR_SLICES-1:0] p2s_rsp_valid,
    input [`KMR_SLICES-1:0] p2s_rsp_ready,
    output [`KMR_SLICES*`KMR_CRSPU_W-1:0] p2s_rsp_msg,

    input [(1<<`KMR_REQID_W)*`KMR_SLICE_W-1:0] s_route_slice,
    input [`KMR_CORES-1:0] s_evicting,
    output m_err_no_credit
);

  localparam SLICES = `KMR_SLICES;
  localparam SLICE_W = `KMR_SLICE_W;
  localparam ID_W = `KMR_REQID_W;
  localparam SNPID_W = `KMR_SNPID_W;
  localparam MSG_W = `KMR_CRSPU_W;
  localparam CREDITS = `KMR_CL_RSP_CREDITS;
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
  wire [`KMR_CRSPU_OP_W-1:0] in_op;
  wire by_request;
  wire [`KMR_CORE_W-1:0] in_core;
  wire [MSG_W-1:0] stamped_msg;
  wire [SLICE_W-1:0] in_slice;
  wire push;
  wire [SLICES-1:0] pop;
  wire credit_now;
  wire [SLICES-1:0] queue_valid;
  wire [SLICES-1:0] unused_ready;
  wire [SLICES*CREDIT_W-1:0] unused_count;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_cl_rsp_valid;
    end
    in_msg_reg <= s_cl_rsp_msg;
  end

  // CompAck and WbData follow their request, snoop answers their snoop id
  assign in_id = in_msg_reg[`KMR_CRSPU_ID];
  assign unused_id_bits = in_id[SNPID_W-SLICE_W-1:ID_W];
  assign in_op = in_msg_reg[`KMR_CRSPU_OP];
  assign by_request = (in_op == `KMR_OP_COMP_ACK) | (in_op == `KMR_OP_WB_DATA);
  assign in_slice = by_request ? s_route_slice[in_id[ID_W-1:0]*SLICE_W+:SLICE_W]
      : in_id[SNPID_W-1-:SLICE_W];

  // a snoop answer carries whether its core had an Evict outstanding when the answer came
  assign in_core = in_msg_reg[`KMR_CRSPU_CORE];
  assign stamped_msg = {
    in_msg_reg[MSG_W-1:`KMR_CRSPU_EVICTING+1],
    by_request ? in_msg_reg[`KMR_CRSPU_EVICTING] : s_evicting[in_core],
    in_msg_reg[`KMR_CRSPU_EVICTING-1:0]
  };

  assign push = in_valid_reg & cluster_has_reg;
  assign m_err_no_credit = in_valid_reg & ~cluster_has_reg;

  // a queue per slice, each as deep as the credits, so that a busy slice holds up no other
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire unused_full;
      wire unused_empty;

      kmr_fifo #(
          .WIDTH(MSG_W),
          .DEPTH(CREDITS),
          .OUTPUT_REG(1)
      ) u_queue (
          .clk(clk),
          .rst(rst),
          .s_valid(push & (in_slice == slice)),
          .s_ready(unused_ready[slice]),
          .s_data(stamped_msg),
          .m_valid(queue_valid[slice]),
          .m_ready(pop[slice]),
          .m_data(p2s_rsp_msg[slice*MSG_W+:MSG_W]),
          .count(unused_count[slice*CREDIT_W+:CREDIT_W]),
          .full(unused_full),
          .empty(unused_empty)
      );

      assign p2s_rsp_valid[slice] = queue_valid[slice] & ~rst;
      assign pop[slice] = p2s_rsp_valid[slice] & p2s_rsp_ready[slice];
    end
  endgenerate

  // Up to one message per slice leaves in a cycle and a credit returns in each cycle, so the freed
  // credits that have not gone back yet are counted here.
  reg [CREDIT_W-1:0] freed_reg;
  reg [CREDIT_W-1:0] freed_total;
  wire credit_free;

  always @* begin : b_freed
    integer index;

    freed_total = freed_reg;
    for (index = 0; index < SLICES; index = index + 1) begin
      freed_total = freed_total + {{(CREDIT_W - 1) {1'b0}}, pop[index]};
    end
  end

  assign credit_free = freed_total != {CREDIT_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      freed_reg <= {CREDIT_W{1'b0}};
    end else begin
      freed_reg <= freed_total - {{(CREDIT_W - 1) {1'b0}}, credit_free};
    end
  end

  // credits
  kmr_credit_rx #(
      .CREDITS(CREDITS)
  ) u_credit (
      .clk(clk),
      .rst(rst),
      .s_enable(init_done),
      .s_free(credit_free),
      .m_credit_return(credit_now)
  );

  assign s_cl_rsp_credit = credit_out_reg & ~rst;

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
