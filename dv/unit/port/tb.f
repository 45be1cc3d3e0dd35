--timescale 1ns/1ps
-f rtl/kmr_port.f
dv/checkers/kmr_fifo_chk.sv
dv/checkers/kmr_credit_tx_chk.sv
dv/checkers/kmr_credit_rx_chk.sv
dv/checkers/kmr_rr_arb_chk.sv
dv/checkers/kmr_ram_1r1w_chk.sv
dv/checkers/kmr_skid_chk.sv
dv/checkers/kmr_port_chk.sv
dv/checkers/kmr_port_req_chk.sv
dv/checkers/kmr_port_up_chk.sv
dv/checkers/kmr_port_rspu_chk.sv
dv/checkers/kmr_port_datu_chk.sv
dv/checkers/kmr_port_down_chk.sv
dv/unit/port/tb_port.sv
--top-module tb_port
