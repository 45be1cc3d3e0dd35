--timescale 1ns/1ps
--output-groups 8
+define+KMR_SMALL
-f rtl/kmr_slice.f
dv/checkers/kmr_skid_chk.sv
dv/checkers/kmr_slice_in_chk.sv
dv/checkers/kmr_slice_out_chk.sv
dv/checkers/kmr_slice_chk.sv
dv/unit/slice/tb_slice.sv
--top-module tb_slice
