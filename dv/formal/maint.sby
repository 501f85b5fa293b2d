[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SFL_FORMAL -D SYNTHESIS sfl_pkg.sv sfl_fifo.sv sfl_maint_timer.sv sfl_maint_issue.sv sfl_maint.sv sfl_maint_drain_chk.sv sfl_maint_fv.sv --top sfl_maint_fv
prep -top sfl_maint_fv

[files]
rtl/sfl_pkg.sv
rtl/common/sfl_fifo.sv
rtl/maint/sfl_maint_timer.sv
rtl/maint/sfl_maint_issue.sv
rtl/maint/sfl_maint.sv
dv/formal/sfl_maint_drain_chk.sv
dv/formal/sfl_maint_fv.sv
