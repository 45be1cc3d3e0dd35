`include "kmr_defs.vh"

module kmr_link_txarb (
    input clk,
    input rst,

    input s_credit_valid,
    input [7:0] s_credit_req,
    input [7:0] s_credit_snp,
    input [7:0] s_credit_rsp,
    input [7:0] s_credit_dat,

    input [`KMR_LMSG_W-1:0] s_req_head,
    input [`KMR_LMSG_W-1:0] s_req_second,
    input s_req_has_one,
    input s_req_has_two,
    output [1:0] m_req_pop,

    input [`KMR_LMSG_W-1:0] s_snp_head,
    input [`KMR_LMSG_W-1:0] s_snp_second,
    input s_snp_has_one,
    input s_snp_has_two,
    output [1:0] m_snp_pop,

    input [`KMR_LMSG_W-1:0] s_rsp_head,
    input [`KMR_LMSG_W-1:0] s_rsp_second,
    input s_rsp_has_one,
    input s_rsp_has_two,
    output [1:0] m_rsp_pop,

    input [`KMR_LDAT_HDR_W+`KMR_BEAT_W-1:0] s_dat_head,
    input s_dat_has_one,
    output m_dat_pop,

    output m_available,
    input  s_go,

    output [`KMR_FLIT_TYPE_W-1:0] m_type,
    output [`KMR_FLIT_PAYLOAD] m_payload
);

  localparam DAT_W = `KMR_LDAT_HDR_W + `KMR_BEAT_W;
  localparam PAYLOAD_W = `KMR_FLIT_CRC_DATA_W - 2 * `KMR_SEQ_W - 4 * 8 - `KMR_FLIT_TYPE_W;
  localparam MSG_W = `KMR_LMSG_W;
  localparam SLOT_W = `KMR_SLOT_W;
  localparam SLOTS = `KMR_CTRL_SLOTS;
  localparam CANDIDATES = 6;
  localparam SEL_W = SLOTS * CANDIDATES;
  localparam SLOT_PAD_W = SLOT_W - 1 - MSG_W;
  localparam CTRL_PAD_W = PAYLOAD_W - SLOTS * SLOT_W;
  localparam DATA_PAD_W = PAYLOAD_W - 2 * SLOT_W - DAT_W;

  // message channels by their vc code, REQ 0, SNP 1, RSP 2, with SNP ranked above RSP above REQ
  localparam REQ = 0;
  localparam SNP = 1;
  localparam RSP = 2;

  // ahead_reg[3*u+v] is set when channel u fills its slots before channel v
  localparam [8:0] START_ORDER = (9'd1 << (3 * SNP + RSP)) | (9'd1 << (3 * SNP + REQ))
      | (9'd1 << (3 * RSP + REQ));

  function [1:0] rank_of;
    input integer code;
    begin
      rank_of = code == SNP ? 2'd2 : code == RSP ? 2'd1 : 2'd0;
    end
  endfunction

  // channels that waited through a flit go first, then by rank
  function [8:0] order_of;
    input [2:0] owed;
    integer u;
    integer v;
    begin
      order_of = 9'd0;
      for (u = 0; u < 3; u = u + 1) begin
        for (v = 0; v < 3; v = v + 1) begin
          if (u != v) begin
            order_of[3*u+v] = (owed[u] & ~owed[v]) |
                ((owed[u] == owed[v]) & (rank_of(u) > rank_of(v)));
          end
        end
      end
    end
  endfunction

  reg [8:0] ahead_reg;
  reg [CANDIDATES*MSG_W-1:0] candidate_reg;
  reg [DAT_W-1:0] dat_reg;
  reg [SEL_W-1:0] select_reg;
  reg data_reg;

  wire [3:0] credit_one;
  wire [2:0] credit_two;
  wire [2:0] has_one;
  wire [2:0] has_two;
  wire dat_has;
  wire [2:0] take_one;
  wire [2:0] take_two;
  wire [SEL_W-1:0] select_next;
  wire [2:0] owed_next;
  wire [3:0] go_one;
  wire [3:0] go_two;

  assign has_one = {s_rsp_has_one, s_snp_has_one, s_req_has_one} & credit_one[2:0];
  assign has_two = {s_rsp_has_two, s_snp_has_two, s_req_has_two} & credit_two;
  assign dat_has = s_dat_has_one & credit_one[3];
  assign m_available = dat_has | (|has_one);

  // A data flit has two slots and a control flit five, and no channel takes more than two. Each
  // channel's share follows in closed form from the messages of the channels ahead of it, so no
  // channel waits for the count of another.
  genvar channel;
  genvar slot;
  generate
    for (channel = 0; channel < 3; channel = channel + 1) begin : g_take
      localparam U = (channel + 1) % 3;
      localparam W = (channel + 2) % 3;
      wire u_ahead;
      wire w_ahead;
      wire used_one;
      wire used_two;
      wire ctrl_cut;
      wire [2:0] u_share;
      wire [2:0] w_share;
      wire [4:0] start;

      assign u_ahead = ahead_reg[3*U+channel];
      assign w_ahead = ahead_reg[3*W+channel];
      assign used_one = (u_ahead & has_one[U]) | (w_ahead & has_one[W]);
      assign used_two = (u_ahead & has_two[U]) | (w_ahead & has_two[W])
          | (u_ahead & w_ahead & has_one[U] & has_one[W]);
      assign ctrl_cut = u_ahead & w_ahead & has_two[U] & has_two[W];

      assign take_one[channel] = has_one[channel] & ~(dat_has & used_two);
      assign take_two[channel] = has_two[channel] & (dat_has ? ~used_one : ~ctrl_cut);

      // first slot of this channel, one-hot, from the one-hot shares of the two others
      assign u_share = {
        u_ahead & take_two[U], u_ahead & take_one[U] & ~take_two[U], ~u_ahead | ~take_one[U]
      };
      assign w_share = {
        w_ahead & take_two[W], w_ahead & take_one[W] & ~take_two[W], ~w_ahead | ~take_one[W]
      };
      assign start[0] = u_share[0] & w_share[0];
      assign start[1] = (u_share[1] & w_share[0]) | (u_share[0] & w_share[1]);
      assign start[2] = (u_share[2] & w_share[0]) | (u_share[1] & w_share[1]) | (u_share[0] & w_share[2]);
      assign start[3] = (u_share[2] & w_share[1]) | (u_share[1] & w_share[2]);
      assign start[4] = u_share[2] & w_share[2];

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_select
        assign select_next[slot*CANDIDATES+2*channel] = take_one[channel] & start[slot];
        if (slot == 0) begin : g_first
          assign select_next[slot*CANDIDATES+2*channel+1] = 1'b0;
        end else begin : g_later
          assign select_next[slot*CANDIDATES+2*channel+1] = take_two[channel] & start[slot-1];
        end
      end
    end
  endgenerate

  // queue pops
  assign m_req_pop = s_go ? {take_two[REQ], take_one[REQ] & ~take_two[REQ]} : 2'd0;
  assign m_snp_pop = s_go ? {take_two[SNP], take_one[SNP] & ~take_two[SNP]} : 2'd0;
  assign m_rsp_pop = s_go ? {take_two[RSP], take_one[RSP] & ~take_two[RSP]} : 2'd0;
  assign m_dat_pop = s_go & dat_has;

  // fairness
  assign owed_next = has_one & ~take_one;

  always @(posedge clk) begin
    if (rst) begin
      ahead_reg <= START_ORDER;
    end else if (s_go) begin
      ahead_reg <= order_of(owed_next);
    end
  end

  assign go_one = {m_dat_pop, {3{s_go}} & take_one & ~take_two};
  assign go_two = {1'b0, {3{s_go}} & take_two};

  // Credits left per channel. The partner's cumulative count becomes a return count one cycle
  // ahead, and the returns and the messages sent in a cycle reach the count in the next one. The
  // flags for the next cycle leave out the returns still on their way, so they only compare the
  // registered count with small constants, and the late send count picks among those results.
  genvar vc;
  generate
    for (vc = 0; vc < 4; vc = vc + 1) begin : g_credit
      reg [7:0] limit_reg;
      reg [7:0] returned_reg;
      reg [7:0] left_reg;
      reg [2:0] sent_reg;
      reg one_reg;
      wire [7:0] advertised;
      wire [2:0] sent_now;
      wire [4:0] spent;
      wire [6:1] at_least;

      if (vc == 0) begin : g_req
        assign advertised = s_credit_req;
      end else if (vc == 1) begin : g_snp
        assign advertised = s_credit_snp;
      end else if (vc == 2) begin : g_rsp
        assign advertised = s_credit_rsp;
      end else begin : g_dat
        assign advertised = s_credit_dat;
      end

      // sent_reg and sent_now are one-hot counts of zero, one or two messages
      assign sent_now = {go_two[vc], go_one[vc], ~go_one[vc] & ~go_two[vc]};
      assign spent[0] = sent_reg[0] & sent_now[0];
      assign spent[1] = (sent_reg[1] & sent_now[0]) | (sent_reg[0] & sent_now[1]);
      assign spent[2] = (sent_reg[2] & sent_now[0]) | (sent_reg[1] & sent_now[1])
          | (sent_reg[0] & sent_now[2]);
      assign spent[3] = (sent_reg[2] & sent_now[1]) | (sent_reg[1] & sent_now[2]);
      assign spent[4] = sent_reg[2] & sent_now[2];

      assign at_least[1] = left_reg >= 8'd1;
      assign at_least[2] = left_reg >= 8'd2;
      assign at_least[3] = left_reg >= 8'd3;
      assign at_least[4] = left_reg >= 8'd4;
      assign at_least[5] = left_reg >= 8'd5;
      assign at_least[6] = left_reg >= 8'd6;

      always @(posedge clk) begin
        if (rst) begin
          limit_reg <= 8'd0;
          returned_reg <= 8'd0;
          left_reg <= 8'd0;
          sent_reg <= 3'b001;
          one_reg <= 1'b0;
        end else begin
          if (s_credit_valid) begin
            limit_reg <= advertised;
          end
          returned_reg <= s_credit_valid ? advertised - limit_reg : 8'd0;
          left_reg <= left_reg + returned_reg - {6'd0, sent_reg[2], sent_reg[1]};
          sent_reg <= sent_now;
          one_reg <= |(spent & at_least[5:1]);
        end
      end

      assign credit_one[vc] = one_reg;

      // the DAT channel sends one beat at most, so it needs no second flag
      if (vc < 3) begin : g_pair
        reg two_reg;

        always @(posedge clk) begin
          if (rst) begin
            two_reg <= 1'b0;
          end else begin
            two_reg <= |(spent & at_least[6:2]);
          end
        end

        assign credit_two[vc] = two_reg;
      end else begin : g_single
        wire unused_at_least;
        assign unused_at_least = at_least[6];
      end
    end
  endgenerate

  // candidates for the packing stage
  always @(posedge clk) begin
    candidate_reg <= {s_rsp_second, s_rsp_head, s_snp_second, s_snp_head, s_req_second, s_req_head};
    dat_reg <= s_dat_head;
    select_reg <= select_next;
    data_reg <= dat_has;
  end

  // packing, one cycle after the decision
  wire [SLOTS*SLOT_W-1:0] slots;

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire [CANDIDATES-1:0] select;
      reg [MSG_W-1:0] message;
      integer candidate;

      assign select = select_reg[slot*CANDIDATES+:CANDIDATES];

      always @* begin
        message = {MSG_W{1'b0}};
        for (candidate = 0; candidate < CANDIDATES; candidate = candidate + 1) begin
          message = message | (candidate_reg[candidate*MSG_W+:MSG_W] & {MSG_W{select[candidate]}});
        end
      end

      assign slots[slot*SLOT_W+:SLOT_W] = {|select, {SLOT_PAD_W{1'b0}}, message};
    end
  endgenerate

  assign m_type = data_reg ? `KMR_FLIT_DATA : `KMR_FLIT_CTRL;
  assign m_payload = data_reg ? {{DATA_PAD_W{1'b0}}, dat_reg, slots[2*SLOT_W-1:0]}
      : {{CTRL_PAD_W{1'b0}}, slots};

endmodule
