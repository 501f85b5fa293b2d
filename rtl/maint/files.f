rtl/maint/sfl_maint_timer.sv
rtl/maint/sfl_maint_issue.sv
rtl/maint/sfl_maint.sv
