--timescale 1ns/1ps
-f rtl/kmr_engine.f
dv/checkers/kmr_engine_chk.sv
dv/checkers/kmr_engine_queue_chk.sv
dv/checkers/kmr_skid_chk.sv
dv/checkers/kmr_ltt_chk.sv
dv/unit/engine/tb_engine.sv
--top-module tb_engine
