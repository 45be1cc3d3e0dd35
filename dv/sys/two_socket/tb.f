--timescale 1ns/1ps
-f rtl/kmr_top.f
-f dv/sys/common/checkers.f
-f dv/sys/common/tb_common.f
dv/sys/two_socket/tb_two_socket.sv
--top-module tb_two_socket
