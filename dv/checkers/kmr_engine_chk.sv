`include "kmr_defs.vh"

module kmr_engine_chk (
    input logic clk,
    input logic rst,
    input logic m_init_done,
    input logic [3:0] m_cl_snp_valid,
    input logic [3:0] m_cl_snp_ready,
    input logic [4*64-1:0] m_cl_snp_msg,
    input logic [3:0] m_cl_rsp_valid,
    input logic [3:0] m_cl_rsp_ready,
    input logic [4*14-1:0] m_cl_rsp_msg,
    input logic [3:0] m_cl_dat_valid,
    input logic [3:0] m_cl_dat_ready,
    input logic [4*270-1:0] m_cl_dat_msg,
    input logic [3:0] s_cl_req_valid,
    input logic [3:0] s_cl_req_ready,
    input logic m_esc_valid,
    input logic m_esc_ready,
    input logic [5:0] m_esc_index,
    input logic [39:0] m_esc_line,
    input logic m_ack_valid,
    input logic m_ack_ready,
    input logic [5:0] m_ack_index,
    input logic m_wb_valid,
    input logic m_wb_ready,
    input logic m_wb_beat,
    input logic [39:0] m_wb_line,
    input logic s_wb_room,
    input logic m_evict_valid,
    input logic m_evict_ready,
    input logic [39:0] m_evict_line,
    input logic m_ln_rsp_valid,
    input logic m_ln_rsp_ready,
    input logic [63:0] m_ln_rsp_msg,
    input logic m_ln_dat_valid,
    input logic m_ln_dat_ready,
    input logic [25:0] m_ln_dat_hdr,
    input logic m_wbsnp_valid,
    input logic m_wbsnp_ready,
    input logic [4:0] m_wbsnp_index,
    input logic [31:0] contain_core_mask,
    input logic m_timeout_valid,
    input logic m_timeout_ready,
    input logic m_lost_valid,
    input logic m_lost_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // streams hold their fields while stalled
  genvar port;
  generate
    for (port = 0; port < 4; port++) begin : g_port
      // a waiting snoop is withdrawn only when its core has been contained
      a_snp_stable :
      assert property (m_cl_snp_valid[port] && !m_cl_snp_ready[port]
          |=> $stable(m_cl_snp_msg[port*64+:64])
          && (m_cl_snp_valid[port] || contain_core_mask[port*8+m_cl_snp_msg[port*64+60-:3]]));
      a_rsp_stable :
      assert property (m_cl_rsp_valid[port] && !m_cl_rsp_ready[port]
          |=> m_cl_rsp_valid[port] && $stable(m_cl_rsp_msg[port*14+:14]));
      a_dat_stable :
      assert property (m_cl_dat_valid[port] && !m_cl_dat_ready[port]
          |=> m_cl_dat_valid[port] && $stable(m_cl_dat_msg[port*270+:270]));
      a_no_request_before_init :
      assert property (!m_init_done |-> !s_cl_req_ready[port]);
      a_snoop_own_slice :
      assert property (m_cl_snp_valid[port] |-> m_cl_snp_msg[port*64+40+:7] < 7'(`KMR_LTT_ENTRIES));
      a_no_snoop_to_contained :
      assert property (m_cl_snp_valid[port] |-> !contain_core_mask[port*8+m_cl_snp_msg[port*64+60-:3]]);
    end
  endgenerate

  // reports are held until taken
  a_timeout_held :
  assert property (m_timeout_valid && !m_timeout_ready |=> m_timeout_valid);
  a_lost_held :
  assert property (m_lost_valid && !m_lost_ready |=> m_lost_valid);

  a_esc_stable :
  assert property (m_esc_valid && !m_esc_ready |=> m_esc_valid && $stable({m_esc_index, m_esc_line}));
  a_ack_stable :
  assert property (m_ack_valid && !m_ack_ready |=> m_ack_valid && $stable(m_ack_index));
  a_evict_stable :
  assert property (m_evict_valid && !m_evict_ready |=> m_evict_valid && $stable(m_evict_line));
  a_ln_rsp_stable :
  assert property (m_ln_rsp_valid && !m_ln_rsp_ready |=> m_ln_rsp_valid && $stable(m_ln_rsp_msg));
  a_ln_dat_stable :
  assert property (m_ln_dat_valid && !m_ln_dat_ready |=> m_ln_dat_valid && $stable(m_ln_dat_hdr));
  a_wbsnp_stable :
  assert property (m_wbsnp_valid && !m_wbsnp_ready |=> m_wbsnp_valid && $stable(m_wbsnp_index));
  a_wb_stable :
  assert property (m_wb_valid && !m_wb_ready |=> m_wb_valid && $stable({m_wb_beat, m_wb_line}));

  // a line is offered to the writeback buffer only while it has a free entry
  a_wb_offered_with_room :
  assert property (m_wb_valid && !m_wb_beat |-> s_wb_room);

  // the two beats of a writeback leave back to back and in order
  a_wb_back_to_back :
  assert property (m_wb_valid && m_wb_ready && !m_wb_beat
      |=> m_wb_valid && m_wb_beat && $stable(m_wb_line));
  a_wb_beat1_follows :
  assert property (m_wb_valid && m_wb_beat |-> $past(m_wb_valid && !m_wb_beat || m_wb_valid && m_wb_beat && !m_wb_ready));

  // the two beats of a SnpRespData leave back to back on the DAT stream
  logic dat_open;
  logic [15:0] dat_open_tags;

  always_ff @(posedge clk) begin
    if (rst) dat_open <= 1'b0;
    else if (m_ln_dat_valid && m_ln_dat_ready) dat_open <= !m_ln_dat_hdr[24];
    if (m_ln_dat_valid && m_ln_dat_ready) dat_open_tags <= m_ln_dat_hdr[15:0];
  end

  a_ln_dat_beat1_next :
  assert property (m_ln_dat_valid && m_ln_dat_ready && dat_open
      |-> m_ln_dat_hdr[24] && m_ln_dat_hdr[15:0] == dat_open_tags);
  a_ln_dat_beat0_first :
  assert property (m_ln_dat_valid && m_ln_dat_ready && !dat_open |-> !m_ln_dat_hdr[24]);

endmodule

bind kmr_engine kmr_engine_chk u_kmr_engine_chk (.*);
