--timescale 1ns/1ps
-f rtl/kmr_remote.f
dv/checkers/kmr_fifo_chk.sv
dv/checkers/kmr_skid_chk.sv
dv/checkers/kmr_rr_arb_chk.sv
dv/checkers/kmr_remote_chk.sv
dv/checkers/kmr_remote_tracker_chk.sv
dv/checkers/kmr_remote_wb_chk.sv
dv/unit/remote/tb_remote.sv
--top-module tb_remote
