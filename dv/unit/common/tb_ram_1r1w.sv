module tb_ram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64
) (
    input  logic clk,
    input  logic enable,
    input  int   cycles,
    output logic done
);

  localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic rst;
  logic read;
  logic [ADDR_W-1:0] read_address;
  logic [WIDTH-1:0] read_data;
  logic write;
  logic [ADDR_W-1:0] write_address;
  logic [WIDTH-1:0] write_data;

  kmr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst(rst),
      .s_read(read),
      .s_read_address(read_address),
      .m_read_data(read_data),
      .s_write(write),
      .s_write_address(write_address),
      .s_write_data(write_data)
  );

  logic [WIDTH-1:0] model[int];
  logic read_pending = 1'b0;
  logic expected_known;
  logic [WIDTH-1:0] expected;
  logic reset_before = 1'b1;
  int reads = 0;
  int writes = 0;
  int checked = 0;
  int collisions = 0;
  int resets = 0;
  int first_cycle_accesses = 0;

  task automatic fail(input string reason);
    $display("TEST FAILED: ram_1r1w %0dx%0d: %s", DEPTH, WIDTH, reason);
    $fatal(1, "ram_1r1w");
  endtask

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH+31:0] value;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) value[chunk+:32] = $urandom();
    return value[WIDTH-1:0];
  endfunction

  // stimulus
  initial begin
    int   read_percent;
    int   write_percent;
    int   window_base;
    int   window_size;
    int   reset_left;
    logic reset_last;

    done = 1'b0;
    rst = 1'b1;
    read = 1'b0;
    write = 1'b0;
    read_address = '0;
    write_address = '0;
    write_data = '0;
    reset_left = 0;
    read_percent = 50;
    write_percent = 50;
    window_base = 0;
    window_size = DEPTH;
    wait (enable);
    if (DEPTH * WIDTH <= 4096) $display("ram_1r1w %0dx%0d: flops", DEPTH, WIDTH);
    else
      $display(
          "ram_1r1w %0dx%0d: macro %0d in %0d rows and %0d columns",
          DEPTH,
          WIDTH,
          u_dut.MACRO,
          u_dut.ROWS,
          u_dut.COLUMNS
      );
    repeat (4) @(negedge clk);
    reset_last = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 200 == 0) begin
        read_percent  = $urandom_range(10, 100);
        write_percent = $urandom_range(10, 100);
        window_size   = $urandom_range(1) != 0 ? DEPTH : (DEPTH < 4 ? DEPTH : 4);
        window_base   = $urandom_range(DEPTH - window_size);
      end

      reset_last = rst;
      if (reset_left > 0) begin
        rst = 1'b1;
        reset_left--;
      end else if ($urandom_range(999) < 2) begin
        rst = 1'b1;
        reset_left = $urandom_range(3);
      end else begin
        rst = 1'b0;
      end

      // accesses made during reset must be dropped
      read  = $urandom_range(99) < read_percent;
      write = $urandom_range(99) < write_percent;
      if (!rst && reset_last) begin
        read  = 1'b1;
        write = 1'b1;
      end
      read_address = ADDR_W'(window_base + $urandom_range(window_size - 1));
      write_address = ADDR_W'(window_base + $urandom_range(window_size - 1));
      write_data = random_data();
    end

    // read back every address
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      rst = 1'b0;
      read = 1'b1;
      write = 1'b0;
      read_address = ADDR_W'(index);
    end
    @(negedge clk);
    read  = 1'b0;
    write = 1'b0;
    @(negedge clk);

    if (checked < cycles / 10) fail($sformatf("only %0d reads checked", checked));
    if (resets < 1) fail("no reset");
    if (first_cycle_accesses < 1) fail("no access in a first cycle after reset");
    if (collisions == 0) fail("no read met a write of its address");
    $display(
        "ram_1r1w %0dx%0d: %0d writes, %0d reads, %0d checked, %0d same-address collisions, %0d resets",
        DEPTH, WIDTH, writes, reads, checked, collisions, resets);
    done = 1'b1;
  end

  // associative array model, read data is compared in the cycle after the read
  always @(posedge clk) begin
    if (enable && !done) begin
      reset_before <= rst;
      if (read_pending && expected_known) begin
        if (read_data != expected)
          fail($sformatf("read data %h, expected %h", read_data, expected));
        checked++;
      end
      read_pending <= 1'b0;
      if (rst) begin
        if (!reset_before) resets++;
      end else begin
        if (reset_before && read && write) first_cycle_accesses++;
        if (read) begin
          // a read of the address being written is undefined
          read_pending <= 1'b1;
          expected_known <= model.exists(
              int'(read_address)
          ) && !(write && write_address == read_address);
          expected <= model.exists(int'(read_address)) ? model[int'(read_address)] : '0;
          if (write && write_address == read_address) collisions++;
          reads++;
        end
        if (write) begin
          model[int'(write_address)] = write_data;
          writes++;
        end
      end
    end
  end

endmodule
