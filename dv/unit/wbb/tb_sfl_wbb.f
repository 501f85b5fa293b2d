--top-module tb_sfl_wbb
-f rtl/common.f
-f rtl/chk/common_chk.f
rtl/sfl_pkg.sv
rtl/wbb/sfl_wbb.sv
rtl/chk/sfl_wbb_chk.sv
dv/unit/wbb/tb_sfl_wbb.sv
