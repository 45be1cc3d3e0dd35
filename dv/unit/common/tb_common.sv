module tb_common;

  localparam int FIFOS = 8;
  localparam int CREDITS = 4;
  localparam int ARBITERS = 6;
  localparam int SECDEDS = 9;
  localparam int CRCS = 7;
  localparam int SP_RAMS = 11;
  localparam int DUAL_RAMS = 7;

  logic clk = 1'b0;
  int cycles;
  int watchdog;
  int seed = 0;
  string test;

  logic run_fifo = 1'b0;
  logic run_credit = 1'b0;
  logic run_arb = 1'b0;
  logic run_secded = 1'b0;
  logic run_crc32 = 1'b0;
  logic run_ram_sp = 1'b0;
  logic run_ram_1r1w = 1'b0;

  logic [FIFOS-1:0] fifo_done;
  logic [CREDITS-1:0] credit_done;
  logic [ARBITERS-1:0] arb_done;
  logic [SECDEDS-1:0] secded_done;
  logic [CRCS-1:0] crc32_done;
  logic [SP_RAMS-1:0] ram_sp_done;
  logic [DUAL_RAMS-1:0] ram_1r1w_done;

  always #5 clk = ~clk;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "tb_common");
  endtask

  // fifo: depth 1, odd depths, wide and narrow, mux and registered output
  tb_fifo #(
      .WIDTH(8),
      .DEPTH(1),
      .OUTPUT_REG(0)
  ) u_fifo_0 (
      .clk(clk),
      .enable(run_fifo),
      .cycles(cycles),
      .done(fifo_done[0])
  );
  tb_fifo #(
      .WIDTH(8),
      .DEPTH(1),
      .OUTPUT_REG(1)
  ) u_fifo_1 (
      .clk(clk),
      .enable(run_fifo),
      .cycles(cycles),
      .done(fifo_done[1])
  );
  tb_fifo #(
      .WIDTH(1),
      .DEPTH(2),
      .OUTPUT_REG(0)
  ) u_fifo_2 (
      .clk(clk),
      .enable(run_fifo),
      .cycles(cycles),
      .done(fifo_done[2])
  );
  tb_fifo #(
      .WIDTH(16),
      .DEPTH(4),
      .OUTPUT_REG(0)
  ) u_fifo_3 (
      .clk(clk),
      .enable(run_fifo),
      .cycles(cycles),
      .done(fifo_done[3])
  );
  tb_fifo #(
      .WIDTH(33),
      .DEPTH(5),
      .OUTPUT_REG(0)
  ) u_fifo_4 (
      .clk(clk),
      .enable(run_fifo),
      .cycles(cycles),
      .done(fifo_done[4])
  );
  tb_fifo #(
      .WIDTH(64),
      .DEPTH(3),
      .OUTPUT_REG(1)
  ) u_fifo_5 (
      .clk(clk),
      .enable(run_fifo),
      .cycles(cycles),
      .done(fifo_done[5])
  );
  tb_fifo #(
      .WIDTH(12),
      .DEPTH(16),
      .OUTPUT_REG(1)
  ) u_fifo_6 (
      .clk(clk),
      .enable(run_fifo),
      .cycles(cycles),
      .done(fifo_done[6])
  );
  tb_fifo #(
      .WIDTH(256),
      .DEPTH(16),
      .OUTPUT_REG(0)
  ) u_fifo_7 (
      .clk(clk),
      .enable(run_fifo),
      .cycles(cycles),
      .done(fifo_done[7])
  );

  // credits
  tb_credit #(
      .CREDITS(1)
  ) u_credit_0 (
      .clk(clk),
      .enable(run_credit),
      .cycles(cycles),
      .done(credit_done[0])
  );
  tb_credit #(
      .CREDITS(4)
  ) u_credit_1 (
      .clk(clk),
      .enable(run_credit),
      .cycles(cycles),
      .done(credit_done[1])
  );
  tb_credit #(
      .CREDITS(7)
  ) u_credit_2 (
      .clk(clk),
      .enable(run_credit),
      .cycles(cycles),
      .done(credit_done[2])
  );
  tb_credit #(
      .CREDITS(64)
  ) u_credit_3 (
      .clk(clk),
      .enable(run_credit),
      .cycles(cycles),
      .done(credit_done[3])
  );

  // round-robin arbiter
  tb_arb #(
      .N(1)
  ) u_arb_0 (
      .clk(clk),
      .enable(run_arb),
      .cycles(cycles),
      .done(arb_done[0])
  );
  tb_arb #(
      .N(2)
  ) u_arb_1 (
      .clk(clk),
      .enable(run_arb),
      .cycles(cycles),
      .done(arb_done[1])
  );
  tb_arb #(
      .N(5)
  ) u_arb_2 (
      .clk(clk),
      .enable(run_arb),
      .cycles(cycles),
      .done(arb_done[2])
  );
  tb_arb #(
      .N(16)
  ) u_arb_3 (
      .clk(clk),
      .enable(run_arb),
      .cycles(cycles),
      .done(arb_done[3])
  );
  tb_arb #(
      .N(33)
  ) u_arb_4 (
      .clk(clk),
      .enable(run_arb),
      .cycles(cycles),
      .done(arb_done[4])
  );
  tb_arb #(
      .N(64)
  ) u_arb_5 (
      .clk(clk),
      .enable(run_arb),
      .cycles(cycles),
      .done(arb_done[5])
  );

  // secded, including the snoop filter and directory entry widths
  tb_secded #(
      .DATA_W(1)
  ) u_secded_0 (
      .clk(clk),
      .enable(run_secded),
      .done(secded_done[0])
  );
  tb_secded #(
      .DATA_W(4)
  ) u_secded_1 (
      .clk(clk),
      .enable(run_secded),
      .done(secded_done[1])
  );
  tb_secded #(
      .DATA_W(11)
  ) u_secded_2 (
      .clk(clk),
      .enable(run_secded),
      .done(secded_done[2])
  );
  tb_secded #(
      .DATA_W(26)
  ) u_secded_3 (
      .clk(clk),
      .enable(run_secded),
      .done(secded_done[3])
  );
  tb_secded #(
      .DATA_W(27)
  ) u_secded_4 (
      .clk(clk),
      .enable(run_secded),
      .done(secded_done[4])
  );
  tb_secded #(
      .DATA_W(30)
  ) u_secded_5 (
      .clk(clk),
      .enable(run_secded),
      .done(secded_done[5])
  );
  tb_secded #(
      .DATA_W(31)
  ) u_secded_6 (
      .clk(clk),
      .enable(run_secded),
      .done(secded_done[6])
  );
  tb_secded #(
      .DATA_W(37)
  ) u_secded_7 (
      .clk(clk),
      .enable(run_secded),
      .done(secded_done[7])
  );
  tb_secded #(
      .DATA_W(57)
  ) u_secded_8 (
      .clk(clk),
      .enable(run_secded),
      .done(secded_done[8])
  );

  // crc32 against zlib, flat and pipelined
  tb_crc32 #(
      .DATA_W(8)
  ) u_crc32_0 (
      .clk(clk),
      .enable(run_crc32),
      .done(crc32_done[0])
  );
  tb_crc32 #(
      .DATA_W(72)
  ) u_crc32_1 (
      .clk(clk),
      .enable(run_crc32),
      .done(crc32_done[1])
  );
  tb_crc32 #(
      .DATA_W(480)
  ) u_crc32_2 (
      .clk(clk),
      .enable(run_crc32),
      .done(crc32_done[2])
  );
  tb_crc32 #(
      .DATA_W(512)
  ) u_crc32_3 (
      .clk(clk),
      .enable(run_crc32),
      .done(crc32_done[3])
  );
  tb_crc32 #(
      .DATA_W  (480),
      .PIPELINE(1),
      .GROUPS  (4)
  ) u_crc32_4 (
      .clk(clk),
      .enable(run_crc32),
      .done(crc32_done[4])
  );
  tb_crc32 #(
      .DATA_W  (480),
      .PIPELINE(1),
      .GROUPS  (7)
  ) u_crc32_5 (
      .clk(clk),
      .enable(run_crc32),
      .done(crc32_done[5])
  );
  tb_crc32 #(
      .DATA_W  (32),
      .PIPELINE(1),
      .GROUPS  (1)
  ) u_crc32_6 (
      .clk(clk),
      .enable(run_crc32),
      .done(crc32_done[6])
  );

  // single-port ram: flops up to 4,096 bits, then each macro at least once
  tb_ram_sp #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_ram_sp_0 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[0])
  );
  tb_ram_sp #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_ram_sp_1 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[1])
  );
  tb_ram_sp #(
      .DEPTH(65),
      .WIDTH(64)
  ) u_ram_sp_2 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[2])
  );
  tb_ram_sp #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_ram_sp_3 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[3])
  );
  tb_ram_sp #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_ram_sp_4 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[4])
  );
  tb_ram_sp #(
      .DEPTH(300),
      .WIDTH(70)
  ) u_ram_sp_5 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[5])
  );
  tb_ram_sp #(
      .DEPTH(64),
      .WIDTH(105)
  ) u_ram_sp_6 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[6])
  );
  tb_ram_sp #(
      .DEPTH(64),
      .WIDTH(84)
  ) u_ram_sp_7 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[7])
  );
  tb_ram_sp #(
      .DEPTH(256),
      .WIDTH(480)
  ) u_ram_sp_8 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[8])
  );
  tb_ram_sp #(
      .DEPTH(256),
      .WIDTH(880)
  ) u_ram_sp_9 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[9])
  );
  tb_ram_sp #(
      .DEPTH(4096),
      .WIDTH(38)
  ) u_ram_sp_10 (
      .clk(clk),
      .enable(run_ram_sp),
      .cycles(cycles),
      .done(ram_sp_done[10])
  );

  // 1r1w ram
  tb_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_ram_1r1w_0 (
      .clk(clk),
      .enable(run_ram_1r1w),
      .cycles(cycles),
      .done(ram_1r1w_done[0])
  );
  tb_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_ram_1r1w_1 (
      .clk(clk),
      .enable(run_ram_1r1w),
      .cycles(cycles),
      .done(ram_1r1w_done[1])
  );
  tb_ram_1r1w #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_ram_1r1w_2 (
      .clk(clk),
      .enable(run_ram_1r1w),
      .cycles(cycles),
      .done(ram_1r1w_done[2])
  );
  tb_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(138)
  ) u_ram_1r1w_3 (
      .clk(clk),
      .enable(run_ram_1r1w),
      .cycles(cycles),
      .done(ram_1r1w_done[3])
  );
  tb_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(100)
  ) u_ram_1r1w_4 (
      .clk(clk),
      .enable(run_ram_1r1w),
      .cycles(cycles),
      .done(ram_1r1w_done[4])
  );
  tb_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(480)
  ) u_ram_1r1w_5 (
      .clk(clk),
      .enable(run_ram_1r1w),
      .cycles(cycles),
      .done(ram_1r1w_done[5])
  );
  tb_ram_1r1w #(
      .DEPTH(200),
      .WIDTH(70)
  ) u_ram_1r1w_6 (
      .clk(clk),
      .enable(run_ram_1r1w),
      .cycles(cycles),
      .done(ram_1r1w_done[6])
  );

  initial begin
    if (!$value$plusargs("test=%s", test)) fail("no +test=");
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 500000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("test %s, seed %0d, %0d cycles", test, seed, cycles);

    case (test)
      "fifo": run_fifo = 1'b1;
      "credit": run_credit = 1'b1;
      "arb": run_arb = 1'b1;
      "secded": run_secded = 1'b1;
      "crc32": run_crc32 = 1'b1;
      "ram_sp": run_ram_sp = 1'b1;
      "ram_1r1w": run_ram_1r1w = 1'b1;
      "all": begin
        run_fifo = 1'b1;
        run_credit = 1'b1;
        run_arb = 1'b1;
        run_secded = 1'b1;
        run_crc32 = 1'b1;
        run_ram_sp = 1'b1;
        run_ram_1r1w = 1'b1;
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    wait ((!run_fifo || &fifo_done) && (!run_credit || &credit_done) && (!run_arb || &arb_done)
          && (!run_secded || &secded_done) && (!run_crc32 || &crc32_done) && (!run_ram_sp || &ram_sp_done)
          && (!run_ram_1r1w || &ram_1r1w_done));
    repeat (2) @(posedge clk);
    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  initial begin
    #1;
    repeat (watchdog) @(posedge clk);
    fail($sformatf("watchdog after %0d cycles", watchdog));
  end

endmodule
