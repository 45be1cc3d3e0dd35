--timescale 1ns/1ps
-f rtl/kmr_dir.f
dv/checkers/kmr_ram_sp_chk.sv
dv/checkers/kmr_dir_chk.sv
dv/checkers/kmr_dir_write_chk.sv
dv/unit/dir/tb_dir.sv
--top-module tb_dir
