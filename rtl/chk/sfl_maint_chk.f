-f rtl/chk/common_chk.f
rtl/chk/sfl_maint_chk.sv
