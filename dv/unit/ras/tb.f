-f rtl/kmr_ras.f
dv/checkers/kmr_ras_chk.sv
dv/checkers/kmr_ras_log_chk.sv
dv/unit/ras/tb_ras_model.sv
dv/unit/ras/tb_ras.sv
dv/unit/ras/tb_ras_header.c
--top-module tb_ras
