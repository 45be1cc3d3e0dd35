`include "kmr_defs.vh"

module tb_set_array;

  localparam longint WATCHDOG_CYCLES = 2000000;

  logic   clk;
  logic   sf_done;
  logic   dir_done;
  longint cycles;

  initial clk = 0;
  always #2 clk = ~clk;

  // snoop filter store of one cluster and slice
  tb_set_array_unit #(
      .NAME  ("sf"),
      .WAYS  (`KMR_SF_WAYS),
      .DATA_W(`KMR_SF_DATA_W),
      .SETS  (`KMR_SF_SLICE_SETS),
      .BANKS (`KMR_SF_BANKS)
  ) u_sf (
      .clk (clk),
      .done(sf_done)
  );

  // directory store of one slice
  tb_set_array_unit #(
      .NAME  ("dir"),
      .WAYS  (`KMR_DIR_WAYS),
      .DATA_W(`KMR_DIR_DATA_W),
      .SETS  (`KMR_DIR_SLICE_SETS),
      .BANKS (8)
  ) u_dir (
      .clk (clk),
      .done(dir_done)
  );

  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (sf_done && dir_done) begin
        $display("TEST PASSED");
        $finish;
      end
      if (cycles > WATCHDOG_CYCLES) begin
        $display("TEST FAILED: watchdog after %0d cycles", cycles);
        $fatal(1);
      end
    end
  end

endmodule
