`include "kmr_defs.vh"

module kmr_port_req_chk (
    input logic clk,
    input logic rst,
    input logic s_cl_req_valid,
    input logic [`KMR_SLICES-1:0] p2s_req_valid,
    input logic [`KMR_SLICES-1:0] p2s_req_ready,
    input logic [`KMR_SLICES*`KMR_CREQ_W-1:0] p2s_req_msg,
    input logic [(1<<`KMR_REQID_W)-1:0] queued_reg,
    input logic [(1<<`KMR_REQID_W)-1:0] held_reg,
    input logic [(1<<`KMR_REQID_W)-1:0] issued_reg,
    input logic [(1<<`KMR_REQID_W)*`KMR_SLICE_W-1:0] route_slice_reg,
    input logic [`KMR_SLICES-1:0] done_valid_reg,
    input logic [`KMR_SLICES*`KMR_REQID_W-1:0] done_id_reg,
    input logic [$clog2(`KMR_CL_REQ_CREDITS+1)-1:0] backlog_reg,
    input logic [(1<<`KMR_REQID_W)-1:0] done_held_reg,
    input logic credit_out_reg,
    input logic credit_seen_reg,
    input logic [$clog2(`KMR_CL_REQ_CREDITS+1)-1:0] cluster_credits_reg,
    input logic apply_fresh_reg,
    input logic apply_hold_reg,
    input logic apply_duplicate_reg,
    input logic [`KMR_SLICES*3-1:0] occupancy_reg,
    input logic [`KMR_SLICES-1:0] enqueue,
    input logic [`KMR_SLICES-1:0] queue_ready,
    input logic [`KMR_SLICES-1:0] out_push,
    input logic [`KMR_SLICES-1:0] out_ready
);

  localparam int SLICES = `KMR_SLICES;
  localparam int ID_W = `KMR_REQID_W;
  localparam int IDS = 1 << ID_W;
  localparam int REQ_W = `KMR_CREQ_W;
  localparam int CREDITS = `KMR_CL_REQ_CREDITS;

  function automatic int ones(input logic [IDS-1:0] bits);
    ones = 0;
    for (int id = 0; id < IDS; id++) ones += int'(bits[id]);
  endfunction

  // table state
  a_queued_not_issued :
  assert property (@(posedge clk) disable iff (rst) (queued_reg & issued_reg) == 0);
  a_queued_not_held :
  assert property (@(posedge clk) disable iff (rst) (queued_reg & held_reg) == 0);

  // buffers never refuse
  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) (enqueue & ~queue_ready) == 0);
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) (out_push & ~out_ready) == 0);

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_occupancy_limit :
    assert property (@(posedge clk) disable iff (rst) occupancy_reg[slice*3+:3] <= 3'd4);

    // a request goes to its own slice
    a_right_slice :
    assert property (@(posedge clk) disable iff (rst) p2s_req_valid[slice] |->
    `KMR_SLICE_OF(p2s_req_msg[slice*REQ_W+:`KMR_LINE_W])
    == 2'(slice));
  end

  // a taken request is issued to the slice that took it
  logic [SLICES-1:0] taken_reg;
  logic [SLICES*ID_W-1:0] taken_id_reg;

  always @(posedge clk) begin
    if (rst) begin
      taken_reg <= '0;
    end else begin
      taken_reg <= p2s_req_valid & p2s_req_ready;
      for (int slice = 0; slice < SLICES; slice++) begin
        taken_id_reg[slice*ID_W+:ID_W] <= p2s_req_msg[slice*REQ_W+`KMR_LINE_W+:ID_W];
        if (taken_reg[slice]) begin
          assert (issued_reg[taken_id_reg[slice*ID_W+:ID_W]]
                  && route_slice_reg[taken_id_reg[slice*ID_W+:ID_W]*`KMR_SLICE_W+:`KMR_SLICE_W] == 2'(slice))
          else
            $error(
                "kmr_port_req_chk: request %0d taken by slice %0d is not issued there",
                taken_id_reg[slice*ID_W+:ID_W],
                slice
            );
        end
      end
    end
  end

  // done only for an issued request, and once
  always @(posedge clk) begin
    if (!rst) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        if (done_valid_reg[slice]) begin
          assert (issued_reg[done_id_reg[slice*ID_W+:ID_W]])
          else
            $error(
                "kmr_port_req_chk: done from slice %0d for request %0d, which is not issued",
                slice,
                done_id_reg[slice*ID_W+:ID_W]
            );
          for (int other = 0; other < slice; other++) begin
            assert (!done_valid_reg[other] || done_id_reg[other*ID_W+:ID_W] != done_id_reg[slice*ID_W+:ID_W])
            else
              $error("kmr_port_req_chk: two dones for request %0d", done_id_reg[slice*ID_W+:ID_W]);
          end
        end
      end
    end
  end

  // every REQ credit is owed, on its way, held by the cluster, standing for a request in the table
  // or for a done that waits for its RSP down
  always @(posedge clk) begin
    if (!rst) begin
      automatic
      int
      total = int'(backlog_reg) + int'(credit_out_reg) + int'(credit_seen_reg)
          + int'(cluster_credits_reg) + int'(apply_fresh_reg) + int'(apply_hold_reg)
          + int'(apply_duplicate_reg) + ones(
          queued_reg
      ) + ones(
          held_reg
      ) + ones(
          issued_reg
      ) + ones(
          done_held_reg
      );
      assert (total == CREDITS)
      else $error("kmr_port_req_chk: %0d REQ credits accounted for, expected %0d", total, CREDITS);
    end
  end

endmodule

bind kmr_port_req kmr_port_req_chk u_kmr_port_req_chk (
    .clk(clk),
    .rst(rst),
    .s_cl_req_valid(s_cl_req_valid),
    .p2s_req_valid(p2s_req_valid),
    .p2s_req_ready(p2s_req_ready),
    .p2s_req_msg(p2s_req_msg),
    .queued_reg(queued_reg),
    .held_reg(held_reg),
    .issued_reg(issued_reg),
    .route_slice_reg(route_slice_reg),
    .done_valid_reg(done_valid_reg),
    .done_id_reg(done_id_reg),
    .backlog_reg(backlog_reg),
    .done_held_reg(done_held_reg),
    .credit_out_reg(credit_out_reg),
    .credit_seen_reg(credit_seen_reg),
    .cluster_credits_reg(cluster_credits_reg),
    .apply_fresh_reg(apply_fresh_reg),
    .apply_hold_reg(apply_hold_reg),
    .apply_duplicate_reg(apply_duplicate_reg),
    .occupancy_reg(occupancy_reg),
    .enqueue(enqueue),
    .queue_ready({
      g_slice[3].unused_queue_ready,
      g_slice[2].unused_queue_ready,
      g_slice[1].unused_queue_ready,
      g_slice[0].unused_queue_ready
    }),
    .out_push({g_slice[3].out_push, g_slice[2].out_push, g_slice[1].out_push, g_slice[0].out_push}),
    .out_ready({
      g_slice[3].unused_out_ready,
      g_slice[2].unused_out_ready,
      g_slice[1].unused_out_ready,
      g_slice[0].unused_out_ready
    })
);
