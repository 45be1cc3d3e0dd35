module tb_kmr_link_deliver;

  logic clk = 1'b0;
  logic source_valid = 1'b0;
  logic sink_ready = 1'b0;
  logic corrupt_forward = 1'b0;
  logic drop_forward = 1'b0;
  logic drop_backward = 1'b0;
  logic delivered;
  logic [63:0] delivered_msg;
  logic [63:0] expected_msg;
  logic [7:0] delivered_count;
  logic [7:0] sent_count;
  int cycles = 100000;
  int one_in = 20;
  int cycle = 0;
  longint total = 0;

  always #1 clk = ~clk;

  kmr_link_deliver u_deliver (
      .clk(clk),
      .source_valid(source_valid),
      .sink_ready(sink_ready),
      .corrupt_forward(corrupt_forward),
      .drop_forward(drop_forward),
      .drop_backward(drop_backward),
      .delivered(delivered),
      .delivered_msg(delivered_msg),
      .expected_msg(expected_msg),
      .delivered_count(delivered_count),
      .sent_count(sent_count)
  );

  // channel faults and flow control at random, on the fixed seed
  always @(posedge clk) begin
    cycle <= cycle + 1;
    source_valid <= $urandom % 2 == 0;
    sink_ready <= $urandom % 4 != 0;
    corrupt_forward <= $urandom % one_in == 0;
    drop_forward <= $urandom % (4 * one_in) == 0;
    drop_backward <= $urandom % one_in == 0;
    if (delivered) total <= total + 1;
  end

  initial begin
    u_deliver.marked = 8'($urandom);
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("one_in=%d", one_in));
    repeat (cycles) @(posedge clk);
    $display("delivered %0d messages in %0d cycles", total, cycles);
    if (total * 100 < longint'(cycles)) begin
      $display("TEST FAILED: only %0d messages delivered", total);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
