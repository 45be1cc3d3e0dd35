-f rtl/kmr_mem.f
dv/checkers/kmr_mem_chk.sv
dv/checkers/kmr_mem_port_chk.sv
dv/checkers/kmr_mem_events_chk.sv
dv/checkers/kmr_fifo_chk.sv
dv/checkers/kmr_rr_arb_chk.sv
dv/checkers/kmr_ram_1r1w_chk.sv
dv/unit/mem/tb_mem_slave.sv
dv/unit/mem/tb_mem.sv
--top-module tb_mem
