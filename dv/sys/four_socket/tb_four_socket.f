-f dv/sys/common/checkers.f
-f dv/sys/common/tb_common.f
dv/sys/four_socket/kmr_sys4_link_ledger.sv
dv/sys/four_socket/kmr_sys4_race_count.sv
dv/sys/four_socket/tb_four_socket.sv
