module fakeram7_256x32 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [31:0] wd_in,
    output reg [31:0] rd_out
);

  reg [31:0] memory[0:255];

  // read data is defined only after a read, so writes and idle cycles drive x
  always @(posedge clk) begin
    if (ce_in & we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in & ~we_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= {32{1'bx}};
    end
  end

endmodule
