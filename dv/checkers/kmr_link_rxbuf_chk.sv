`include "kmr_defs.vh"

module kmr_link_rxbuf_chk #(
    parameter int REQ_CREDITS = `KMR_LINK_REQ_CREDITS,
    parameter int SNP_CREDITS = `KMR_LINK_SNP_CREDITS,
    parameter int RSP_CREDITS = `KMR_LINK_RSP_CREDITS,
    parameter int DAT_CREDITS = `KMR_LINK_DAT_CREDITS
) (
    input logic clk,
    input logic rst,
    input logic s_open,
    input logic s_data,
    input logic [`KMR_CTRL_SLOTS*`KMR_LMSG_W-1:0] s_messages,
    input logic [`KMR_LDAT_HDR_W+`KMR_BEAT_W-1:0] s_dat_item,
    input logic [`KMR_CTRL_SLOTS-1:0] s_req_write,
    input logic [`KMR_CTRL_SLOTS-1:0] s_snp_write,
    input logic [`KMR_CTRL_SLOTS-1:0] s_rsp_write,
    input logic m_req_valid,
    input logic m_req_ready,
    input logic [`KMR_LMSG_W-1:0] m_req_msg,
    input logic m_snp_valid,
    input logic m_snp_ready,
    input logic [`KMR_LMSG_W-1:0] m_snp_msg,
    input logic m_rsp_valid,
    input logic m_rsp_ready,
    input logic [`KMR_LMSG_W-1:0] m_rsp_msg,
    input logic m_dat_valid,
    input logic m_dat_ready,
    input logic [`KMR_LDAT_HDR_W-1:0] m_dat_hdr,
    input logic [`KMR_BEAT_W-1:0] m_dat_beat,
    input logic [`KMR_VCS*8-1:0] m_freed
);

  localparam int SLOTS = `KMR_CTRL_SLOTS;
  localparam int MSG_W = `KMR_LMSG_W;
  localparam int ITEM_W = `KMR_LDAT_HDR_W + `KMR_BEAT_W;

  // reference queues, slots in order, and the messages taken per channel
  logic [MSG_W-1:0] req_model[$];
  logic [MSG_W-1:0] snp_model[$];
  logic [MSG_W-1:0] rsp_model[$];
  logic [ITEM_W-1:0] dat_model[$];
  logic [7:0] req_taken;
  logic [7:0] snp_taken;
  logic [7:0] rsp_taken;
  logic [7:0] dat_taken;

  always_ff @(posedge clk) begin
    if (rst) begin
      req_model.delete();
      snp_model.delete();
      rsp_model.delete();
      dat_model.delete();
      req_taken <= '0;
      snp_taken <= '0;
      rsp_taken <= '0;
      dat_taken <= '0;
    end else begin
      if (m_req_valid && m_req_ready && req_model.size() != 0) void'(req_model.pop_front());
      if (m_snp_valid && m_snp_ready && snp_model.size() != 0) void'(snp_model.pop_front());
      if (m_rsp_valid && m_rsp_ready && rsp_model.size() != 0) void'(rsp_model.pop_front());
      if (m_dat_valid && m_dat_ready && dat_model.size() != 0) void'(dat_model.pop_front());
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (s_req_write[slot]) req_model.push_back(s_messages[slot*MSG_W+:MSG_W]);
        if (s_snp_write[slot]) snp_model.push_back(s_messages[slot*MSG_W+:MSG_W]);
        if (s_rsp_write[slot]) rsp_model.push_back(s_messages[slot*MSG_W+:MSG_W]);
      end
      if (s_data) dat_model.push_back(s_dat_item);
      req_taken <= req_taken + 8'(m_req_valid && m_req_ready);
      snp_taken <= snp_taken + 8'(m_snp_valid && m_snp_ready);
      rsp_taken <= rsp_taken + 8'(m_rsp_valid && m_rsp_ready);
      dat_taken <= dat_taken + 8'(m_dat_valid && m_dat_ready);
    end
  end

  // a down link delivers nothing
  a_silent_in_reset :
  assert property (@(posedge clk) rst |-> !m_req_valid && !m_snp_valid && !m_rsp_valid && !m_dat_valid);
  a_silent_when_down :
  assert property (@(posedge clk) disable iff (rst)
      !s_open |-> !m_req_valid && !m_snp_valid && !m_rsp_valid && !m_dat_valid);

  // the partner never sends past the credits it was given
  a_req_room :
  assert property (@(posedge clk) disable iff (rst) req_model.size() + $countones(
      s_req_write
  ) <= REQ_CREDITS + int'(m_req_valid && m_req_ready));
  a_snp_room :
  assert property (@(posedge clk) disable iff (rst) snp_model.size() + $countones(
      s_snp_write
  ) <= SNP_CREDITS + int'(m_snp_valid && m_snp_ready));
  a_rsp_room :
  assert property (@(posedge clk) disable iff (rst) rsp_model.size() + $countones(
      s_rsp_write
  ) <= RSP_CREDITS + int'(m_rsp_valid && m_rsp_ready));
  a_dat_room :
  assert property (@(posedge clk) disable iff (rst)
      dat_model.size() + int'(s_data) <= DAT_CREDITS + int'(m_dat_valid && m_dat_ready));

  // every message delivered once and in order within its channel
  a_req_order :
  assert property (@(posedge clk) disable iff (rst)
      m_req_valid |-> req_model.size() != 0 && m_req_msg == req_model[0]);
  a_snp_order :
  assert property (@(posedge clk) disable iff (rst)
      m_snp_valid |-> snp_model.size() != 0 && m_snp_msg == snp_model[0]);
  a_rsp_order :
  assert property (@(posedge clk) disable iff (rst)
      m_rsp_valid |-> rsp_model.size() != 0 && m_rsp_msg == rsp_model[0]);
  a_dat_order :
  assert property (@(posedge clk) disable iff (rst)
      m_dat_valid |-> dat_model.size() != 0 && {m_dat_beat, m_dat_hdr} == dat_model[0]);

  a_req_offered :
  assert property (@(posedge clk) disable iff (rst) req_model.size() != 0 && s_open |-> ##[0:2] (m_req_valid || !s_open));
  a_snp_offered :
  assert property (@(posedge clk) disable iff (rst) snp_model.size() != 0 && s_open |-> ##[0:2] (m_snp_valid || !s_open));
  a_rsp_offered :
  assert property (@(posedge clk) disable iff (rst) rsp_model.size() != 0 && s_open |-> ##[0:2] (m_rsp_valid || !s_open));
  a_dat_offered :
  assert property (@(posedge clk) disable iff (rst) dat_model.size() != 0 && s_open |-> ##[0:3] (m_dat_valid || !s_open));

  // held until taken
  a_req_held :
  assert property (@(posedge clk) disable iff (rst)
      m_req_valid && !m_req_ready |=> !s_open || (m_req_valid && $stable(
      m_req_msg
  )));
  a_snp_held :
  assert property (@(posedge clk) disable iff (rst)
      m_snp_valid && !m_snp_ready |=> !s_open || (m_snp_valid && $stable(
      m_snp_msg
  )));
  a_rsp_held :
  assert property (@(posedge clk) disable iff (rst)
      m_rsp_valid && !m_rsp_ready |=> !s_open || (m_rsp_valid && $stable(
      m_rsp_msg
  )));
  a_dat_held :
  assert property (@(posedge clk) disable iff (rst)
      m_dat_valid && !m_dat_ready |=> !s_open || (m_dat_valid && $stable(
      m_dat_hdr
  ) && $stable(
      m_dat_beat
  )));

  // credit counts are the buffer size plus the slots freed
  a_freed :
  assert property (@(posedge clk) disable iff (rst)
      m_freed[`KMR_VC_REQ*8+:8] == 8'(REQ_CREDITS + int'(req_taken))
      && m_freed[`KMR_VC_SNP*8+:8] == 8'(SNP_CREDITS + int'(snp_taken))
      && m_freed[`KMR_VC_RSP*8+:8] == 8'(RSP_CREDITS + int'(rsp_taken))
      && m_freed[`KMR_VC_DAT*8+:8] == 8'(DAT_CREDITS + int'(dat_taken)));

  c_req_full :
  cover property (@(posedge clk) disable iff (rst) req_model.size() == REQ_CREDITS);
  c_dat_full :
  cover property (@(posedge clk) disable iff (rst) dat_model.size() == DAT_CREDITS);
  c_five_in_one :
  cover property (@(posedge clk) disable iff (rst) $countones(
      s_req_write | s_snp_write | s_rsp_write
  ) == SLOTS);
  c_dat_stalled :
  cover property (@(posedge clk) disable iff (rst) m_dat_valid && !m_dat_ready);
  c_down_with_data :
  cover property (@(posedge clk) disable iff (rst) !s_open && dat_model.size() != 0);

endmodule

bind kmr_link_rxbuf kmr_link_rxbuf_chk #(
    .REQ_CREDITS(REQ_CREDITS),
    .SNP_CREDITS(SNP_CREDITS),
    .RSP_CREDITS(RSP_CREDITS),
    .DAT_CREDITS(DAT_CREDITS)
) u_kmr_link_rxbuf_chk (
    .clk(clk),
    .rst(rst),
    .s_open(s_open),
    .s_data(s_data),
    .s_messages(s_messages),
    .s_dat_item(s_dat_item),
    .s_req_write(s_req_write),
    .s_snp_write(s_snp_write),
    .s_rsp_write(s_rsp_write),
    .m_req_valid(m_req_valid),
    .m_req_ready(m_req_ready),
    .m_req_msg(m_req_msg),
    .m_snp_valid(m_snp_valid),
    .m_snp_ready(m_snp_ready),
    .m_snp_msg(m_snp_msg),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_rsp_msg(m_rsp_msg),
    .m_dat_valid(m_dat_valid),
    .m_dat_ready(m_dat_ready),
    .m_dat_hdr(m_dat_hdr),
    .m_dat_beat(m_dat_beat),
    .m_freed(m_freed)
);
