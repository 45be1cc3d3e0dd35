module tb_refmodel;
  import kmr_ref_pkg::*;

  import "DPI-C" function int kmr_ref_selftest();

  localparam int WATCHDOG_CYCLES = 1000;

  logic clk = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at %0d cycles", cycle);
      $fatal(1);
    end
  end

  // encoding round trip through the package, then the c sequences
  initial begin
    bit [511:0] data;
    longint version;
    int failures;
    repeat (4) @(posedge clk);
    void'(kmr_ref_init());
    kmr_ref_line_data(64'h12_3456_7890, 7, data);
    if (kmr_ref_version_of(64'h12_3456_7890, data, version) != 1 || version != 7) begin
      $display("TEST FAILED: line data does not decode to its version");
      $fatal(1);
    end
    data[300] = ~data[300];
    if (kmr_ref_version_of(64'h12_3456_7890, data, version) != 0) begin
      $display("TEST FAILED: a flipped bit still decodes");
      $fatal(1);
    end
    failures = kmr_ref_selftest();
    if (failures != 0) begin
      $display("TEST FAILED: %0d reference model sequences misjudged", failures);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule
