module tb_crc32 #(
    parameter int DATA_W   = 480,
    parameter int PIPELINE = 0,
    parameter int GROUPS   = 4,
    parameter int VECTORS  = 2000
) (
    input  logic clk,
    input  logic enable,
    output logic done
);

  import "DPI-C" function int tb_zlib_crc32(
    input bit [1023:0] data,
    input int bytes
  );

  logic [DATA_W-1:0] data;
  logic [31:0] crc;
  int checked = 0;

  if (PIPELINE != 0) begin : g_pipe
    kmr_crc32_pipe #(
        .DATA_W(DATA_W),
        .GROUPS(GROUPS)
    ) u_dut (
        .clk(clk),
        .s_data(data),
        .m_crc(crc)
    );
  end else begin : g_flat
    kmr_crc32 #(
        .DATA_W(DATA_W)
    ) u_dut (
        .s_data(data),
        .m_crc (crc)
    );
  end

  task automatic fail(input string reason);
    $display("TEST FAILED: crc32 %0d pipeline %0d: %s", DATA_W, PIPELINE, reason);
    $fatal(1, "crc32");
  endtask

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W+31:0] value;
    for (int chunk = 0; chunk < DATA_W; chunk += 32) value[chunk+:32] = $urandom();
    return value[DATA_W-1:0];
  endfunction

  function automatic logic [31:0] zlib_crc(input logic [DATA_W-1:0] value);
    return 32'(tb_zlib_crc32(1024'(value), DATA_W / 8));
  endfunction

  // one vector per cycle, the pipelined crc is compared a cycle later
  logic [31:0] expected_last;
  logic [DATA_W-1:0] data_last;
  logic compare_last;

  task automatic apply(input logic [DATA_W-1:0] value);
    @(negedge clk);
    if (PIPELINE != 0 && compare_last && crc != expected_last) begin
      fail($sformatf("data %h: crc %h, zlib %h", data_last, crc, expected_last));
    end
    data = value;
    expected_last = zlib_crc(value);
    data_last = value;
    compare_last = 1'b1;
    if (PIPELINE == 0) begin
      #1;
      if (crc != expected_last)
        fail($sformatf("data %h: crc %h, zlib %h", value, crc, expected_last));
    end
    checked++;
  endtask

  initial begin
    logic [DATA_W-1:0] text;

    done = 1'b0;
    data = '0;
    compare_last = 1'b0;
    wait (enable);
    if (DATA_W % 8 != 0 || DATA_W > 1024) fail("unsupported width");

    // the published check value of "123456789"
    if (DATA_W == 72) begin
      for (int index = 0; index < 9; index++) text[8*index+:8] = 8'h31 + 8'(index);
      if (zlib_crc(text) != 32'hcbf43926) fail("zlib check value");
      apply(text);
    end

    apply('0);
    apply('1);
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) apply(DATA_W'(1) << data_bit);
    for (int vector = 0; vector < VECTORS; vector++) apply(random_data());
    apply('0);

    $display("crc32 %0d pipeline %0d: %0d vectors match zlib", DATA_W, PIPELINE, checked);
    done = 1'b1;
  end

endmodule
