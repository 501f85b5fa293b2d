--top-module tb_sfl_partition_ctrl
rtl/sfl_pkg.sv
rtl/partition/sfl_partition_ctrl.sv
rtl/chk/sfl_partition_ctrl_chk.sv
dv/unit/partition_ctrl/tb_sfl_partition_ctrl.sv
