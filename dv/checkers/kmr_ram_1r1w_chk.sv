module kmr_ram_1r1w_chk #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input logic clk,
    input logic rst,
    input logic s_read,
    input logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] s_read_address,
    input logic s_write,
    input logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] s_write_address
);

  a_read_address_range :
  assert property (@(posedge clk) disable iff (rst) s_read |-> int'(s_read_address) < DEPTH);
  a_write_address_range :
  assert property (@(posedge clk) disable iff (rst) s_write |-> int'(s_write_address) < DEPTH);

endmodule

bind kmr_ram_1r1w kmr_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_kmr_ram_1r1w_chk (
    .clk(clk),
    .rst(rst),
    .s_read(s_read),
    .s_read_address(s_read_address),
    .s_write(s_write),
    .s_write_address(s_write_address)
);
