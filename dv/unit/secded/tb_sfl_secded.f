--top-module tb_sfl_secded
-f rtl/common.f
dv/unit/secded/tb_sfl_secded_width.sv
dv/unit/secded/tb_sfl_secded.sv
