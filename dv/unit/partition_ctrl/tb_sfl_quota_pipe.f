--top-module tb_sfl_quota_pipe
rtl/sfl_pkg.sv
rtl/repl/sfl_victim_sel.sv
rtl/partition/sfl_partition_ctrl.sv
rtl/chk/sfl_victim_sel_chk.sv
rtl/chk/sfl_partition_ctrl_chk.sv
dv/unit/partition_ctrl/tb_sfl_quota_pipe.sv
