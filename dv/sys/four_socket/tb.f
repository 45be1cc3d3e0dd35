--timescale 1ns/1ps
+define+KMR_SMALL
-f rtl/kmr_top.f
-f dv/sys/four_socket/tb_four_socket.f
--top-module tb_four_socket
