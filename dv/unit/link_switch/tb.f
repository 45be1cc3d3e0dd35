--timescale 1ns/1ps
-f rtl/kmr_link_switch.f
dv/checkers/kmr_rr_arb_chk.sv
dv/checkers/kmr_fifo_chk.sv
dv/checkers/kmr_ram_1r1w_chk.sv
dv/checkers/kmr_skid_chk.sv
dv/checkers/kmr_link_switch_merge_chk.sv
dv/checkers/kmr_link_switch_queue_chk.sv
dv/checkers/kmr_link_switch_vc_chk.sv
dv/checkers/kmr_link_switch_chk.sv
dv/unit/link_switch/tb_link_switch.sv
--top-module tb_link_switch
