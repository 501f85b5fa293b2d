-f dv/unit/ingress/tb_sfl_ingress.f
dv/formal/sfl_fifo_order_chk.sv
dv/formal/sfl_age_matrix_rank_chk.sv
dv/formal/sfl_credit_return_chk.sv
dv/formal/sfl_ingress_order_chk.sv
dv/formal/sfl_req_table_wait_chk.sv
