--timescale 1ns/1ps
-f rtl/kmr_sf_lookup.f
dv/checkers/kmr_ram_sp_chk.sv
dv/checkers/kmr_rr_arb_chk.sv
dv/checkers/kmr_set_array_chk.sv
dv/checkers/kmr_hazard_cam_chk.sv
dv/checkers/kmr_scrub_chk.sv
dv/checkers/kmr_sf_lookup_walk_chk.sv
dv/checkers/kmr_sf_update_queue_chk.sv
dv/checkers/kmr_sf_lookup_chk.sv
dv/unit/engine_lookup/tb_engine_lookup.sv
--top-module tb_engine_lookup
