`include "kmr_defs.vh"

module kmr_home_chk (
    input logic clk,
    input logic rst,
    input logic home_open,

    input logic s_ln_req_valid,
    input logic s_ln_req_ready,
    input logic s_ln_rsp_ready,
    input logic s_ln_dat_ready,
    input logic m_ln_snp_valid,
    input logic m_ln_snp_ready,
    input logic [`KMR_LINK_W-1:0] m_ln_snp_link,
    input logic [`KMR_LMSG_W-1:0] m_ln_snp_msg,
    input logic m_ln_rsp_valid,
    input logic m_ln_rsp_ready,
    input logic [`KMR_LINK_W-1:0] m_ln_rsp_link,
    input logic [`KMR_LMSG_W-1:0] m_ln_rsp_msg,
    input logic m_ln_dat_valid,
    input logic m_ln_dat_ready,
    input logic [`KMR_LINK_W-1:0] m_ln_dat_link,
    input logic [`KMR_LDAT_HDR_W-1:0] m_ln_dat_hdr,
    input logic [`KMR_BEAT_W-1:0] m_ln_dat_beat,
    input logic m_mem_rd_valid,
    input logic m_mem_rd_ready,
    input logic [`KMR_TAG_W-1:0] m_mem_rd_tag,
    input logic [`KMR_LINE_W-1:0] m_mem_rd_line,
    input logic m_mem_wr_valid,
    input logic m_mem_wr_ready,
    input logic [`KMR_TAG_W-1:0] m_mem_wr_tag,
    input logic [`KMR_LINE_W-1:0] m_mem_wr_line,
    input logic [2*`KMR_BEAT_W-1:0] m_mem_wr_data,
    input logic [1:0] m_mem_wr_poison
);

  // nothing moves in reset, and requests wait for the home to open
  a_idle_in_reset :
  assert property (@(posedge clk) rst |-> !s_ln_req_ready && !s_ln_rsp_ready && !s_ln_dat_ready);
  a_closed_until_open :
  assert property (@(posedge clk) disable iff (rst) s_ln_req_ready |-> home_open);
  a_open_stays :
  assert property (@(posedge clk) disable iff (rst) home_open |=> home_open);
  a_quiet_after_reset :
  assert property (@(posedge clk) $fell(
      rst
  ) |-> !m_ln_snp_valid && !m_ln_rsp_valid && !m_ln_dat_valid && !m_mem_rd_valid &&
      !m_mem_wr_valid);

  // output streams hold while stalled
  a_snp_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_ln_snp_valid && !m_ln_snp_ready |=> m_ln_snp_valid && $stable(
      {m_ln_snp_link, m_ln_snp_msg}
  ));
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_ln_rsp_valid && !m_ln_rsp_ready |=> m_ln_rsp_valid && $stable(
      {m_ln_rsp_link, m_ln_rsp_msg}
  ));
  a_dat_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_ln_dat_valid && !m_ln_dat_ready |=> m_ln_dat_valid && $stable(
      {m_ln_dat_link, m_ln_dat_hdr, m_ln_dat_beat}
  ));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_mem_rd_valid && !m_mem_rd_ready |=> m_mem_rd_valid && $stable(
      {m_mem_rd_tag, m_mem_rd_line}
  ));
  a_wr_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_mem_wr_valid && !m_mem_wr_ready |=> m_mem_wr_valid && $stable(
      {m_mem_wr_tag, m_mem_wr_line, m_mem_wr_data, m_mem_wr_poison}
  ));

  // message codes on the way out
  a_snp_op :
  assert property (@(posedge clk) disable iff (rst)
      m_ln_snp_valid |-> m_ln_snp_msg[`KMR_LMSG_OP] inside {`KMR_LOP_SNP_SHARED,
                                                            `KMR_LOP_SNP_UNIQUE, `KMR_LOP_SNP_INV});
  a_rsp_op :
  assert property (@(posedge clk) disable iff (rst)
      m_ln_rsp_valid |-> m_ln_rsp_msg[`KMR_LMSG_OP] == `KMR_LOP_WB_GO);
  a_dat_op :
  assert property (@(posedge clk) disable iff (rst)
      m_ln_dat_valid |-> m_ln_dat_hdr[`KMR_LDAT_OP] == `KMR_LOP_DATA &&
      (m_ln_dat_hdr[`KMR_LDAT_ERR] ? m_ln_dat_hdr[`KMR_LDAT_STATE] == `KMR_LST_I
      && m_ln_dat_hdr[`KMR_LDAT_POISON] && m_ln_dat_beat == '0
      : m_ln_dat_hdr[`KMR_LDAT_STATE] inside {`KMR_LST_S, `KMR_LST_O}));

endmodule

// The checks on nets inside kmr_home are bound to the submodules that drive them, because kmr_home
// is a hierarchical block of the system builds and Verilator binds its checker to the port-only
// wrapper as well.
module kmr_home_issue_chk (
    input logic clk,
    input logic rst,
    input logic m_update_valid
);

  a_quiet_after_reset :
  assert property (@(posedge clk) $fell(rst) |-> !m_update_valid);

endmodule

module kmr_home_data_chk (
    input logic clk,
    input logic rst,
    input logic [2:0] m_err_overflow
);

  // data queues never overflow, their room is checked before a read is issued
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) m_err_overflow == 3'b000);

endmodule

bind kmr_home kmr_home_chk u_kmr_home_chk (
    .clk(clk),
    .rst(rst),
    .home_open(m_home_open),
    .s_ln_req_valid(s_ln_req_valid),
    .s_ln_req_ready(s_ln_req_ready),
    .s_ln_rsp_ready(s_ln_rsp_ready),
    .s_ln_dat_ready(s_ln_dat_ready),
    .m_ln_snp_valid(m_ln_snp_valid),
    .m_ln_snp_ready(m_ln_snp_ready),
    .m_ln_snp_link(m_ln_snp_link),
    .m_ln_snp_msg(m_ln_snp_msg),
    .m_ln_rsp_valid(m_ln_rsp_valid),
    .m_ln_rsp_ready(m_ln_rsp_ready),
    .m_ln_rsp_link(m_ln_rsp_link),
    .m_ln_rsp_msg(m_ln_rsp_msg),
    .m_ln_dat_valid(m_ln_dat_valid),
    .m_ln_dat_ready(m_ln_dat_ready),
    .m_ln_dat_link(m_ln_dat_link),
    .m_ln_dat_hdr(m_ln_dat_hdr),
    .m_ln_dat_beat(m_ln_dat_beat),
    .m_mem_rd_valid(m_mem_rd_valid),
    .m_mem_rd_ready(m_mem_rd_ready),
    .m_mem_rd_tag(m_mem_rd_tag),
    .m_mem_rd_line(m_mem_rd_line),
    .m_mem_wr_valid(m_mem_wr_valid),
    .m_mem_wr_ready(m_mem_wr_ready),
    .m_mem_wr_tag(m_mem_wr_tag),
    .m_mem_wr_line(m_mem_wr_line),
    .m_mem_wr_data(m_mem_wr_data),
    .m_mem_wr_poison(m_mem_wr_poison)
);

bind kmr_home_issue kmr_home_issue_chk u_kmr_home_issue_chk (
    .clk(clk),
    .rst(rst),
    .m_update_valid(m_update_valid)
);

bind kmr_home_data kmr_home_data_chk u_kmr_home_data_chk (
    .clk(clk),
    .rst(rst),
    .m_err_overflow(m_err_overflow)
);
