-f dv/unit/fifo/tb_sfl_fifo.f
dv/formal/sfl_fifo_order_chk.sv
