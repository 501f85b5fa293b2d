-f rtl/chk/common_chk.f
rtl/chk/sfl_partition_ctrl_chk.sv
