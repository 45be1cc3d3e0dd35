`include "kmr_defs.vh"

module kmr_port_rspu_chk (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic s_cl_rsp_valid,
    input logic s_cl_rsp_credit,
    input logic [`KMR_SLICES-1:0] p2s_rsp_valid,
    input logic [`KMR_SLICES-1:0] p2s_rsp_ready,
    input logic [`KMR_SLICES*`KMR_CRSPU_W-1:0] p2s_rsp_msg,
    input logic [(1<<`KMR_REQID_W)*`KMR_SLICE_W-1:0] s_route_slice,
    input logic [`KMR_CORES-1:0] s_evicting,
    input logic m_err_no_credit,
    input logic [`KMR_CRSPU_W-1:0] in_msg_reg,
    input logic push,
    input logic push_ready,
    input logic [`KMR_SLICES*$clog2(`KMR_CL_RSP_CREDITS+1)-1:0] queue_count,
    input logic [$clog2(`KMR_CL_RSP_CREDITS+1)-1:0] freed_reg,
    input logic [$clog2(`KMR_CL_RSP_CREDITS+1)-1:0] pending,
    input logic credit_out_reg,
    input logic credit_seen_reg,
    input logic [$clog2(`KMR_CL_RSP_CREDITS+1)-1:0] cluster_credits_reg,
    input logic cluster_has_reg
);

  localparam int MSG_W = `KMR_CRSPU_W;
  localparam int CREDITS = `KMR_CL_RSP_CREDITS;
  localparam int ID_W = `KMR_REQID_W;
  localparam int SLICE_W = `KMR_SLICE_W;
  localparam int COUNT_W = $clog2(CREDITS + 1);

  // credits held in the port: messages in the slice queues and freed credits not yet returned
  logic [COUNT_W-1:0] buffered;

  always_comb begin
    buffered = freed_reg;
    for (int slice = 0; slice < `KMR_SLICES; slice++) buffered += queue_count[slice*COUNT_W+:COUNT_W];
  end

  // CompAck and WbData go where the request table sends their request, snoop answers by snoop id
  function automatic int slice_of(input logic [MSG_W-1:0] message,
                                  input logic [(1<<ID_W)*SLICE_W-1:0] route);
    logic [`KMR_CRSPU_OP_W-1:0] op = message[`KMR_CRSPU_OP];
    logic [`KMR_SNPID_W-1:0] id = message[`KMR_CRSPU_ID];
    if (op == `KMR_OP_COMP_ACK || op == `KMR_OP_WB_DATA)
      return int'(route[id[ID_W-1:0]*SLICE_W+:SLICE_W]);
    return int'(id[`KMR_SNPID_W-1-:SLICE_W]);
  endfunction

  // snoop answers leave with the Evict flag of their core in place of CANCEL
  function automatic logic [MSG_W-1:0] stamped(input logic [MSG_W-1:0] message,
                                               input logic [`KMR_CORES-1:0] evicting);
    logic [`KMR_CRSPU_OP_W-1:0] op = message[`KMR_CRSPU_OP];
    if (op != `KMR_OP_COMP_ACK && op != `KMR_OP_WB_DATA)
      message[`KMR_CRSPU_EVICTING] = evicting[message[`KMR_CRSPU_CORE]];
    return message;
  endfunction

  // credits and routing
  kmr_port_up_chk #(
      .MSG_W    (MSG_W),
      .CREDITS  (CREDITS),
      .PER_SLICE(1)
  ) u_channel (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .s_valid(s_cl_rsp_valid),
      .s_credit(s_cl_rsp_credit),
      .p2s_valid(p2s_rsp_valid),
      .p2s_ready(p2s_rsp_ready),
      .p2s_msg(p2s_rsp_msg),
      .m_err_no_credit(m_err_no_credit),
      .push(push),
      .push_ready(push_ready),
      .push_msg(stamped(in_msg_reg, s_evicting)),
      .push_slice(SLICE_W'(slice_of(in_msg_reg, s_route_slice))),
      .buffered(buffered),
      .pending(pending),
      .credit_out_reg(credit_out_reg),
      .credit_seen_reg(credit_seen_reg),
      .cluster_credits_reg(cluster_credits_reg),
      .cluster_has_reg(cluster_has_reg)
  );

  c_evicting_answer :
  cover property (@(posedge clk) disable iff (rst)
      push && in_msg_reg[`KMR_CRSPU_OP] == `KMR_OP_SNP_RESP && s_evicting[in_msg_reg[`KMR_CRSPU_CORE]]);
  c_by_request :
  cover property (@(posedge clk) disable iff (rst)
      push && in_msg_reg[`KMR_CRSPU_OP] == `KMR_OP_COMP_ACK);

endmodule

bind kmr_port_rspu kmr_port_rspu_chk u_kmr_port_rspu_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .s_cl_rsp_valid(s_cl_rsp_valid),
    .s_cl_rsp_credit(s_cl_rsp_credit),
    .p2s_rsp_valid(p2s_rsp_valid),
    .p2s_rsp_ready(p2s_rsp_ready),
    .p2s_rsp_msg(p2s_rsp_msg),
    .s_route_slice(s_route_slice),
    .s_evicting(s_evicting),
    .m_err_no_credit(m_err_no_credit),
    .in_msg_reg(in_msg_reg),
    .push(push),
    .push_ready(unused_ready[in_slice]),
    .queue_count(unused_count),
    .freed_reg(freed_reg),
    .pending(u_credit.pending_reg),
    .credit_out_reg(credit_out_reg),
    .credit_seen_reg(credit_seen_reg),
    .cluster_credits_reg(cluster_credits_reg),
    .cluster_has_reg(cluster_has_reg)
);
