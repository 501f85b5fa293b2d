[tasks]
prove

[options]
mode prove
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang -D SFL_FORMAL -D SYNTHESIS sfl_pkg.sv sfl_mshr_pkg.sv sfl_fill_engine.sv sfl_fill_engine_progress_chk.sv sfl_fill_engine_fv.sv --top sfl_fill_engine_fv
prep -top sfl_fill_engine_fv

[files]
rtl/sfl_pkg.sv
rtl/mshr/sfl_mshr_pkg.sv
rtl/mshr/sfl_fill_engine.sv
dv/formal/sfl_fill_engine_progress_chk.sv
dv/formal/sfl_fill_engine_fv.sv
