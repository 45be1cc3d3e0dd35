module kmr_ram_sp_chk #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input logic clk,
    input logic rst,
    input logic s_read,
    input logic s_write,
    input logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] s_address
);

  a_one_access :
  assert property (@(posedge clk) disable iff (rst) !(s_read && s_write));
  a_address_range :
  assert property (@(posedge clk) disable iff (rst) s_read || s_write |-> int'(s_address) < DEPTH);

endmodule

bind kmr_ram_sp kmr_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_kmr_ram_sp_chk (
    .clk(clk),
    .rst(rst),
    .s_read(s_read),
    .s_write(s_write),
    .s_address(s_address)
);
