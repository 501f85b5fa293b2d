-f dv/unit/mshr/tb_sfl_mshr.f
dv/formal/sfl_fifo_order_chk.sv
dv/formal/sfl_count_tree.sv
dv/formal/sfl_mshr_table_chk.sv
