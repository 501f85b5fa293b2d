rtl/mshr/sfl_mshr_pkg.sv
rtl/mshr/sfl_mshr_table.sv
rtl/mshr/sfl_fill_engine.sv
rtl/mshr/sfl_mshr_targets.sv
rtl/mshr/sfl_mshr_read_queue.sv
rtl/mshr/sfl_mshr.sv
