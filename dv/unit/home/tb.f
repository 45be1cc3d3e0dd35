--timescale 1ns/1ps
-f rtl/kmr_home.f
dv/checkers/kmr_ram_sp_chk.sv
dv/checkers/kmr_dir_chk.sv
dv/checkers/kmr_dir_write_chk.sv
dv/checkers/kmr_dbuf_chk.sv
dv/checkers/kmr_fifo_chk.sv
dv/checkers/kmr_rr_arb_chk.sv
dv/checkers/kmr_home_chk.sv
dv/checkers/kmr_home_table_chk.sv
dv/checkers/kmr_home_walk_chk.sv
dv/unit/home/tb_home.sv
--top-module tb_home
