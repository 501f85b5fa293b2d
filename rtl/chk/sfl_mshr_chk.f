-f rtl/chk/common_chk.f
rtl/chk/sfl_mshr_chk.sv
