-f rtl/chk/common_chk.f
rtl/chk/sfl_wbb_chk.sv
