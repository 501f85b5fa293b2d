rtl/data/sfl_data_pkg.sv
rtl/data/sfl_data_line_enc.sv
rtl/data/sfl_data_line_dec.sv
rtl/data/sfl_data_way.sv
rtl/data/sfl_data_way_group.sv
rtl/data/sfl_data_access.sv
rtl/data/sfl_data_read.sv
rtl/data/sfl_data_write.sv
rtl/data/sfl_data_array.sv
