--top-module tb_sfl_mshr
rtl/lint/verilator.vlt
rtl/sfl_pkg.sv
-f rtl/common.f
-f rtl/chk/common_chk.f
dv/macros/fakeregfile_128x64.sv
rtl/mshr/sfl_mshr_pkg.sv
rtl/mshr/sfl_mshr_table.sv
rtl/mshr/sfl_fill_engine.sv
rtl/mshr/sfl_mshr_targets.sv
rtl/mshr/sfl_mshr_read_queue.sv
rtl/mshr/sfl_mshr.sv
rtl/chk/sfl_mshr_chk.sv
dv/unit/mshr/tb_sfl_mshr.sv
