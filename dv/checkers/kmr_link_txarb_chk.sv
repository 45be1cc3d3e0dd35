`include "kmr_defs.vh"

module kmr_link_txarb_chk (
    input logic clk,
    input logic rst,
    input logic s_credit_valid,
    input logic [7:0] s_credit_req,
    input logic [7:0] s_credit_snp,
    input logic [7:0] s_credit_rsp,
    input logic [7:0] s_credit_dat,
    input logic [`KMR_LMSG_W-1:0] s_req_head,
    input logic [`KMR_LMSG_W-1:0] s_req_second,
    input logic s_req_has_one,
    input logic s_req_has_two,
    input logic [1:0] m_req_pop,
    input logic [`KMR_LMSG_W-1:0] s_snp_head,
    input logic [`KMR_LMSG_W-1:0] s_snp_second,
    input logic s_snp_has_one,
    input logic s_snp_has_two,
    input logic [1:0] m_snp_pop,
    input logic [`KMR_LMSG_W-1:0] s_rsp_head,
    input logic [`KMR_LMSG_W-1:0] s_rsp_second,
    input logic s_rsp_has_one,
    input logic s_rsp_has_two,
    input logic [1:0] m_rsp_pop,
    input logic [`KMR_LDAT_HDR_W+`KMR_BEAT_W-1:0] s_dat_head,
    input logic s_dat_has_one,
    input logic m_dat_pop,
    input logic m_available,
    input logic s_go,
    input logic [`KMR_FLIT_TYPE_W-1:0] m_type,
    input logic [`KMR_FLIT_PAYLOAD] m_payload,
    input logic [3:0] credit_one,
    input logic [7:0] req_left,
    input logic [7:0] snp_left,
    input logic [7:0] rsp_left,
    input logic [7:0] dat_left
);

  localparam int MSG_W = `KMR_LMSG_W;
  localparam int SLOT_W = `KMR_SLOT_W;
  localparam int SLOTS = `KMR_CTRL_SLOTS;
  localparam int ITEM_W = `KMR_LDAT_HDR_W + `KMR_BEAT_W;
  localparam int PAYLOAD_W = $bits(m_payload);
  localparam int REQ = 0;
  localparam int SNP = 1;
  localparam int RSP = 2;

  function automatic int rank_of(input int channel);
    return channel == SNP ? 2 : channel == RSP ? 1 : 0;
  endfunction

  // partner counts and messages sent per channel, REQ, SNP, RSP, DAT
  logic [7:0] limit[4];
  logic [7:0] sent[4];

  // the flit decided in the last cycle, with the channels owed a slot
  logic packed_valid;
  logic [PAYLOAD_W-1:0] packed_payload;
  logic packed_data;
  logic [2:0] owed;

  always_ff @(posedge clk) begin
    logic [1:0] pops[3];
    logic [MSG_W-1:0] heads[3][2];
    logic [2:0] has_one;
    int order[3];
    int slot;
    int first;
    int second;
    logic [PAYLOAD_W-1:0] payload;

    pops = '{m_req_pop, m_snp_pop, m_rsp_pop};
    heads = '{
        '{s_req_head, s_req_second},
        '{s_snp_head, s_snp_second},
        '{s_rsp_head, s_rsp_second}
    };
    has_one = {s_rsp_has_one, s_snp_has_one, s_req_has_one} & credit_one[2:0];
    if (rst) begin
      for (int vc = 0; vc < 4; vc++) begin
        limit[vc] <= '0;
        sent[vc]  <= '0;
      end
      packed_valid <= 1'b0;
      owed <= '0;
    end else begin
      if (s_credit_valid) begin
        limit[0] <= s_credit_req;
        limit[1] <= s_credit_snp;
        limit[2] <= s_credit_rsp;
        limit[3] <= s_credit_dat;
      end
      for (int channel = 0; channel < 3; channel++)
      sent[channel] <= sent[channel] + 8'(pops[channel]);
      sent[3] <= sent[3] + 8'(m_dat_pop);

      // channels owed first, then SNP, RSP, REQ
      order = '{SNP, RSP, REQ};
      for (int pass = 0; pass < 2; pass++) begin
        for (int index = 0; index < 2; index++) begin
          first  = order[index];
          second = order[index+1];
          if ((owed[second] && !owed[first]) || (owed[second] == owed[first] && rank_of(
                  second
              ) > rank_of(
                  first
              ))) begin
            order[index]   = second;
            order[index+1] = first;
          end
        end
      end

      packed_valid <= s_go;
      packed_data  <= m_dat_pop;
      if (s_go) begin
        payload = '0;
        slot = 0;
        for (int index = 0; index < 3; index++) begin
          for (int message = 0; message < int'(pops[order[index]]); message++) begin
            payload[slot*SLOT_W+:SLOT_W] = {1'b1, 7'd0, heads[order[index]][message]};
            slot++;
          end
        end
        if (m_dat_pop) payload[2*SLOT_W+:ITEM_W] = s_dat_head;
        packed_payload <= payload;
        owed <= has_one & {m_rsp_pop == 2'd0, m_snp_pop == 2'd0, m_req_pop == 2'd0};
      end
    end
  end

  function automatic int slots_used(input logic [1:0] req, input logic [1:0] snp,
                                    input logic [1:0] rsp);
    return int'(req) + int'(snp) + int'(rsp);
  endfunction

  // pops only on a new flit and only of what the queues hold
  a_pop_on_go :
  assert property (@(posedge clk) disable iff (rst)
      !s_go |-> m_req_pop == 0 && m_snp_pop == 0 && m_rsp_pop == 0 && !m_dat_pop);
  a_req_pop :
  assert property (@(posedge clk) disable iff (rst)
      m_req_pop != 2'd3 && (m_req_pop != 2'd2 || s_req_has_two) && (m_req_pop != 2'd1 || s_req_has_one));
  a_snp_pop :
  assert property (@(posedge clk) disable iff (rst)
      m_snp_pop != 2'd3 && (m_snp_pop != 2'd2 || s_snp_has_two) && (m_snp_pop != 2'd1 || s_snp_has_one));
  a_rsp_pop :
  assert property (@(posedge clk) disable iff (rst)
      m_rsp_pop != 2'd3 && (m_rsp_pop != 2'd2 || s_rsp_has_two) && (m_rsp_pop != 2'd1 || s_rsp_has_one));
  a_dat_pop :
  assert property (@(posedge clk) disable iff (rst) m_dat_pop |-> s_dat_has_one);
  a_go_fills :
  assert property (@(posedge clk) disable iff (rst)
      s_go |-> m_available && (m_dat_pop || slots_used(
      m_req_pop, m_snp_pop, m_rsp_pop
  ) != 0));
  a_slot_budget :
  assert property (@(posedge clk) disable iff (rst) slots_used(
      m_req_pop, m_snp_pop, m_rsp_pop
  ) <= (m_dat_pop ? `KMR_DATA_SLOTS : SLOTS));

  // never more messages than the partner's latest count allows
  a_req_credit :
  assert property (@(posedge clk) disable iff (rst) (8'(limit[0] - sent[0] - 8'(m_req_pop)) & 8'h80) == 8'h00);
  a_snp_credit :
  assert property (@(posedge clk) disable iff (rst) (8'(limit[1] - sent[1] - 8'(m_snp_pop)) & 8'h80) == 8'h00);
  a_rsp_credit :
  assert property (@(posedge clk) disable iff (rst) (8'(limit[2] - sent[2] - 8'(m_rsp_pop)) & 8'h80) == 8'h00);
  a_dat_credit :
  assert property (@(posedge clk) disable iff (rst) (8'(limit[3] - sent[3] - 8'(m_dat_pop)) & 8'h80) == 8'h00);

  // credits left never exceed the partner's buffer
  a_left_limit :
  assert property (@(posedge clk) disable iff (rst)
      req_left <= 8'(`KMR_LINK_REQ_CREDITS) && snp_left <= 8'(`KMR_LINK_SNP_CREDITS)
      && rsp_left <= 8'(`KMR_LINK_RSP_CREDITS) && dat_left <= 8'(`KMR_LINK_DAT_CREDITS));

  // the flit holds the popped messages from slot 0, channel by channel in order
  a_flit_type :
  assert property (@(posedge clk) disable iff (rst)
      packed_valid |-> m_type == (packed_data ? `KMR_FLIT_DATA : `KMR_FLIT_CTRL));
  a_flit_payload :
  assert property (@(posedge clk) disable iff (rst) packed_valid |-> m_payload == packed_payload);

  c_data_with_two :
  cover property (@(posedge clk) disable iff (rst) s_go && m_dat_pop && slots_used(
      m_req_pop, m_snp_pop, m_rsp_pop
  ) == 2);
  c_ctrl_full :
  cover property (@(posedge clk) disable iff (rst) s_go && slots_used(
      m_req_pop, m_snp_pop, m_rsp_pop
  ) == SLOTS);
  c_owed_first :
  cover property (@(posedge clk) disable iff (rst) s_go && owed != 0);
  c_three_channels :
  cover property (@(posedge clk) disable iff (rst)
      s_go && m_req_pop != 0 && m_snp_pop != 0 && m_rsp_pop != 0);
  c_credit_stall :
  cover property (@(posedge clk) disable iff (rst) s_req_has_one && !credit_one[0]);

endmodule

bind kmr_link_txarb kmr_link_txarb_chk u_kmr_link_txarb_chk (
    .clk(clk),
    .rst(rst),
    .s_credit_valid(s_credit_valid),
    .s_credit_req(s_credit_req),
    .s_credit_snp(s_credit_snp),
    .s_credit_rsp(s_credit_rsp),
    .s_credit_dat(s_credit_dat),
    .s_req_head(s_req_head),
    .s_req_second(s_req_second),
    .s_req_has_one(s_req_has_one),
    .s_req_has_two(s_req_has_two),
    .m_req_pop(m_req_pop),
    .s_snp_head(s_snp_head),
    .s_snp_second(s_snp_second),
    .s_snp_has_one(s_snp_has_one),
    .s_snp_has_two(s_snp_has_two),
    .m_snp_pop(m_snp_pop),
    .s_rsp_head(s_rsp_head),
    .s_rsp_second(s_rsp_second),
    .s_rsp_has_one(s_rsp_has_one),
    .s_rsp_has_two(s_rsp_has_two),
    .m_rsp_pop(m_rsp_pop),
    .s_dat_head(s_dat_head),
    .s_dat_has_one(s_dat_has_one),
    .m_dat_pop(m_dat_pop),
    .m_available(m_available),
    .s_go(s_go),
    .m_type(m_type),
    .m_payload(m_payload),
    .credit_one(credit_one),
    .req_left(g_credit[0].left_reg),
    .snp_left(g_credit[1].left_reg),
    .rsp_left(g_credit[2].left_reg),
    .dat_left(g_credit[3].left_reg)
);
