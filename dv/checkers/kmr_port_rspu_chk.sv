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
    input logic m_err_no_credit,
    input logic [`KMR_CRSPU_W-1:0] in_msg_reg,
    input logic push,
    input logic push_ready,
    input logic [$clog2(`KMR_CL_RSP_CREDITS+1)-1:0] buffered,
    input logic [$clog2(`KMR_CL_RSP_CREDITS+1)-1:0] pending,
    input logic credit_out_reg,
    input logic credit_seen_reg,
    input logic [$clog2(`KMR_CL_RSP_CREDITS+1)-1:0] cluster_credits_reg,
    input logic cluster_has_reg
);

  localparam int SLICES = `KMR_SLICES;
  localparam int MSG_W = `KMR_CRSPU_W;
  localparam int CREDITS = `KMR_CL_RSP_CREDITS;
  localparam int ID_W = `KMR_REQID_W;
  localparam int SLICE_W = `KMR_SLICE_W;

  // CompAck and WbData go where the request table sends their request, snoop answers by snoop id
  function automatic int slice_of(input logic [MSG_W-1:0] message,
                                  input logic [(1<<ID_W)*SLICE_W-1:0] route);
    logic [`KMR_CRSPU_OP_W-1:0] op = message[`KMR_CRSPU_OP];
    logic [`KMR_SNPID_W-1:0] id = message[`KMR_CRSPU_ID];
    if (op == `KMR_OP_COMP_ACK || op == `KMR_OP_WB_DATA)
      return int'(route[id[ID_W-1:0]*SLICE_W+:SLICE_W]);
    return int'(id[`KMR_SNPID_W-1-:SLICE_W]);
  endfunction

  function automatic int taken_slice(input logic [SLICES-1:0] valid,
                                     input logic [SLICES-1:0] ready);
    for (int slice = 0; slice < SLICES; slice++) if (valid[slice] && ready[slice]) return slice;
    return -1;
  endfunction

  // credits the cluster holds, as the cluster counts them
  int cluster_held;
  int expected_slice[$];
  logic [MSG_W-1:0] expected_msg[$];
  logic order_error;

  always_ff @(posedge clk) begin
    int slice;
    if (rst) begin
      cluster_held <= 0;
      expected_slice.delete();
      expected_msg.delete();
      order_error <= 1'b0;
    end else begin
      cluster_held <= cluster_held + int'(s_cl_rsp_credit) - int'(s_cl_rsp_valid && cluster_held != 0);
      order_error <= 1'b0;
      slice = taken_slice(p2s_rsp_valid, p2s_rsp_ready);
      if (slice >= 0) begin
        if (expected_msg.size() == 0 || expected_slice[0] != slice
            || expected_msg[0] != p2s_rsp_msg[slice*MSG_W+:MSG_W]) begin
          order_error <= 1'b1;
        end
        if (expected_msg.size() != 0) begin
          void'(expected_slice.pop_front());
          void'(expected_msg.pop_front());
        end
      end
      if (push) begin
        expected_slice.push_back(slice_of(in_msg_reg, s_route_slice));
        expected_msg.push_back(in_msg_reg);
      end
    end
  end

  // credits
  a_credit_after_init :
  assert property (@(posedge clk) disable iff (rst) s_cl_rsp_credit |-> $past(init_done));
  a_credits_accounted :
  assert property (@(posedge clk) disable iff (rst)
      int'(pending) + int'(credit_out_reg) + int'(credit_seen_reg) + int'(cluster_credits_reg)
      + int'(buffered) == CREDITS);
  a_cluster_view :
  assert property (@(posedge clk) disable iff (rst)
      cluster_credits_reg <= CREDITS && cluster_has_reg == (cluster_credits_reg != 0));
  a_cluster_limit :
  assert property (@(posedge clk) disable iff (rst) cluster_held <= CREDITS);

  // a transfer without a credit is dropped and reported, any other is kept
  a_no_credit_reported :
  assert property (@(posedge clk) disable iff (rst)
      s_cl_rsp_valid && cluster_held == 0 |=> m_err_no_credit && !push);
  a_credit_taken :
  assert property (@(posedge clk) disable iff (rst) s_cl_rsp_valid && cluster_held != 0 |=> push);
  a_nothing_sent :
  assert property (@(posedge clk) disable iff (rst) !s_cl_rsp_valid |=> !push && !m_err_no_credit);
  a_push_room :
  assert property (@(posedge clk) disable iff (rst) push |-> push_ready);

  // toward the slices
  a_one_slice :
  assert property (@(posedge clk) disable iff (rst) $onehot0(p2s_rsp_valid));
  a_routed_in_order :
  assert property (@(posedge clk) disable iff (rst) !order_error);

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_held :
    assert property (@(posedge clk) disable iff (rst)
        p2s_rsp_valid[slice] && !p2s_rsp_ready[slice]
        |=> p2s_rsp_valid[slice] && $stable(
        p2s_rsp_msg[slice*MSG_W+:MSG_W]
    ));
  end

  c_buffer_full :
  cover property (@(posedge clk) disable iff (rst) buffered == CREDITS);
  c_no_credit :
  cover property (@(posedge clk) disable iff (rst) m_err_no_credit);
  c_slice_stalled :
  cover property (@(posedge clk) disable iff (rst) p2s_rsp_valid != 0 && (p2s_rsp_valid & p2s_rsp_ready) == 0);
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
    .m_err_no_credit(m_err_no_credit),
    .in_msg_reg(in_msg_reg),
    .push(push),
    .push_ready(unused_ready),
    .buffered(unused_count),
    .pending(u_credit.pending_reg),
    .credit_out_reg(credit_out_reg),
    .credit_seen_reg(credit_seen_reg),
    .cluster_credits_reg(cluster_credits_reg),
    .cluster_has_reg(cluster_has_reg)
);
