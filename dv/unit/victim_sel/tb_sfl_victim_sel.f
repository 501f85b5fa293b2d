--top-module tb_sfl_victim_sel
rtl/sfl_pkg.sv
rtl/repl/sfl_victim_sel.sv
rtl/chk/sfl_victim_sel_chk.sv
dv/unit/victim_sel/tb_sfl_victim_sel.sv
