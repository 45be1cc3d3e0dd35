`include "kmr_defs.vh"

module kmr_link_switch_chk (
    input logic clk,
    input logic rst,
    input logic [`KMR_LINKS-1:0] down,
    input logic [`KMR_SLICES*`KMR_LINKS-1:0] s2l_req_valid,
    input logic [`KMR_SLICES*`KMR_LINKS-1:0] s2l_req_ready,
    input logic [`KMR_SLICES-1:0] l2s_req_valid,
    input logic [`KMR_SLICES-1:0] l2s_req_ready,
    input logic [`KMR_SLICES*`KMR_LINK_W-1:0] l2s_req_link,
    input logic [`KMR_SLICES*`KMR_LMSG_W-1:0] l2s_req_msg,
    input logic [`KMR_LINKS-1:0] m_link_req_valid,
    input logic [`KMR_LINKS-1:0] m_link_req_ready,
    input logic [`KMR_LINKS*`KMR_LMSG_W-1:0] m_link_req_msg,
    input logic [`KMR_LINKS-1:0] s_link_req_ready,
    input logic [`KMR_SLICES-1:0] s2l_snp_valid,
    input logic [`KMR_SLICES-1:0] s2l_snp_ready,
    input logic [`KMR_SLICES*`KMR_LINK_W-1:0] s2l_snp_link,
    input logic [`KMR_SLICES-1:0] l2s_snp_valid,
    input logic [`KMR_SLICES-1:0] l2s_snp_ready,
    input logic [`KMR_SLICES*`KMR_LINK_W-1:0] l2s_snp_link,
    input logic [`KMR_SLICES*`KMR_LMSG_W-1:0] l2s_snp_msg,
    input logic [`KMR_LINKS-1:0] m_link_snp_valid,
    input logic [`KMR_LINKS-1:0] m_link_snp_ready,
    input logic [`KMR_LINKS*`KMR_LMSG_W-1:0] m_link_snp_msg,
    input logic [`KMR_LINKS-1:0] s_link_snp_ready,
    input logic [`KMR_SLICES-1:0] s2l_rsp_valid,
    input logic [`KMR_SLICES-1:0] s2l_rsp_ready,
    input logic [`KMR_SLICES*`KMR_LINK_W-1:0] s2l_rsp_link,
    input logic [`KMR_SLICES-1:0] l2s_rsp_valid,
    input logic [`KMR_SLICES-1:0] l2s_rsp_ready,
    input logic [`KMR_SLICES*`KMR_LINK_W-1:0] l2s_rsp_link,
    input logic [`KMR_SLICES*`KMR_LMSG_W-1:0] l2s_rsp_msg,
    input logic [`KMR_LINKS-1:0] m_link_rsp_valid,
    input logic [`KMR_LINKS-1:0] m_link_rsp_ready,
    input logic [`KMR_LINKS*`KMR_LMSG_W-1:0] m_link_rsp_msg,
    input logic [`KMR_LINKS-1:0] s_link_rsp_ready,
    input logic [`KMR_SLICES-1:0] s2l_dat_valid,
    input logic [`KMR_SLICES-1:0] s2l_dat_ready,
    input logic [`KMR_SLICES*`KMR_LINK_W-1:0] s2l_dat_link,
    input logic [`KMR_SLICES*`KMR_LDAT_HDR_W-1:0] s2l_dat_hdr,
    input logic [`KMR_SLICES-1:0] l2s_dat_valid,
    input logic [`KMR_SLICES-1:0] l2s_dat_ready,
    input logic [`KMR_SLICES*`KMR_LINK_W-1:0] l2s_dat_link,
    input logic [`KMR_SLICES*`KMR_LDAT_HDR_W-1:0] l2s_dat_hdr,
    input logic [`KMR_SLICES*`KMR_BEAT_W-1:0] l2s_dat_beat,
    input logic [`KMR_LINKS-1:0] m_link_dat_valid,
    input logic [`KMR_LINKS-1:0] m_link_dat_ready,
    input logic [`KMR_LINKS*`KMR_LDAT_HDR_W-1:0] m_link_dat_hdr,
    input logic [`KMR_LINKS*`KMR_BEAT_W-1:0] m_link_dat_beat,
    input logic [`KMR_LINKS-1:0] s_link_dat_ready
);

  localparam int SLICES = `KMR_SLICES;
  localparam int LINKS = `KMR_LINKS;
  localparam int LINK_W = `KMR_LINK_W;
  localparam int MSG_W = `KMR_LMSG_W;
  localparam int HDR_W = `KMR_LDAT_HDR_W;
  localparam int BEAT_W = `KMR_BEAT_W;

  // sampled functions take port slices only, because Verilator samples a local net after the
  // clock edge's updates

  function automatic logic [1:0] slice_of_line(input logic [`KMR_LINE_W-1:0] line);
    return `KMR_SLICE_OF(line);
  endfunction

  // nothing is taken in reset
  a_closed_in_reset :
  assert property (@(posedge clk) rst |-> s2l_req_ready == '0 && s2l_snp_ready == '0
      && s2l_rsp_ready == '0 && s2l_dat_ready == '0 && s_link_req_ready == '0
      && s_link_snp_ready == '0 && s_link_rsp_ready == '0 && s_link_dat_ready == '0);

  genvar slice;
  genvar link;
  generate
    for (slice = 0; slice < SLICES; slice++) begin : g_slice
      logic [LINK_W-1:0] req_link;
      logic [LINK_W-1:0] snp_link;
      logic [LINK_W-1:0] rsp_link;
      logic [LINK_W-1:0] dat_link;
      logic [MSG_W-1:0] req_msg;
      logic [MSG_W-1:0] snp_msg;
      logic [MSG_W-1:0] rsp_msg;
      logic [HDR_W-1:0] dat_hdr;
      logic [HDR_W-1:0] tx_hdr;
      logic [LINK_W-1:0] tx_link;
      logic pair_open;
      logic [LINK_W-1:0] pair_link;
      logic tx_pair_open;
      logic [LINK_W-1:0] tx_pair_link;

      assign req_link = l2s_req_link[slice*LINK_W+:LINK_W];
      assign snp_link = l2s_snp_link[slice*LINK_W+:LINK_W];
      assign rsp_link = l2s_rsp_link[slice*LINK_W+:LINK_W];
      assign dat_link = l2s_dat_link[slice*LINK_W+:LINK_W];
      assign req_msg  = l2s_req_msg[slice*MSG_W+:MSG_W];
      assign snp_msg  = l2s_snp_msg[slice*MSG_W+:MSG_W];
      assign rsp_msg  = l2s_rsp_msg[slice*MSG_W+:MSG_W];
      assign dat_hdr  = l2s_dat_hdr[slice*HDR_W+:HDR_W];
      assign tx_hdr   = s2l_dat_hdr[slice*HDR_W+:HDR_W];
      assign tx_link  = s2l_dat_link[slice*LINK_W+:LINK_W];

      // the slices keep their own loopback link, which never reaches the switch
      a_snp_not_local :
      assert property (@(posedge clk) disable iff (rst)
          s2l_snp_valid[slice] |-> s2l_snp_link[slice*LINK_W+:LINK_W] != `KMR_LINK_LOCAL);
      a_rsp_not_local :
      assert property (@(posedge clk) disable iff (rst)
          s2l_rsp_valid[slice] |-> s2l_rsp_link[slice*LINK_W+:LINK_W] != `KMR_LINK_LOCAL);
      a_dat_not_local :
      assert property (@(posedge clk) disable iff (rst)
          s2l_dat_valid[slice] |-> tx_link != `KMR_LINK_LOCAL);

      // routing
      a_req_routed :
      assert property (@(posedge clk) disable iff (rst) l2s_req_valid[slice] |-> slice_of_line(
          req_msg[`KMR_LMSG_LINE]
      ) == slice);
      a_snp_routed :
      assert property (@(posedge clk) disable iff (rst) l2s_snp_valid[slice] |-> slice_of_line(
          snp_msg[`KMR_LMSG_LINE]
      ) == slice);
      a_rsp_routed :
      assert property (@(posedge clk) disable iff (rst)
          l2s_rsp_valid[slice] |-> rsp_msg[`KMR_LMSG_TAG] >> 6 == slice);
      a_dat_routed :
      assert property (@(posedge clk) disable iff (rst)
          l2s_dat_valid[slice] |-> dat_hdr[`KMR_LDAT_TAG] >> 6 == slice);

      // nothing from a link that the slices see down
      a_req_not_down :
      assert property (@(posedge clk) disable iff (rst) l2s_req_valid[slice] |-> !down[req_link]);
      a_snp_not_down :
      assert property (@(posedge clk) disable iff (rst) l2s_snp_valid[slice] |-> !down[snp_link]);
      a_rsp_not_down :
      assert property (@(posedge clk) disable iff (rst) l2s_rsp_valid[slice] |-> !down[rsp_link]);
      a_dat_not_down :
      assert property (@(posedge clk) disable iff (rst) l2s_dat_valid[slice] |-> !down[dat_link]);

      // held until taken, or withdrawn when its link goes down
      a_req_held :
      assert property (@(posedge clk) disable iff (rst)
          l2s_req_valid[slice] && !l2s_req_ready[slice] |=>
          (l2s_req_valid[slice] && $stable(
          l2s_req_msg[slice*MSG_W+:MSG_W]
      ) && $stable(
          l2s_req_link[slice*LINK_W+:LINK_W]
      )) || down[$past(
          l2s_req_link[slice*LINK_W+:LINK_W]
      )]);
      a_snp_held :
      assert property (@(posedge clk) disable iff (rst)
          l2s_snp_valid[slice] && !l2s_snp_ready[slice] |=>
          (l2s_snp_valid[slice] && $stable(
          l2s_snp_msg[slice*MSG_W+:MSG_W]
      ) && $stable(
          l2s_snp_link[slice*LINK_W+:LINK_W]
      )) || down[$past(
          l2s_snp_link[slice*LINK_W+:LINK_W]
      )]);
      a_rsp_held :
      assert property (@(posedge clk) disable iff (rst)
          l2s_rsp_valid[slice] && !l2s_rsp_ready[slice] |=>
          (l2s_rsp_valid[slice] && $stable(
          l2s_rsp_msg[slice*MSG_W+:MSG_W]
      ) && $stable(
          l2s_rsp_link[slice*LINK_W+:LINK_W]
      )) || down[$past(
          l2s_rsp_link[slice*LINK_W+:LINK_W]
      )]);
      a_dat_held :
      assert property (@(posedge clk) disable iff (rst)
          l2s_dat_valid[slice] && !l2s_dat_ready[slice] |=>
          (l2s_dat_valid[slice] && $stable(
          l2s_dat_hdr[slice*HDR_W+:HDR_W]
      ) && $stable(
          l2s_dat_beat[slice*BEAT_W+:BEAT_W]
      ) && $stable(
          l2s_dat_link[slice*LINK_W+:LINK_W]
      )) || down[$past(
          l2s_dat_link[slice*LINK_W+:LINK_W]
      )]);

      // a pair reaches the slice as two transfers in a row from one link
      always @(posedge clk) begin
        if (rst) begin
          pair_open <= 1'b0;
          tx_pair_open <= 1'b0;
        end else begin
          if (l2s_dat_valid[slice] && l2s_dat_ready[slice]) begin
            pair_open <= !dat_hdr[`KMR_LDAT_BEAT] && !dat_hdr[`KMR_LDAT_CANCEL];
            pair_link <= dat_link;
          end else if (pair_open && down[pair_link]) begin
            pair_open <= 1'b0;
          end
          if (s2l_dat_valid[slice] && s2l_dat_ready[slice]) begin
            tx_pair_open <= !tx_hdr[`KMR_LDAT_BEAT] && !tx_hdr[`KMR_LDAT_CANCEL];
            tx_pair_link <= tx_link;
          end
        end
      end

      a_pair_at_slice :
      assert property (@(posedge clk) disable iff (rst)
          pair_open && !down[pair_link] && l2s_dat_valid[slice] |->
          dat_hdr[`KMR_LDAT_BEAT] && dat_link == pair_link);

      // the slice side of the same rule, as an input check
      a_pair_from_slice :
      assert property (@(posedge clk) disable iff (rst)
          tx_pair_open && s2l_dat_valid[slice] |->
          tx_hdr[`KMR_LDAT_BEAT] && tx_link == tx_pair_link);
    end

    for (link = 0; link < LINKS; link++) begin : g_link
      logic [HDR_W-1:0] hdr;
      logic [1:0] source;
      logic pair_open;
      logic [1:0] pair_source;

      assign hdr = m_link_dat_hdr[link*HDR_W+:HDR_W];

      a_req_held :
      assert property (@(posedge clk) disable iff (rst)
          m_link_req_valid[link] && !m_link_req_ready[link] |=>
          m_link_req_valid[link] && $stable(
          m_link_req_msg[link*MSG_W+:MSG_W]
      ));
      a_snp_held :
      assert property (@(posedge clk) disable iff (rst)
          m_link_snp_valid[link] && !m_link_snp_ready[link] |=>
          m_link_snp_valid[link] && $stable(
          m_link_snp_msg[link*MSG_W+:MSG_W]
      ));
      a_rsp_held :
      assert property (@(posedge clk) disable iff (rst)
          m_link_rsp_valid[link] && !m_link_rsp_ready[link] |=>
          m_link_rsp_valid[link] && $stable(
          m_link_rsp_msg[link*MSG_W+:MSG_W]
      ));
      a_dat_held :
      assert property (@(posedge clk) disable iff (rst)
          m_link_dat_valid[link] && !m_link_dat_ready[link] |=>
          m_link_dat_valid[link] && $stable(
          m_link_dat_hdr[link*HDR_W+:HDR_W]
      ) && $stable(
          m_link_dat_beat[link*BEAT_W+:BEAT_W]
      ));

      // a pair leaves on the link as two transfers in a row, until the link is down and drops them
      always @(posedge clk) begin
        if (rst) begin
          pair_open <= 1'b0;
        end else if (m_link_dat_valid[link] && m_link_dat_ready[link]) begin
          pair_open <= !hdr[`KMR_LDAT_BEAT] && !hdr[`KMR_LDAT_CANCEL];
        end else if (down[link]) begin
          pair_open <= 1'b0;
        end
      end

      a_pair_on_link :
      assert property (@(posedge clk) disable iff (rst)
          pair_open && !down[link] && m_link_dat_valid[link] |-> hdr[`KMR_LDAT_BEAT]);
    end
  endgenerate

endmodule

bind kmr_link_switch kmr_link_switch_chk u_kmr_link_switch_chk (
    .clk(clk),
    .rst(rst),
    .down(l2s_link_down),
    .s2l_req_valid(s2l_req_valid),
    .s2l_req_ready(s2l_req_ready),
    .l2s_req_valid(l2s_req_valid),
    .l2s_req_ready(l2s_req_ready),
    .l2s_req_link(l2s_req_link),
    .l2s_req_msg(l2s_req_msg),
    .m_link_req_valid(m_link_req_valid),
    .m_link_req_ready(m_link_req_ready),
    .m_link_req_msg(m_link_req_msg),
    .s_link_req_ready(s_link_req_ready),
    .s2l_snp_valid(s2l_snp_valid),
    .s2l_snp_ready(s2l_snp_ready),
    .s2l_snp_link(s2l_snp_link),
    .l2s_snp_valid(l2s_snp_valid),
    .l2s_snp_ready(l2s_snp_ready),
    .l2s_snp_link(l2s_snp_link),
    .l2s_snp_msg(l2s_snp_msg),
    .m_link_snp_valid(m_link_snp_valid),
    .m_link_snp_ready(m_link_snp_ready),
    .m_link_snp_msg(m_link_snp_msg),
    .s_link_snp_ready(s_link_snp_ready),
    .s2l_rsp_valid(s2l_rsp_valid),
    .s2l_rsp_ready(s2l_rsp_ready),
    .s2l_rsp_link(s2l_rsp_link),
    .l2s_rsp_valid(l2s_rsp_valid),
    .l2s_rsp_ready(l2s_rsp_ready),
    .l2s_rsp_link(l2s_rsp_link),
    .l2s_rsp_msg(l2s_rsp_msg),
    .m_link_rsp_valid(m_link_rsp_valid),
    .m_link_rsp_ready(m_link_rsp_ready),
    .m_link_rsp_msg(m_link_rsp_msg),
    .s_link_rsp_ready(s_link_rsp_ready),
    .s2l_dat_valid(s2l_dat_valid),
    .s2l_dat_ready(s2l_dat_ready),
    .s2l_dat_link(s2l_dat_link),
    .s2l_dat_hdr(s2l_dat_hdr),
    .l2s_dat_valid(l2s_dat_valid),
    .l2s_dat_ready(l2s_dat_ready),
    .l2s_dat_link(l2s_dat_link),
    .l2s_dat_hdr(l2s_dat_hdr),
    .l2s_dat_beat(l2s_dat_beat),
    .m_link_dat_valid(m_link_dat_valid),
    .m_link_dat_ready(m_link_dat_ready),
    .m_link_dat_hdr(m_link_dat_hdr),
    .m_link_dat_beat(m_link_dat_beat),
    .s_link_dat_ready(s_link_dat_ready)
);
