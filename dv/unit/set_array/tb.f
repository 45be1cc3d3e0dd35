-f rtl/kmr_set_array.f
dv/checkers/kmr_set_array_chk.sv
dv/unit/set_array/tb_set_array_unit.sv
dv/unit/set_array/tb_set_array.sv
--top-module tb_set_array
