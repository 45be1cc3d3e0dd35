-f rtl/kmr_dbuf.f
dv/checkers/kmr_dbuf_chk.sv
dv/checkers/kmr_dbuf_copy_chk.sv
dv/unit/dbuf/tb_dbuf_bench.sv
dv/unit/dbuf/tb_dbuf.sv
--top-module tb_dbuf
