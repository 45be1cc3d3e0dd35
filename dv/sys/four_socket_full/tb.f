--timescale 1ns/1ps
-f rtl/kmr_top.f
-f dv/sys/four_socket/tb_four_socket.f
--top-module tb_four_socket
