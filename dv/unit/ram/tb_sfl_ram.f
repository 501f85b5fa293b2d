--top-module tb_sfl_ram
-f rtl/common.f
-f rtl/chk/common_chk.f
dv/unit/ram/tb_sfl_ram_1p_case.sv
dv/unit/ram/tb_sfl_ram_1r1w_case.sv
dv/unit/ram/tb_sfl_ram.sv
