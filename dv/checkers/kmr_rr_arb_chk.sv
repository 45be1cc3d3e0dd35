module kmr_rr_arb_chk #(
    parameter N = 4
) (
    input logic clk,
    input logic rst,
    input logic [N-1:0] s_request,
    input logic s_accept,
    input logic m_valid,
    input logic [N-1:0] m_grant,
    input logic [(N > 1 ? $clog2(N) : 1)-1:0] m_index
);

  // grants taken by others while a requester waited
  int passed_over[N];

  a_one_hot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_grant));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (rst) (m_grant & ~s_request) == 0);
  a_valid_matches :
  assert property (@(posedge clk) disable iff (rst) m_valid == (s_request != 0));
  a_grant_when_valid :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> m_grant != 0);
  a_index_matches :
  assert property (@(posedge clk) disable iff (rst) m_valid |-> m_grant[m_index]);
  a_grant_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !s_accept ##1 s_request == $past(
      s_request
  ) |-> m_grant == $past(
      m_grant
  ));

  always @(posedge clk) begin
    for (int requester = 0; requester < N; requester++) begin
      if (rst || !s_request[requester] || (s_accept && m_grant[requester])) begin
        passed_over[requester] <= 0;
      end else if (s_accept && m_valid) begin
        assert (passed_over[requester] < N - 1)
        else $error("kmr_rr_arb_chk: requester %0d passed over %0d times", requester, N);
        passed_over[requester] <= passed_over[requester] + 1;
      end
    end
  end

endmodule

bind kmr_rr_arb kmr_rr_arb_chk #(
    .N(N)
) u_kmr_rr_arb_chk (
    .clk(clk),
    .rst(rst),
    .s_request(s_request),
    .s_accept(s_accept),
    .m_valid(m_valid),
    .m_grant(m_grant),
    .m_index(m_index)
);
