module tb_arb #(
    parameter int N = 4
) (
    input  logic clk,
    input  logic enable,
    input  int   cycles,
    output logic done
);

  localparam int INDEX_W = N > 1 ? $clog2(N) : 1;

  logic rst;
  logic [N-1:0] request;
  logic accept;
  logic valid;
  logic [N-1:0] grant;
  logic [INDEX_W-1:0] index;

  kmr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .s_request(request),
      .s_accept(accept),
      .m_valid(valid),
      .m_grant(grant),
      .m_index(index)
  );

  // index of the last accepted grant
  int last = 0;
  logic reset_before = 1'b1;
  logic [N-1:0] taken = '0;
  int accepts = 0;
  int resets = 0;
  int first_cycle_accepts = 0;
  int wins[N] = '{default: 0};

  task automatic fail(input string reason);
    $display("TEST FAILED: arb %0d: %s", N, reason);
    $fatal(1, "arb");
  endtask

  function automatic logic [N-1:0] random_requests(input int percent);
    logic [N-1:0] value;
    for (int requester = 0; requester < N; requester++)
    value[requester] = $urandom_range(99) < percent;
    return value;
  endfunction

  function automatic int expected_winner(input logic [N-1:0] requests);
    for (int offset = 1; offset <= N; offset++) begin
      if (requests[(last+offset)%N]) return (last + offset) % N;
    end
    return -1;
  endfunction

  // stimulus
  initial begin
    int   mode;
    int   density;
    int   accept_percent;
    int   reset_left;
    logic reset_last;

    done = 1'b0;
    rst = 1'b1;
    request = '0;
    accept = 1'b0;
    reset_left = 0;
    mode = 0;
    density = 50;
    accept_percent = 50;
    wait (enable);
    repeat (4) @(negedge clk);
    reset_last = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 120 == 0) begin
        mode = $urandom_range(2);
        density = $urandom_range(100);
        accept_percent = $urandom_range(1, 4) * 25;
      end

      reset_last = rst;
      if (reset_left > 0) begin
        rst = 1'b1;
        reset_left--;
      end else if ($urandom_range(999) < 3) begin
        rst = 1'b1;
        reset_left = $urandom_range(3);
      end else begin
        rst = 1'b0;
      end

      // random, held until taken, or a single requester
      case (mode)
        0: request = random_requests(density);
        1: request = (request & ~taken) | random_requests(density / 4);
        default: request = N'(1) << $urandom_range(N - 1);
      endcase
      accept = $urandom_range(99) < accept_percent;
      if (!rst && reset_last) begin
        if (request == 0) request = random_requests(100);
        accept = 1'b1;
      end
    end

    @(negedge clk);
    request = '0;
    accept  = 1'b0;
    if (accepts < cycles / 10) fail($sformatf("only %0d accepted grants", accepts));
    if (resets < 2) fail($sformatf("only %0d resets", resets));
    if (first_cycle_accepts < 2) fail("too few accepted grants in a first cycle after reset");
    for (int requester = 0; requester < N; requester++) begin
      if (wins[requester] == 0) fail($sformatf("requester %0d never won", requester));
    end
    $display("arb %0d: %0d accepted grants, %0d resets", N, accepts, resets);
    done = 1'b1;
  end

  // round-robin model
  always @(posedge clk) begin
    if (enable && !done) begin
      int winner;
      reset_before <= rst;
      taken <= '0;
      if (rst) begin
        if (!reset_before) resets++;
        last = N - 1;
      end else begin
        winner = expected_winner(request);
        if (valid != (winner >= 0)) fail("m_valid");
        if (winner >= 0) begin
          if (grant != N'(1) << winner)
            fail($sformatf("grant %b, expected requester %0d", grant, winner));
          if (int'(index) != winner) fail($sformatf("index %0d, expected %0d", index, winner));
          if (accept) begin
            last = winner;
            accepts++;
            wins[winner]++;
            taken <= grant;
            if (reset_before) first_cycle_accepts++;
          end
        end else if (grant != 0) begin
          fail("grant without a request");
        end
      end
    end
  end

endmodule
