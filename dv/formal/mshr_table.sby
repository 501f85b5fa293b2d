[tasks]
prove
count

[options]
prove: mode prove
prove: depth 1
count: mode prove
count: depth 1

[engines]
prove: smtbmc bitwuzla
count: smtbmc bitwuzla

[script]
prove: read_slang -D SFL_FORMAL -D SYNTHESIS sfl_pkg.sv sfl_mshr_pkg.sv sfl_mshr_table.sv sfl_count_tree.sv sfl_mshr_table_chk.sv sfl_mshr_table_fv.sv --top sfl_mshr_table_fv
count: read_slang -D SFL_FORMAL -D SFL_FORMAL_COUNT -D SYNTHESIS sfl_pkg.sv sfl_mshr_pkg.sv sfl_mshr_table.sv sfl_count_tree.sv sfl_mshr_table_chk.sv sfl_mshr_table_fv.sv --top sfl_mshr_table_fv
prep -top sfl_mshr_table_fv

[files]
rtl/sfl_pkg.sv
rtl/mshr/sfl_mshr_pkg.sv
rtl/mshr/sfl_mshr_table.sv
dv/formal/sfl_count_tree.sv
dv/formal/sfl_mshr_table_chk.sv
dv/formal/sfl_mshr_table_fv.sv
