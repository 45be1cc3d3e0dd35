`include "kmr_defs.vh"

module kmr_slice_chk (
    input logic clk,
    input logic rst,
    input logic [2:0] m_ln_req_valid,
    input logic [3*64-1:0] m_ln_req_msg,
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
    input logic home_init_done,

    // streams of the slice ports
    input logic [2:0] m_ln_req_ready,
    input logic m_ln_snp_ready,
    input logic m_ln_rsp_ready,
    input logic m_ln_dat_ready,
    input logic [255:0] m_ln_dat_beat,
    input logic s_ln_req_valid,
    input logic s_ln_req_ready,
    input logic [65:0] s_ln_req,
    input logic s_ln_snp_valid,
    input logic s_ln_snp_ready,
    input logic [65:0] s_ln_snp,
    input logic s_ln_rsp_valid,
    input logic s_ln_rsp_ready,
    input logic [65:0] s_ln_rsp,
    input logic s_ln_dat_valid,
    input logic s_ln_dat_ready,
    input logic [283:0] s_ln_dat,
    input logic m_mem_rd_valid,
    input logic m_mem_rd_ready,
    input logic [47:0] m_mem_rd,
    input logic m_mem_wr_valid,
    input logic m_mem_wr_ready,
    input logic [561:0] m_mem_wr,
    input logic [3:0] s_cl_req_valid,
    input logic [3:0] s_cl_req_ready,
    input logic [4*51-1:0] s_cl_req_msg,
    input logic [3:0] s_cl_rsp_valid,
    input logic [3:0] s_cl_rsp_ready,
    input logic [4*20-1:0] s_cl_rsp_msg,
    input logic [3:0] s_cl_dat_valid,
    input logic [3:0] s_cl_dat_ready,
    input logic [4*268-1:0] s_cl_dat_msg,
    input logic [3:0] m_cl_snp_valid,
    input logic [3:0] m_cl_snp_ready,
    input logic [4*64-1:0] m_cl_snp_msg,
    input logic [3:0] m_cl_rsp_valid,
    input logic [3:0] m_cl_rsp_ready,
    input logic [4*14-1:0] m_cl_rsp_msg,
    input logic [3:0] m_cl_dat_valid,
    input logic [3:0] m_cl_dat_ready,
    input logic [4*270-1:0] m_cl_dat_msg,

    // streams between the units
    input logic esc_valid,
    input logic esc_ready,
    input logic [46:0] esc,
    input logic grant_valid,
    input logic grant_ready,
    input logic [266:0] grant,
    input logic ack_valid,
    input logic ack_ready,
    input logic [5:0] ack_index,
    input logic wb_valid,
    input logic wb_ready,
    input logic [297:0] wb,
    input logic evict_valid,
    input logic evict_ready,
    input logic [39:0] evict_line,
    input logic wbsnp_valid,
    input logic wbsnp_ready,
    input logic [$clog2(`KMR_WB_ENTRIES)+`KMR_LINK_W+2*`KMR_TAG_W-1:0] wbsnp,
    input logic engine_rsp_valid,
    input logic engine_rsp_ready,
    input logic [65:0] engine_rsp,
    input logic engine_dat_valid,
    input logic engine_dat_ready,
    input logic [283:0] engine_dat,
    input logic [3:0] remote_req_valid,
    input logic [3:0] remote_req_ready,
    input logic [4*64-1:0] remote_req,
    input logic remote_rsp_valid,
    input logic remote_rsp_ready,
    input logic [65:0] remote_rsp,
    input logic remote_dat_valid,
    input logic remote_dat_ready,
    input logic [283:0] remote_dat,
    input logic home_snp_valid,
    input logic home_snp_ready,
    input logic [65:0] home_snp,
    input logic home_rsp_valid,
    input logic home_rsp_ready,
    input logic [65:0] home_rsp,
    input logic home_dat_valid,
    input logic home_dat_ready,
    input logic [283:0] home_dat,
    input logic [2:0] link_down,
    input logic [2:0] m_contain_link,
    input logic m_err_timeout,
    input logic [1:0] m_err_timeout_level,
    input logic [2:0] m_cleanup_done,
    input logic [31:0] contain_core_mask
);

  // only links 0-2 leave the slice
  a_no_loop_outside :
  assert property (@(posedge clk) disable iff (rst) (m_ln_snp_valid |-> m_ln_snp_link != 2'd3) and (m_ln_rsp_valid |-> m_ln_rsp_link != 2'd3)
      and (m_ln_dat_valid |-> m_ln_dat_link != 2'd3));

  // each channel carries its own opcodes out
  for (genvar link = 0; link < 3; link++) begin : g_req_link
    a_req_ops_out :
    assert property (@(posedge clk) disable iff (rst)
        m_ln_req_valid[link] |-> m_ln_req_msg[link*64+56+:4] <= 4'd3);
    a_ln_req_held :
    assert property (@(posedge clk) disable iff (rst)
        m_ln_req_valid[link] && !m_ln_req_ready[link] |=> m_ln_req_valid[link]
        && $stable(m_ln_req_msg[link*64+:64]));
  end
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

  // timeouts name their level, and only lost links are cleaned up, for good
  a_timeout_level :
  assert property (@(posedge clk) disable iff (rst)
      m_err_timeout |-> m_err_timeout_level != 2'd3);
  a_cleanup_lost :
  assert property (@(posedge clk) disable iff (rst) (m_cleanup_done & ~link_down) == '0);
  a_contain_once_down :
  assert property (@(posedge clk) disable iff (rst) (m_contain_link & $past(link_down, 3)) == '0);

  // every stream holds valid and its message until ready
`define KMR_SLICE_HELD(name, valid, ready, message) \
  name : assert property (@(posedge clk) disable iff (rst) (valid) && !(ready) |=> (valid) && $stable(message));

  `KMR_SLICE_HELD(a_ln_snp_held, m_ln_snp_valid, m_ln_snp_ready, {m_ln_snp_link, m_ln_snp_msg})
  `KMR_SLICE_HELD(a_ln_rsp_held, m_ln_rsp_valid, m_ln_rsp_ready, {m_ln_rsp_link, m_ln_rsp_msg})
  `KMR_SLICE_HELD(a_ln_dat_held, m_ln_dat_valid, m_ln_dat_ready, {m_ln_dat_link, m_ln_dat_hdr, m_ln_dat_beat})
  `KMR_SLICE_HELD(a_mem_rd_held, m_mem_rd_valid, m_mem_rd_ready, m_mem_rd)
  `KMR_SLICE_HELD(a_mem_wr_held, m_mem_wr_valid, m_mem_wr_ready, m_mem_wr)
  // the op of a waiting escalation follows the requests queued behind it, so only its line is held
  `KMR_SLICE_HELD(a_esc_held, esc_valid, esc_ready, esc[46:1])
  `KMR_SLICE_HELD(a_grant_held, grant_valid, grant_ready, grant)
  `KMR_SLICE_HELD(a_ack_held, ack_valid, ack_ready, ack_index)
  `KMR_SLICE_HELD(a_wb_held, wb_valid, wb_ready, wb)
  `KMR_SLICE_HELD(a_evict_held, evict_valid, evict_ready, evict_line)
  `KMR_SLICE_HELD(a_wbsnp_held, wbsnp_valid, wbsnp_ready, wbsnp)
  `KMR_SLICE_HELD(a_engine_rsp_held, engine_rsp_valid, engine_rsp_ready, engine_rsp)
  `KMR_SLICE_HELD(a_engine_dat_held, engine_dat_valid, engine_dat_ready, engine_dat)
  for (genvar home = 0; home < 4; home++) begin : g_remote_req
    `KMR_SLICE_HELD(a_remote_req_held, remote_req_valid[home], remote_req_ready[home],
                    remote_req[home*64+:64])
  end
  `KMR_SLICE_HELD(a_remote_rsp_held, remote_rsp_valid, remote_rsp_ready, remote_rsp)
  `KMR_SLICE_HELD(a_remote_dat_held, remote_dat_valid, remote_dat_ready, remote_dat)
  `KMR_SLICE_HELD(a_home_snp_held, home_snp_valid, home_snp_ready, home_snp)
  `KMR_SLICE_HELD(a_home_rsp_held, home_rsp_valid, home_rsp_ready, home_rsp)
  `KMR_SLICE_HELD(a_home_dat_held, home_dat_valid, home_dat_ready, home_dat)

  // The environment keeps the same rule on the streams into the slice, except that the link switch
  // withdraws a waiting message of a link in the cycle in which the slice sees that link go down.
  // The link is the top field of each stream, and link 3, the loopback, never goes down.
`define KMR_SLICE_HELD_IN(name, valid, ready, message) \
  name : assert property (@(posedge clk) disable iff (rst) (valid) && !(ready) |=> (valid) && $stable(message) \
      || |(link_down & (3'b001 << $past(message[$bits(message)-1-:2]))));

  `KMR_SLICE_HELD_IN(a_in_req_held, s_ln_req_valid, s_ln_req_ready, s_ln_req)
  `KMR_SLICE_HELD_IN(a_in_snp_held, s_ln_snp_valid, s_ln_snp_ready, s_ln_snp)
  `KMR_SLICE_HELD_IN(a_in_rsp_held, s_ln_rsp_valid, s_ln_rsp_ready, s_ln_rsp)
  `KMR_SLICE_HELD_IN(a_in_dat_held, s_ln_dat_valid, s_ln_dat_ready, s_ln_dat)

  genvar port;
  generate
    for (port = 0; port < 4; port++) begin : g_port
      `KMR_SLICE_HELD(a_cl_req_held, s_cl_req_valid[port], s_cl_req_ready[port], s_cl_req_msg[port*51+:51])
      `KMR_SLICE_HELD(a_cl_rspu_held, s_cl_rsp_valid[port], s_cl_rsp_ready[port], s_cl_rsp_msg[port*20+:20])
      `KMR_SLICE_HELD(a_cl_datu_held, s_cl_dat_valid[port], s_cl_dat_ready[port], s_cl_dat_msg[port*268+:268])
      // a snoop to a core contained meanwhile is withdrawn
      a_cl_snp_held :
      assert property (@(posedge clk) disable iff (rst)
          m_cl_snp_valid[port] && !m_cl_snp_ready[port]
          |=> $stable(m_cl_snp_msg[port*64+:64])
          && (m_cl_snp_valid[port] || contain_core_mask[port*8+m_cl_snp_msg[port*64+60-:3]]));
      `KMR_SLICE_HELD(a_cl_rspd_held, m_cl_rsp_valid[port], m_cl_rsp_ready[port], m_cl_rsp_msg[port*14+:14])
      `KMR_SLICE_HELD(a_cl_datd_held, m_cl_dat_valid[port], m_cl_dat_ready[port], m_cl_dat_msg[port*270+:270])
    end
  endgenerate

`undef KMR_SLICE_HELD
`undef KMR_SLICE_HELD_IN

endmodule

bind kmr_slice kmr_slice_chk u_kmr_slice_chk (
    .clk(clk),
    .rst(rst),
    .m_ln_req_valid(m_ln_req_valid),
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
    .home_init_done(home_init_done),
    .m_ln_req_ready(m_ln_req_ready),
    .m_ln_snp_ready(m_ln_snp_ready),
    .m_ln_rsp_ready(m_ln_rsp_ready),
    .m_ln_dat_ready(m_ln_dat_ready),
    .m_ln_dat_beat(m_ln_dat_beat),
    .s_ln_req_valid(s_ln_req_valid),
    .s_ln_req_ready(s_ln_req_ready),
    .s_ln_req({s_ln_req_link, s_ln_req_msg}),
    .s_ln_snp_valid(s_ln_snp_valid),
    .s_ln_snp_ready(s_ln_snp_ready),
    .s_ln_snp({s_ln_snp_link, s_ln_snp_msg}),
    .s_ln_rsp_valid(s_ln_rsp_valid),
    .s_ln_rsp_ready(s_ln_rsp_ready),
    .s_ln_rsp({s_ln_rsp_link, s_ln_rsp_msg}),
    .s_ln_dat_valid(s_ln_dat_valid),
    .s_ln_dat_ready(s_ln_dat_ready),
    .s_ln_dat({s_ln_dat_link, s_ln_dat_hdr, s_ln_dat_beat}),
    .m_mem_rd_valid(m_mem_rd_valid),
    .m_mem_rd_ready(m_mem_rd_ready),
    .m_mem_rd({m_mem_rd_tag, m_mem_rd_line}),
    .m_mem_wr_valid(m_mem_wr_valid),
    .m_mem_wr_ready(m_mem_wr_ready),
    .m_mem_wr({m_mem_wr_tag, m_mem_wr_line, m_mem_wr_data, m_mem_wr_poison}),
    .s_cl_req_valid(s_cl_req_valid),
    .s_cl_req_ready(s_cl_req_ready),
    .s_cl_req_msg(s_cl_req_msg),
    .s_cl_rsp_valid(s_cl_rsp_valid),
    .s_cl_rsp_ready(s_cl_rsp_ready),
    .s_cl_rsp_msg(s_cl_rsp_msg),
    .s_cl_dat_valid(s_cl_dat_valid),
    .s_cl_dat_ready(s_cl_dat_ready),
    .s_cl_dat_msg(s_cl_dat_msg),
    .m_cl_snp_valid(m_cl_snp_valid),
    .m_cl_snp_ready(m_cl_snp_ready),
    .m_cl_snp_msg(m_cl_snp_msg),
    .m_cl_rsp_valid(m_cl_rsp_valid),
    .m_cl_rsp_ready(m_cl_rsp_ready),
    .m_cl_rsp_msg(m_cl_rsp_msg),
    .m_cl_dat_valid(m_cl_dat_valid),
    .m_cl_dat_ready(m_cl_dat_ready),
    .m_cl_dat_msg(m_cl_dat_msg),
    .esc_valid(esc_valid),
    .esc_ready(esc_ready),
    .esc({esc_index, esc_line, esc_unique}),
    .grant_valid(grant_valid),
    .grant_ready(grant_ready),
    .grant({grant_index, grant_state, grant_err, grant_beat, grant_data, grant_poison}),
    .ack_valid(ack_valid),
    .ack_ready(ack_ready),
    .ack_index(ack_index),
    .wb_valid(wb_valid),
    .wb_ready(wb_ready),
    .wb({wb_line, wb_beat, wb_data, wb_poison}),
    .evict_valid(evict_valid),
    .evict_ready(evict_ready),
    .evict_line(evict_line),
    .wbsnp_valid(wbsnp_valid),
    .wbsnp_ready(wbsnp_ready),
    .wbsnp({wbsnp_index, wbsnp_link, wbsnp_tag, wbsnp_src_tag}),
    .engine_rsp_valid(engine_rsp_valid),
    .engine_rsp_ready(engine_rsp_ready),
    .engine_rsp({engine_rsp_link, engine_rsp_msg}),
    .engine_dat_valid(engine_dat_valid),
    .engine_dat_ready(engine_dat_ready),
    .engine_dat({engine_dat_link, engine_dat_hdr, engine_dat_beat}),
    .remote_req_valid(remote_req_valid),
    .remote_req_ready(remote_req_ready),
    .remote_req(remote_req_msg),
    .remote_rsp_valid(remote_rsp_valid),
    .remote_rsp_ready(remote_rsp_ready),
    .remote_rsp({remote_rsp_link, remote_rsp_msg}),
    .remote_dat_valid(remote_dat_valid),
    .remote_dat_ready(remote_dat_ready),
    .remote_dat({remote_dat_link, remote_dat_hdr, remote_dat_beat}),
    .home_snp_valid(home_snp_valid),
    .home_snp_ready(home_snp_ready),
    .home_snp({home_snp_link, home_snp_msg}),
    .home_rsp_valid(home_rsp_valid),
    .home_rsp_ready(home_rsp_ready),
    .home_rsp({home_rsp_link, home_rsp_msg}),
    .home_dat_valid(home_dat_valid),
    .home_dat_ready(home_dat_ready),
    .home_dat({home_dat_link, home_dat_hdr, home_dat_beat}),
    .link_down(link_down),
    .m_contain_link(m_contain_link),
    .m_err_timeout(m_err_timeout),
    .m_err_timeout_level(m_err_timeout_level),
    .m_cleanup_done(m_cleanup_done),
    .contain_core_mask(contain_core_mask)
);
