dv/ref/kmr_ref_pkg.sv
dv/unit/refmodel/tb_refmodel.sv
dv/ref/kmr_ref.c
dv/unit/refmodel/kmr_ref_selftest.c
--top-module tb_refmodel
