--top-module tb_sfl_data_array
rtl/lint/verilator.vlt
rtl/sfl_pkg.sv
-f rtl/common.f
-f rtl/chk/common_chk.f
rtl/data/sfl_data_pkg.sv
rtl/data/sfl_data_line_enc.sv
rtl/data/sfl_data_line_dec.sv
rtl/data/sfl_data_way.sv
rtl/data/sfl_data_way_group.sv
rtl/data/sfl_data_access.sv
rtl/data/sfl_data_read.sv
rtl/data/sfl_data_write.sv
rtl/data/sfl_data_array.sv
rtl/chk/sfl_data_array_chk.sv
dv/unit/data_array/tb_sfl_data_array.sv
