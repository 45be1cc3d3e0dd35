--timescale 1ns/1ps
+incdir+rtl/include
rtl/top/kmr_top_ras_merge.v
rtl/top/kmr_top_events.v
rtl/top/kmr_top_contain.v
rtl/ras/kmr_ras_log.v
rtl/ras/kmr_ras_perf.v
rtl/ras/kmr_ras.v
dv/checkers/kmr_top_ras_merge_chk.sv
dv/checkers/kmr_top_events_chk.sv
dv/checkers/kmr_top_contain_chk.sv
dv/checkers/kmr_ras_chk.sv
dv/checkers/kmr_ras_log_chk.sv
dv/models/kmr_apb_driver.sv
dv/unit/top_ras/tb_top_ras.sv
--top-module tb_top_ras
