module kmr_slice_chk (
    input logic clk,
    input logic rst,
    input logic m_ln_req_valid,
    input logic [1:0] m_ln_req_link,
    input logic [63:0] m_ln_req_msg,
    input logic m_ln_snp_valid,
    input logic [1:0] m_ln_snp_link,
    input logic [63:0] m_ln_snp_msg,
    input logic m_ln_rsp_valid,
    input logic [1:0] m_ln_rsp_link,
    input logic [63:0] m_ln_rsp_msg,
    input logic m_ln_dat_valid,
    input logic [1:0] m_ln_dat_link,
    input logic [25:0] m_ln_dat_hdr,
    input logic home_req_valid,
    input logic [63:0] home_req_msg,
    input logic engine_snp_valid,
    input logic [63:0] engine_snp_msg,
    input logic remote_in_rsp_valid,
    input logic [63:0] remote_in_rsp_msg,
    input logic home_in_rsp_valid,
    input logic [63:0] home_in_rsp_msg,
    input logic remote_in_dat_valid,
    input logic [25:0] remote_in_dat_hdr,
    input logic home_in_dat_valid,
    input logic [25:0] home_in_dat_hdr,
    input logic m_init_done,
    input logic engine_init_done,
    input logic home_init_done
);

  // only links 0-2 leave the slice
  a_no_loop_outside :
  assert property (@(posedge clk) disable iff (rst) (m_ln_req_valid |-> m_ln_req_link != 2'd3)
      and (m_ln_snp_valid |-> m_ln_snp_link != 2'd3) and (m_ln_rsp_valid |-> m_ln_rsp_link != 2'd3)
      and (m_ln_dat_valid |-> m_ln_dat_link != 2'd3));

  // each channel carries its own opcodes out
  a_req_ops_out :
  assert property (@(posedge clk) disable iff (rst) m_ln_req_valid |-> m_ln_req_msg[59:56] <= 4'd3);
  a_snp_ops_out :
  assert property (@(posedge clk) disable iff (rst) m_ln_snp_valid |-> m_ln_snp_msg[59:56] inside {4'd4, 4'd5, 4'd6});
  a_rsp_ops_out :
  assert property (@(posedge clk) disable iff (rst) m_ln_rsp_valid |-> m_ln_rsp_msg[59:56] inside {4'd8, 4'd9, 4'd10});
  a_dat_ops_out :
  assert property (@(posedge clk) disable iff (rst) m_ln_dat_valid |-> m_ln_dat_hdr[19:16] inside {4'd11, 4'd12, 4'd13});

  // every unit gets only what it serves, from the loopback and the links alike
  a_home_req :
  assert property (@(posedge clk) disable iff (rst) home_req_valid |-> home_req_msg[59:56] <= 4'd3);
  a_engine_snp :
  assert property (@(posedge clk) disable iff (rst) engine_snp_valid |-> engine_snp_msg[59:56] inside {4'd4, 4'd5, 4'd6});
  a_remote_rsp :
  assert property (@(posedge clk) disable iff (rst) remote_in_rsp_valid |-> remote_in_rsp_msg[59:56] == 4'd8);
  a_home_rsp :
  assert property (@(posedge clk) disable iff (rst) home_in_rsp_valid |-> home_in_rsp_msg[59:56] != 4'd8);
  a_remote_dat :
  assert property (@(posedge clk) disable iff (rst) remote_in_dat_valid |-> remote_in_dat_hdr[19:16] == 4'd11);
  a_home_dat :
  assert property (@(posedge clk) disable iff (rst) home_in_dat_valid |-> home_in_dat_hdr[19:16] != 4'd11);

  a_init_done :
  assert property (@(posedge clk) m_init_done == (engine_init_done && home_init_done));

endmodule

bind kmr_slice kmr_slice_chk u_kmr_slice_chk (
    .clk(clk),
    .rst(rst),
    .m_ln_req_valid(m_ln_req_valid),
    .m_ln_req_link(m_ln_req_link),
    .m_ln_req_msg(m_ln_req_msg),
    .m_ln_snp_valid(m_ln_snp_valid),
    .m_ln_snp_link(m_ln_snp_link),
    .m_ln_snp_msg(m_ln_snp_msg),
    .m_ln_rsp_valid(m_ln_rsp_valid),
    .m_ln_rsp_link(m_ln_rsp_link),
    .m_ln_rsp_msg(m_ln_rsp_msg),
    .m_ln_dat_valid(m_ln_dat_valid),
    .m_ln_dat_link(m_ln_dat_link),
    .m_ln_dat_hdr(m_ln_dat_hdr),
    .home_req_valid(home_req_valid),
    .home_req_msg(home_req_msg),
    .engine_snp_valid(engine_snp_valid),
    .engine_snp_msg(engine_snp_msg),
    .remote_in_rsp_valid(remote_in_rsp_valid),
    .remote_in_rsp_msg(remote_in_rsp_msg),
    .home_in_rsp_valid(home_in_rsp_valid),
    .home_in_rsp_msg(home_in_rsp_msg),
    .remote_in_dat_valid(remote_in_dat_valid),
    .remote_in_dat_hdr(remote_in_dat_hdr),
    .home_in_dat_valid(home_in_dat_valid),
    .home_in_dat_hdr(home_in_dat_hdr),
    .m_init_done(m_init_done),
    .engine_init_done(engine_init_done),
    .home_init_done(home_init_done)
);
