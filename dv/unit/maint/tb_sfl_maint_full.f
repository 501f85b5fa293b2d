--top-module tb_sfl_maint
-GCommands=16
-GSeed=7
-f rtl/common.f
-f rtl/chk/common_chk.f
rtl/sfl_pkg.sv
rtl/maint/sfl_maint_timer.sv
rtl/maint/sfl_maint_issue.sv
rtl/maint/sfl_maint.sv
rtl/chk/sfl_maint_chk.sv
dv/unit/maint/tb_sfl_maint.sv
