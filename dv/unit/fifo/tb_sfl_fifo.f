--top-module tb_sfl_fifo
-f rtl/common.f
-f rtl/chk/common_chk.f
dv/unit/fifo/tb_sfl_fifo_case.sv
dv/unit/fifo/tb_sfl_fifo.sv
