-f dv/unit/mshr/tb_sfl_mshr.f
dv/formal/sfl_fill_engine_progress_chk.sv
