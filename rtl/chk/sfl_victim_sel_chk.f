-f rtl/chk/common_chk.f
rtl/chk/sfl_victim_sel_chk.sv
