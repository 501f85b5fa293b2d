-f dv/unit/wbb/tb_sfl_wbb.f
dv/formal/sfl_fifo_order_chk.sv
dv/formal/sfl_count_tree.sv
dv/formal/sfl_wbb_life_chk.sv
