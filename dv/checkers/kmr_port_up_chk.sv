`include "kmr_defs.vh"

module kmr_port_up_chk #(
    parameter int MSG_W     = 8,
    parameter int CREDITS   = 8,
    parameter bit PER_SLICE = 0
) (
    input logic clk,
    input logic rst,
    input logic init_done,
    input logic s_valid,
    input logic s_credit,
    input logic [`KMR_SLICES-1:0] p2s_valid,
    input logic [`KMR_SLICES-1:0] p2s_ready,
    input logic [`KMR_SLICES*MSG_W-1:0] p2s_msg,
    input logic m_err_no_credit,
    input logic push,
    input logic push_ready,
    input logic [MSG_W-1:0] push_msg,
    input logic [`KMR_SLICE_W-1:0] push_slice,
    input logic [$clog2(CREDITS+1)-1:0] buffered,
    input logic [$clog2(CREDITS+1)-1:0] pending,
    input logic credit_out_reg,
    input logic credit_seen_reg,
    input logic [$clog2(CREDITS+1)-1:0] cluster_credits_reg,
    input logic cluster_has_reg
);

  localparam int SLICES = `KMR_SLICES;

  function automatic int taken_slice(input logic [SLICES-1:0] valid,
                                     input logic [SLICES-1:0] ready);
    for (int slice = 0; slice < SLICES; slice++) if (valid[slice] && ready[slice]) return slice;
    return -1;
  endfunction

  // credits the cluster holds, as the cluster counts them
  int cluster_held;
  int expected_slice[$];
  logic [MSG_W-1:0] expected_msg[$];
  logic [MSG_W-1:0] expected_per_slice[SLICES][$];
  logic order_error;

  // Messages leave in the order they came, or with PER_SLICE in that order for each slice.
  always_ff @(posedge clk) begin
    int slice;
    if (rst) begin
      cluster_held <= 0;
      expected_slice.delete();
      expected_msg.delete();
      for (int index = 0; index < SLICES; index++) expected_per_slice[index].delete();
      order_error <= 1'b0;
    end else begin
      cluster_held <= cluster_held + int'(s_credit) - int'(s_valid && cluster_held != 0);
      order_error  <= 1'b0;
      if (PER_SLICE) begin
        for (int index = 0; index < SLICES; index++) begin
          if (p2s_valid[index] && p2s_ready[index]) begin
            if (expected_per_slice[index].size() == 0
                || expected_per_slice[index][0] != p2s_msg[index*MSG_W+:MSG_W])
              order_error <= 1'b1;
            if (expected_per_slice[index].size() != 0)
              void'(expected_per_slice[index].pop_front());
          end
        end
        if (push) expected_per_slice[push_slice].push_back(push_msg);
      end else begin
        slice = taken_slice(p2s_valid, p2s_ready);
        if (slice >= 0) begin
          if (expected_msg.size() == 0 || expected_slice[0] != slice
              || expected_msg[0] != p2s_msg[slice*MSG_W+:MSG_W]) begin
            order_error <= 1'b1;
          end
          if (expected_msg.size() != 0) begin
            void'(expected_slice.pop_front());
            void'(expected_msg.pop_front());
          end
        end
        if (push) begin
          expected_slice.push_back(int'(push_slice));
          expected_msg.push_back(push_msg);
        end
      end
    end
  end

  // credits
  a_credit_after_init :
  assert property (@(posedge clk) disable iff (rst) s_credit |-> $past(init_done));
  a_credits_accounted :
  assert property (@(posedge clk) disable iff (rst)
      int'(pending) + int'(credit_out_reg) + int'(credit_seen_reg) + int'(cluster_credits_reg)
      + int'(buffered) == CREDITS);
  a_cluster_view :
  assert property (@(posedge clk) disable iff (rst)
      cluster_credits_reg <= CREDITS && cluster_has_reg == (cluster_credits_reg != 0));
  a_cluster_limit :
  assert property (@(posedge clk) disable iff (rst) cluster_held <= CREDITS);

  // a transfer without a credit is dropped and reported, any other is kept
  a_no_credit_reported :
  assert property (@(posedge clk) disable iff (rst)
      s_valid && cluster_held == 0 |=> m_err_no_credit && !push);
  a_credit_taken :
  assert property (@(posedge clk) disable iff (rst) s_valid && cluster_held != 0 |=> push);
  a_nothing_sent :
  assert property (@(posedge clk) disable iff (rst) !s_valid |=> !push && !m_err_no_credit);
  a_push_room :
  assert property (@(posedge clk) disable iff (rst) push |-> push_ready);

  // toward the slices
  if (!PER_SLICE) begin : g_one_queue
    a_one_slice :
    assert property (@(posedge clk) disable iff (rst) $onehot0(p2s_valid));
  end
  a_routed_in_order :
  assert property (@(posedge clk) disable iff (rst) !order_error);

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_held :
    assert property (@(posedge clk) disable iff (rst)
        p2s_valid[slice] && !p2s_ready[slice]
        |=> p2s_valid[slice] && $stable(
        p2s_msg[slice*MSG_W+:MSG_W]
    ));
  end

  c_buffer_full :
  cover property (@(posedge clk) disable iff (rst) buffered == CREDITS);
  c_no_credit :
  cover property (@(posedge clk) disable iff (rst) m_err_no_credit);
  c_slice_stalled :
  cover property (@(posedge clk) disable iff (rst) p2s_valid != 0 && (p2s_valid & p2s_ready) == 0);

endmodule
