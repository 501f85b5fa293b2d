rtl/partition/sfl_partition_ctrl.sv
