`include "kmr_defs.vh"

module kmr_port_datu_chk (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic s_cl_dat_valid,
    input logic s_cl_dat_credit,
    input logic [`KMR_SLICES-1:0] p2s_dat_valid,
    input logic [`KMR_SLICES-1:0] p2s_dat_ready,
    input logic [`KMR_SLICES*`KMR_CDATU_W-1:0] p2s_dat_msg,
    input logic [(1<<`KMR_REQID_W)*`KMR_SLICE_W-1:0] s_route_slice,
    input logic m_err_no_credit,
    input logic [`KMR_CDATU_W-1:0] in_msg_reg,
    input logic push,
    input logic push_ready,
    input logic [$clog2(`KMR_CL_DAT_CREDITS+1)-1:0] buffered,
    input logic [$clog2(`KMR_CL_DAT_CREDITS+1)-1:0] pending,
    input logic credit_out_reg,
    input logic credit_seen_reg,
    input logic [$clog2(`KMR_CL_DAT_CREDITS+1)-1:0] cluster_credits_reg,
    input logic cluster_has_reg,
    input logic data_valid,
    input logic [$clog2(`KMR_CL_DAT_CREDITS+1)-1:0] data_buffered,
    input logic data_ready
);

  localparam int MSG_W = `KMR_CDATU_W;
  localparam int CREDITS = `KMR_CL_DAT_CREDITS;
  localparam int ID_W = `KMR_REQID_W;
  localparam int SLICE_W = `KMR_SLICE_W;

  // writeback beats go where the request table sends their request, snoop data by snoop id
  function automatic int slice_of(input logic [MSG_W-1:0] message,
                                  input logic [(1<<ID_W)*SLICE_W-1:0] route);
    logic [`KMR_SNPID_W-1:0] id = message[`KMR_CDATU_ID];
    if (message[`KMR_CDATU_WB]) return int'(route[id[ID_W-1:0]*SLICE_W+:SLICE_W]);
    return int'(id[`KMR_SNPID_W-1-:SLICE_W]);
  endfunction

  // credits and routing
  kmr_port_up_chk #(
      .MSG_W  (MSG_W),
      .CREDITS(CREDITS)
  ) u_channel (
      .clk(clk),
      .rst(rst),
      .init_done(init_done),
      .s_valid(s_cl_dat_valid),
      .s_credit(s_cl_dat_credit),
      .p2s_valid(p2s_dat_valid),
      .p2s_ready(p2s_dat_ready),
      .p2s_msg(p2s_dat_msg),
      .m_err_no_credit(m_err_no_credit),
      .push(push),
      .push_ready(push_ready),
      .push_msg(in_msg_reg),
      .push_slice(SLICE_W'(slice_of(in_msg_reg, s_route_slice))),
      .buffered(buffered),
      .pending(pending),
      .credit_out_reg(credit_out_reg),
      .credit_seen_reg(credit_seen_reg),
      .cluster_credits_reg(cluster_credits_reg),
      .cluster_has_reg(cluster_has_reg)
  );

  // beat buffer beside the header buffer
  a_data_room :
  assert property (@(posedge clk) disable iff (rst) push |-> data_ready);

  // header and beat buffers move together
  a_buffers_together :
  assert property (@(posedge clk) disable iff (rst)
      buffered == data_buffered && data_valid == (p2s_dat_valid != 0));

  c_writeback :
  cover property (@(posedge clk) disable iff (rst) push && in_msg_reg[`KMR_CDATU_WB]);
  c_poisoned :
  cover property (@(posedge clk) disable iff (rst) push && in_msg_reg[`KMR_CDATU_POISON]);

endmodule

bind kmr_port_datu kmr_port_datu_chk u_kmr_port_datu_chk (
    .clk(clk),
    .rst(rst),
    .init_done(init_done),
    .s_cl_dat_valid(s_cl_dat_valid),
    .s_cl_dat_credit(s_cl_dat_credit),
    .p2s_dat_valid(p2s_dat_valid),
    .p2s_dat_ready(p2s_dat_ready),
    .p2s_dat_msg(p2s_dat_msg),
    .s_route_slice(s_route_slice),
    .m_err_no_credit(m_err_no_credit),
    .in_msg_reg(in_msg_reg),
    .push(push),
    .push_ready(unused_header_ready),
    .buffered(unused_header_count),
    .pending(u_credit.pending_reg),
    .credit_out_reg(credit_out_reg),
    .credit_seen_reg(credit_seen_reg),
    .cluster_credits_reg(cluster_credits_reg),
    .cluster_has_reg(cluster_has_reg),
    .data_valid(unused_data_valid),
    .data_buffered(unused_data_count),
    .data_ready(unused_data_ready)
);
