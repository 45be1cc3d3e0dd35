module kmr_credit_rx_chk #(
    parameter CREDITS = 16
) (
    input logic clk,
    input logic rst,
    input logic s_enable,
    input logic s_free,
    input logic m_credit_return,
    input logic [$clog2(CREDITS+1)-1:0] pending_reg
);

  // credits held by the sender or standing for an occupied slot
  int outstanding;

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !m_credit_return);
  a_return_needs_enable :
  assert property (@(posedge clk) m_credit_return |-> s_enable);
  a_pending_limit :
  assert property (@(posedge clk) disable iff (rst) pending_reg <= CREDITS);
  a_free_needs_slot :
  assert property (@(posedge clk) disable iff (rst) s_free && !m_credit_return |-> pending_reg < CREDITS);
  a_returns_pending :
  assert property (@(posedge clk) disable iff (rst) s_enable && pending_reg != 0 |-> m_credit_return);

  always @(posedge clk) begin
    if (rst) begin
      outstanding <= 0;
    end else begin
      assert (outstanding + int'(pending_reg) == CREDITS)
      else
        $error(
            "kmr_credit_rx_chk: %0d outstanding and %0d pending credits", outstanding, pending_reg
        );
      outstanding <= outstanding + int'(m_credit_return) - int'(s_free);
    end
  end

endmodule

bind kmr_credit_rx kmr_credit_rx_chk #(
    .CREDITS(CREDITS)
) u_kmr_credit_rx_chk (
    .clk(clk),
    .rst(rst),
    .s_enable(s_enable),
    .s_free(s_free),
    .m_credit_return(m_credit_return),
    .pending_reg(pending_reg)
);
