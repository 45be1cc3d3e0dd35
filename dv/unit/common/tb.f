--timescale 1ns/1ps
-LDFLAGS -lz
+incdir+rtl/include
-f rtl/macros.f
rtl/common/kmr_fifo.v
rtl/common/kmr_credit_tx.v
rtl/common/kmr_credit_rx.v
rtl/common/kmr_rr_arb.v
rtl/common/kmr_secded_enc.v
rtl/common/kmr_secded_dec.v
rtl/common/kmr_crc32.v
rtl/common/kmr_crc32_pipe.v
rtl/common/kmr_ram_sp.v
rtl/common/kmr_ram_1r1w.v
dv/checkers/kmr_fifo_chk.sv
dv/checkers/kmr_credit_tx_chk.sv
dv/checkers/kmr_credit_rx_chk.sv
dv/checkers/kmr_rr_arb_chk.sv
dv/checkers/kmr_ram_sp_chk.sv
dv/checkers/kmr_ram_1r1w_chk.sv
dv/checkers/kmr_crc32_pipe_chk.sv
dv/unit/common/tb_fifo.sv
dv/unit/common/tb_credit.sv
dv/unit/common/tb_arb.sv
dv/unit/common/tb_secded.sv
dv/unit/common/tb_crc32.sv
dv/unit/common/tb_ram_sp.sv
dv/unit/common/tb_ram_1r1w.sv
dv/unit/common/tb_common.sv
dv/unit/common/zlib_crc32.c
--top-module tb_common
