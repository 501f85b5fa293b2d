-f rtl/chk/common_chk.f
rtl/chk/sfl_data_array_chk.sv
