module tb_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int OUTPUT_REG = 0
) (
    input  logic clk,
    input  logic enable,
    input  int   cycles,
    output logic done
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic rst;
  logic s_valid;
  logic s_ready;
  logic [WIDTH-1:0] s_data;
  logic m_valid;
  logic m_ready;
  logic [WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;
  logic full;
  logic empty;

  kmr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .OUTPUT_REG(OUTPUT_REG)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data),
      .count(count),
      .full(full),
      .empty(empty)
  );

  logic [WIDTH-1:0] model[$];
  logic pushed = 1'b0;
  logic reset_before = 1'b1;
  int pushes = 0;
  int pops = 0;
  int resets = 0;
  int first_cycle_pushes = 0;
  int full_cycles = 0;
  int full_push_pops = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: fifo %0dx%0d output_reg %0d: %s", DEPTH, WIDTH, OUTPUT_REG, reason);
    $fatal(1, "fifo");
  endtask

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] value;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) value[chunk+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  function automatic int random_percent();
    int choices[5] = '{5, 30, 50, 90, 100};
    return choices[$urandom_range(4)];
  endfunction

  // stimulus
  initial begin
    int   valid_percent;
    int   ready_percent;
    int   reset_left;
    logic reset_last;

    done = 1'b0;
    rst = 1'b1;
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    reset_left = 0;
    valid_percent = 50;
    ready_percent = 50;
    wait (enable);
    repeat (4) @(negedge clk);
    reset_last = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 150 == 0) begin
        valid_percent = random_percent();
        ready_percent = random_percent();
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

      // the first cycle after reset always offers a transfer
      if (!rst && reset_last) begin
        s_valid = 1'b1;
        s_data  = random_data();
      end else if (!s_valid || pushed || rst) begin
        s_valid = $urandom_range(99) < valid_percent;
        s_data  = random_data();
      end
      m_ready = $urandom_range(99) < ready_percent;
    end

    @(negedge clk);
    s_valid = 1'b0;
    m_ready = 1'b0;
    if (pushes < cycles / 10 || pops < cycles / 10)
      fail($sformatf("only %0d pushes and %0d pops", pushes, pops));
    if (resets < 2) fail($sformatf("only %0d resets", resets));
    if (first_cycle_pushes < 2) fail("too few transfers in a first cycle after reset");
    if (full_push_pops == 0) fail("never pushed and popped while full");
    $display(
        "fifo %0dx%0d output_reg %0d: %0d pushes, %0d pops, %0d resets, %0d full cycles, %0d push and pop when full",
        DEPTH, WIDTH, OUTPUT_REG, pushes, pops, resets, full_cycles, full_push_pops);
    done = 1'b1;
  end

  // queue model
  always @(posedge clk) begin
    if (enable && !done) begin
      pushed <= s_valid && s_ready;
      reset_before <= rst;
      if (rst) begin
        if (s_ready || m_valid) fail("transfer offered in reset");
        if (!reset_before) resets++;
        model.delete();
      end else begin
        if (m_valid != (model.size() != 0))
          fail($sformatf("m_valid %0d with %0d stored", m_valid, model.size()));
        if (int'(count) != model.size())
          fail($sformatf("count %0d with %0d stored", count, model.size()));
        if (full != (model.size() == DEPTH)) fail("full flag");
        if (empty != (model.size() == 0)) fail("empty flag");
        if (s_ready != (model.size() < DEPTH || m_ready))
          fail($sformatf("s_ready %0d with %0d stored", s_ready, model.size()));
        if (m_valid && m_data != model[0])
          fail($sformatf("m_data %h, expected %h", m_data, model[0]));
        if (reset_before) begin
          if (!(s_valid && s_ready)) fail("no transfer in the first cycle after reset");
          first_cycle_pushes++;
        end
        if (full) full_cycles++;
        if (full && s_valid && s_ready && m_ready) full_push_pops++;
        if (m_valid && m_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (s_valid && s_ready) begin
          model.push_back(s_data);
          pushes++;
        end
      end
    end
  end

endmodule
