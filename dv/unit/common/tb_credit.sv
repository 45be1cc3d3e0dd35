module tb_credit #(
    parameter int CREDITS = 4
) (
    input  logic clk,
    input  logic enable,
    input  int   cycles,
    output logic done
);

  logic rst;
  logic link_up;
  logic send;
  logic free;
  logic credit_return;
  logic has_credit;
  logic [$clog2(CREDITS+1)-1:0] count;

  kmr_credit_tx #(
      .MAX(CREDITS)
  ) u_tx (
      .clk(clk),
      .rst(rst),
      .s_credit_return(credit_return),
      .s_send(send),
      .has_credit(has_credit),
      .count(count)
  );

  kmr_credit_rx #(
      .CREDITS(CREDITS)
  ) u_rx (
      .clk(clk),
      .rst(rst),
      .s_enable(link_up),
      .s_free(free),
      .m_credit_return(credit_return)
  );

  // receiver credits not yet returned, sender credits, occupied receiver slots
  int   pending = 0;
  int   held = 0;
  int   occupied = 0;
  logic reset_before = 1'b1;
  logic credit_before = 1'b0;
  int   sends = 0;
  int   frees = 0;
  int   resets = 0;
  int   first_credit_sends = 0;
  int   longest_burst = 0;
  int   burst = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: credit %0d: %s", CREDITS, reason);
    $fatal(1, "credit");
  endtask

  function automatic int random_percent();
    int choices[5] = '{5, 30, 60, 90, 100};
    return choices[$urandom_range(4)];
  endfunction

  // stimulus
  initial begin
    int send_percent;
    int free_percent;
    int reset_left;
    int init_left;

    done = 1'b0;
    rst = 1'b1;
    link_up = 1'b0;
    send = 1'b0;
    free = 1'b0;
    reset_left = 0;
    init_left = 0;
    send_percent = 50;
    free_percent = 50;
    wait (enable);
    repeat (4) @(negedge clk);

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 100 == 0) begin
        send_percent = random_percent();
        free_percent = random_percent();
      end

      // reset, then an initialization time before the receiver returns credits
      if (reset_left > 0) begin
        rst = 1'b1;
        reset_left--;
      end else if ($urandom_range(999) < 2) begin
        rst = 1'b1;
        reset_left = $urandom_range(3);
      end else begin
        if (rst) init_left = $urandom_range(12);
        rst = 1'b0;
      end
      if (rst) begin
        link_up = 1'b0;
      end else if (init_left > 0) begin
        init_left--;
      end else begin
        link_up = 1'b1;
      end
      #1;

      // the first credit after reset is used at once
      send = has_credit && (!credit_before || $urandom_range(99) < send_percent);
      free = occupied > 0 && $urandom_range(99) < free_percent;
    end

    @(negedge clk);
    send = 1'b0;
    free = 1'b0;
    if (sends < cycles / 10) fail($sformatf("only %0d sends", sends));
    if (resets < 2) fail($sformatf("only %0d resets", resets));
    if (first_credit_sends < 2) fail("too few sends on a first credit");
    if (longest_burst < CREDITS) fail($sformatf("longest return burst %0d", longest_burst));
    $display("credit %0d: %0d sends, %0d frees, %0d resets, longest return burst %0d", CREDITS,
             sends, frees, resets, longest_burst);
    done = 1'b1;
  end

  // credit model
  always @(posedge clk) begin
    if (enable && !done) begin
      reset_before  <= rst;
      credit_before <= has_credit;
      if (rst) begin
        if (credit_return || has_credit) fail("credit activity in reset");
        if (!reset_before) resets++;
        pending = CREDITS;
        held = 0;
        occupied = 0;
        burst = 0;
      end else begin
        if (credit_return != (link_up && pending > 0))
          fail($sformatf("credit return %0d with %0d pending", credit_return, pending));
        if (has_credit != (held > 0))
          fail($sformatf("has_credit %0d with %0d held", has_credit, held));
        if (int'(count) != held) fail($sformatf("count %0d with %0d held", count, held));
        if (send && !has_credit) fail("testbench sent without a credit");
        if (send && !credit_before) first_credit_sends++;
        burst = credit_return ? burst + 1 : 0;
        if (burst > longest_burst) longest_burst = burst;
        pending += int'(free) - int'(credit_return);
        held += int'(credit_return) - int'(send);
        occupied += int'(send) - int'(free);
        if (occupied > CREDITS) fail("receiver buffer overflow");
        sends += int'(send);
        frees += int'(free);
      end
    end
  end

endmodule
